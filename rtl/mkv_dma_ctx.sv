// DMA job context: the load pipeline from pick to the slot table (one add or
// compare per stage), the per-slot kill and err flags, and in-order retire
// (IN commit, OUT release, write-back to the ring registers).
module mkv_dma_ctx
  import mkv_pkg::*;
  import mkv_dma_pkg::*;
#(
    parameter int unsigned NumIn = 8,
    parameter int unsigned NumOut = 8,
    localparam int unsigned NumRings = NumIn + NumOut + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Pick
    input  logic                 grant_valid_i,
    input  flat_t                grant_flat_i,
    input  logic  [NumRings-1:0] grant_i,
    output logic                 can_alloc_o,

    // Ring state (flat index)
    input ring_cfg_t [NumRings-1:0]               cfg_i,
    input logic      [NumRings-1:0][ObiAddrW-1:0] addr_i,
    input xfer_len_t [NumRings-1:0]               len_i,
    input xfer_len_t [NumRings-1:0]               done_cnt_i,
    input logic      [NumRings-1:0]               zlp_i,
    input logic      [NumRings-1:0][         1:0] grp_left_i,
    input in_space_t [     NumIn:0]               in_space_i,
    input out_head_t [    NumOut:0]               out_head_i,
    input logic      [NumRings-1:0]               kill_i,
    input logic      [NumRings-1:0]               abort_now_i,

    // Slot table to the request generator, aligner and feeder
    output job_t      [NumSlots-1:0] slots_o,
    output slot_ptr_t                load_ptr_o,
    output logic      [NumSlots-1:0] slot_dead_o,
    input  slot_ptr_t                gen_ptr_i,
    input  logic      [NumSlots-1:0] outst_zero_i,
    input  logic                     rsp_valid_i,
    input  logic                     rsp_err_i,
    input  slot_t                    rsp_slot_i,
    input  logic                     tx_busy_i,

    // pbuf
    output commit_t   commit_o,
    input  logic      commit_ready_i,
    output ring_req_t release_o,

    // Ring registers
    output job_wb_t wb_o,
    output job_wb_t wb_in_o,
    output logic    commit_cancel_o,
    output logic    jobs_idle_o,
    output logic    active_o
);

  // ------------------------------------------------------------------------
  // Stage registers of the load pipeline
  // ------------------------------------------------------------------------
  typedef struct packed {
    logic      dir_in;
    ring_idx_t ring;
    flat_t     flat;
    slot_t     slot;
    logic      buf_idx;
  } job_id_t;

  typedef struct packed {
    job_id_t             id;
    logic [ObiAddrW-1:0] addr;
    xfer_len_t           len;
    xfer_len_t           done;
    logic                zlp;
    logic [1:0]          grp_left;
    ring_cfg_t           cfg;
    pkt_len_t            pkt_len;
  } ld1_t;

  typedef struct packed {
    job_id_t                id;
    logic [ObiAddrW-1:0]    addr;       // current byte address
    xfer_len_t              left;
    xfer_len_t              done;
    logic                   zlp;
    logic [1:0]             grp_left;
    logic [MpsW-1:0]        mps;
    logic [MpsW:0]          mps2;
    logic [MpsW-ByteOffW:0] mps_words;
    logic [RamAddrW-1:0]    base;
    logic                   iso_hb;     // hi-bw iso IN: PIDs by microframe group
    logic [1:0]             mult;
    pkt_len_t               pkt_len;
  } ld2_t;

  typedef struct packed {
    job_id_t             id;
    logic [ObiAddrW-1:0] addr;
    xfer_len_t           left;
    xfer_len_t           done;
    logic                zlp;
    logic [1:0]          grp_left;
    logic [MpsW-1:0]     mps;
    logic                iso_hb;
    logic [1:0]          mult;
    pkt_len_t            pkt_len;
    pbuf_addr_t          pbuf_start;
    logic                left_gt_mps;
    logic                left_eq_mps;
    logic                left_gt_mps2;
    logic                left_zero;
    logic                pkt_gt_left;
    logic                pkt_ge_left;
    logic                pkt_lt_mps;
  } ld3_t;

  typedef struct packed {
    job_id_t             id;
    logic [ObiAddrW-1:0] addr;
    xfer_len_t           done;
    pkt_len_t            len;
    pid_e                pid;
    logic                first;
    pbuf_addr_t          pbuf_start;
    logic                more;
    logic                zlp_owed;
    logic [1:0]          grp_left;
    logic                out_end;
    logic                out_short;
    logic                out_overrun;
  } ld4_t;

  logic                       p_valid_q;
  flat_t                      p_flat_q;
  slot_t                      p_slot_q;
  logic      [  NumRings-1:0] p_onehot_q;
  logic                       l1_valid_q;
  logic                       l2_valid_q;
  logic                       l3_valid_q;
  logic                       l4_valid_q;
  ld1_t                       l1_d;
  ld1_t                       l1_q;
  ld2_t                       l2_d;
  ld2_t                       l2_q;
  ld3_t                       l3_d;
  ld3_t                       l3_q;
  ld4_t                       l4_d;
  ld4_t                       l4_q;
  job_t                       job_d;

  slot_ptr_t                  alloc_ptr_q;
  slot_ptr_t                  load_ptr_q;
  slot_ptr_t                  retire_ptr_q;
  slot_t                      alloc_slot;
  slot_t                      retire_slot;

  job_t      [  NumSlots-1:0] job_q;
  logic      [  NumSlots-1:0] valid_q;
  flat_t     [  NumSlots-1:0] slot_flat_q;
  logic      [  NumSlots-1:0] abort_q;
  logic      [  NumSlots-1:0] err_q;
  logic      [  NumSlots-1:0] kill_now;
  logic      [(1<<FlatW)-1:0] kill_pad;

  job_t                       rt_job;
  logic                       rt_ready;
  logic                       rt_dead;
  logic                       rt_commit_free;
  logic                       rt_go;
  commit_t                    commit_q;
  job_wb_t                    commit_wb_q;
  job_wb_t                    wb_in_q;
  job_wb_t                    rt_wb;
  logic                       rt_commit;
  logic                       commit_accept;
  logic                       commit_cancel;
  logic      [(1<<FlatW)-1:0] abort_pad;
  ring_req_t                  release_q;
  job_wb_t                    wb_q;

  // Flop enables, one per flop group
  logic                       pick_en;
  logic                       p_valid_en;
  logic                       ld_valid_en;
  logic                       l1_en;
  logic                       l2_en;
  logic                       l3_en;
  logic                       l4_en;
  logic                       load_ptr_en;
  logic      [  NumSlots-1:0] job_en;
  logic      [  NumSlots-1:0] slot_en;
  logic      [  NumSlots-1:0] abort_en;
  logic      [  NumSlots-1:0] err_en;
  logic                       retire_ptr_en;
  logic                       commit_en;
  logic                       release_en;
  logic                       wb_en;
  logic                       wb_in_en;

  assign alloc_slot = alloc_ptr_q[SlotW-1:0];
  assign retire_slot = retire_ptr_q[SlotW-1:0];
  assign can_alloc_o = ~((alloc_ptr_q[SlotW] != retire_ptr_q[SlotW]) &&
                         (alloc_slot == retire_slot));

  // ------------------------------------------------------------------------
  // Pick: allocate the slot, remember the ring one-hot for the muxes
  // ------------------------------------------------------------------------
  assign pick_en = grant_valid_i;
  assign p_valid_en = grant_valid_i | p_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
    end else if (pick_en) begin
      alloc_ptr_q <= alloc_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
    end else if (p_valid_en) begin
      p_valid_q <= grant_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_flat_q   <= '0;
      p_slot_q   <= '0;
      p_onehot_q <= '0;
    end else if (pick_en) begin
      p_flat_q   <= grant_flat_i;
      p_slot_q   <= alloc_slot;
      p_onehot_q <= grant_i;
    end
  end

  // ------------------------------------------------------------------------
  // L1: select the ring's registers, configuration and buffer view
  // ------------------------------------------------------------------------
  always_comb begin
    l1_d         = '0;
    l1_d.id.flat = p_flat_q;
    l1_d.id.slot = p_slot_q;
    for (int unsigned r = 0; r < NumRings; r++) begin
      if (p_onehot_q[r]) begin
        l1_d.addr |= addr_i[r];
        l1_d.len |= len_i[r];
        l1_d.done |= done_cnt_i[r];
        l1_d.zlp |= zlp_i[r];
        l1_d.grp_left |= grp_left_i[r];
        l1_d.cfg |= cfg_i[r];
      end
    end
    for (int unsigned r = 0; r <= NumIn; r++) begin
      if (p_onehot_q[r]) begin
        l1_d.id.dir_in = 1'b1;
        l1_d.id.ring |= ring_idx_t'(r);
        l1_d.id.buf_idx |= in_space_i[r].buf_idx;
      end
    end
    for (int unsigned r = 0; r <= NumOut; r++) begin
      if (p_onehot_q[NumIn+1+r]) begin
        l1_d.id.ring |= ring_idx_t'(r);
        l1_d.id.buf_idx |= out_head_i[r].buf_idx;
        l1_d.pkt_len |= out_head_i[r].len;
      end
    end
  end

  // ------------------------------------------------------------------------
  // L2: current address and bytes left (one add each, in parallel)
  // ------------------------------------------------------------------------
  always_comb begin
    l2_d           = '0;
    l2_d.id        = l1_q.id;
    l2_d.addr      = l1_q.addr + ObiAddrW'(l1_q.done);
    l2_d.left      = l1_q.len - l1_q.done;
    l2_d.done      = l1_q.done;
    l2_d.zlp       = l1_q.zlp;
    l2_d.grp_left  = l1_q.grp_left;
    l2_d.mps       = l1_q.cfg.mps;
    l2_d.mps2      = {l1_q.cfg.mps, 1'b0};
    l2_d.mps_words = mps_words(l1_q.cfg.mps);
    l2_d.base      = l1_q.cfg.base;
    l2_d.iso_hb    = l1_q.id.dir_in & (l1_q.cfg.ep_type == EpIso) & (l1_q.cfg.mult > 2'd1);
    l2_d.mult      = l1_q.cfg.mult;
    l2_d.pkt_len   = l1_q.pkt_len;
  end

  // ------------------------------------------------------------------------
  // L3: packet size compares against MPS (no divide) and buffer start
  // ------------------------------------------------------------------------
  always_comb begin
    l3_d              = '0;
    l3_d.id           = l2_q.id;
    l3_d.addr         = l2_q.addr;
    l3_d.left         = l2_q.left;
    l3_d.done         = l2_q.done;
    l3_d.zlp          = l2_q.zlp;
    l3_d.grp_left     = l2_q.grp_left;
    l3_d.mps          = l2_q.mps;
    l3_d.iso_hb       = l2_q.iso_hb;
    l3_d.mult         = l2_q.mult;
    l3_d.pkt_len      = l2_q.pkt_len;
    l3_d.left_gt_mps  = (l2_q.left > XferLenW'(l2_q.mps));
    l3_d.left_eq_mps  = (l2_q.left == XferLenW'(l2_q.mps));
    l3_d.left_gt_mps2 = (l2_q.left > XferLenW'(l2_q.mps2));
    l3_d.left_zero    = (l2_q.left == '0);
    l3_d.pkt_gt_left  = (XferLenW'(l2_q.pkt_len) > l2_q.left);
    l3_d.pkt_ge_left  = (XferLenW'(l2_q.pkt_len) >= l2_q.left);
    l3_d.pkt_lt_mps   = (l2_q.pkt_len < l2_q.mps);
    if (l2_q.id.ring == '0) begin
      // EP0 array word: {buffer, word[2:0]}
      l3_d.pbuf_start = {1'b1, (PbufAddrW - Ep0AddrW - 1)'(0), l2_q.id.buf_idx, (Ep0AddrW - 1)'(0)};
    end else begin
      l3_d.pbuf_start = {1'b0, l2_q.base + (l2_q.id.buf_idx ? l2_q.mps_words : '0)};
    end
  end

  // ------------------------------------------------------------------------
  // L4: job length, IN continuation, iso PID, OUT termination
  // ------------------------------------------------------------------------
  always_comb begin
    logic [1:0] pkts;  // packets left in the transfer, saturated at 3
    logic [1:0] grp_size;
    logic [1:0] pid_idx;

    l4_d            = '0;
    l4_d.id         = l3_q.id;
    l4_d.addr       = l3_q.addr;
    l4_d.done       = l3_q.done;
    l4_d.pbuf_start = l3_q.pbuf_start;

    if (l3_q.id.dir_in) begin
      l4_d.len      = l3_q.left_gt_mps ? l3_q.mps : l3_q.left[LenW-1:0];
      l4_d.more     = l3_q.left_gt_mps;
      // A last packet of exactly MPS owes a ZLP when ZLP is set; the ZLP job
      // itself (nothing left) pays it.
      l4_d.zlp_owed = ~l3_q.left_zero & l3_q.left_eq_mps & l3_q.zlp;
    end else begin
      l4_d.len         = l3_q.pkt_gt_left ? l3_q.left[LenW-1:0] : l3_q.pkt_len;
      l4_d.out_end     = l3_q.pkt_ge_left | l3_q.pkt_lt_mps;
      l4_d.out_short   = l3_q.pkt_lt_mps;
      l4_d.out_overrun = l3_q.pkt_gt_left;
    end

    // Hi-bw iso IN (architecture section 4): a microframe group holds
    // min(mult, packets left) packets tagged DATA2/DATA1/DATA0 down to DATA0.
    pkts       = l3_q.left_gt_mps2 ? 2'd3 : (l3_q.left_gt_mps ? 2'd2 : 2'd1);
    grp_size   = (pkts < l3_q.mult) ? pkts : l3_q.mult;
    pid_idx    = (l3_q.grp_left == '0) ? grp_size - 2'd1 : l3_q.grp_left - 2'd1;
    l4_d.pid   = PidData0;
    // No group open: this packet starts one (every packet but in hi-bw iso).
    l4_d.first = ~l3_q.iso_hb | (l3_q.grp_left == '0);
    if (l3_q.iso_hb) begin
      l4_d.grp_left = pid_idx;
      case (pid_idx)
        2'd2:    l4_d.pid = PidData2;
        2'd1:    l4_d.pid = PidData1;
        default: l4_d.pid = PidData0;
      endcase
    end
  end

  // ------------------------------------------------------------------------
  // Slot write: word counts and the new byte count
  // ------------------------------------------------------------------------
  always_comb begin
    logic [   1:0] off;
    logic          len_zero;
    logic [LenW:0] obi_bytes;

    off               = l4_q.addr[1:0];
    len_zero          = (l4_q.len == '0);
    obi_bytes         = (LenW + 1)'(l4_q.len) + (LenW + 1)'(off) + (LenW + 1)'(3);

    job_d             = '0;
    job_d.dir_in      = l4_q.id.dir_in;
    job_d.ring        = l4_q.id.ring;
    job_d.flat        = l4_q.id.flat;
    job_d.buf_idx     = l4_q.id.buf_idx;
    job_d.len         = l4_q.len;
    job_d.pid         = l4_q.pid;
    job_d.first       = l4_q.first;
    job_d.addr        = l4_q.addr;
    job_d.n_obi       = len_zero ? '0 : ReqCntW'(obi_bytes >> 2);
    job_d.off         = off;
    job_d.end_lane    = off + l4_q.len[1:0] - 2'd1;
    job_d.n_q         = QCntW'((l4_q.len + pkt_len_t'(3)) >> 2);
    job_d.n_rx        = WordCntW'((l4_q.len + pkt_len_t'(7)) >> 3);
    job_d.pbuf_start  = l4_q.pbuf_start;
    job_d.new_done    = l4_q.done + XferLenW'(l4_q.len);
    job_d.more        = l4_q.more;
    job_d.zlp_owed    = l4_q.zlp_owed;
    job_d.grp_left    = l4_q.grp_left;
    job_d.out_end     = l4_q.out_end;
    job_d.out_short   = l4_q.out_short;
    job_d.out_overrun = l4_q.out_overrun;
  end

  assign ld_valid_en = p_valid_q | l1_valid_q | l2_valid_q | l3_valid_q | l4_valid_q;
  assign l1_en       = p_valid_q;
  assign l2_en       = l1_valid_q;
  assign l3_en       = l2_valid_q;
  assign l4_en       = l3_valid_q;
  assign load_ptr_en = l4_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q <= 1'b0;
      l2_valid_q <= 1'b0;
      l3_valid_q <= 1'b0;
      l4_valid_q <= 1'b0;
    end else if (ld_valid_en) begin
      l1_valid_q <= p_valid_q;
      l2_valid_q <= l1_valid_q;
      l3_valid_q <= l2_valid_q;
      l4_valid_q <= l3_valid_q;
    end
  end

  // Stage registers carry ring, slot and flags: reset like the valid bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_q <= '0;
    end else if (l1_en) begin
      l1_q <= l1_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_q <= '0;
    end else if (l2_en) begin
      l2_q <= l2_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l3_q <= '0;
    end else if (l3_en) begin
      l3_q <= l3_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l4_q <= '0;
    end else if (l4_en) begin
      l4_q <= l4_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_ptr_q <= '0;
    end else if (load_ptr_en) begin
      load_ptr_q <= load_ptr_q + 1'b1;
    end
  end

  // ------------------------------------------------------------------------
  // Slot table and per-slot flags
  // ------------------------------------------------------------------------
  assign kill_pad = (1 << FlatW)'(kill_i);

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    logic alloc_hit;
    logic retire_hit;
    logic err_hit;

    assign alloc_hit  = grant_valid_i & (alloc_slot == slot_t'(s));
    assign retire_hit = rt_go & (retire_slot == slot_t'(s));
    assign err_hit    = rsp_valid_i & rsp_err_i & (rsp_slot_i == slot_t'(s));
    assign kill_now[s] = valid_q[s] & kill_pad[slot_flat_q[s]];
    assign job_en[s]   = l4_valid_q & (l4_q.id.slot == slot_t'(s));
    assign slot_en[s]  = alloc_hit | retire_hit;
    assign abort_en[s] = alloc_hit | kill_now[s];
    assign err_en[s]   = alloc_hit | err_hit;

    // Reset so that a retire or commit read of an empty slot never carries X.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        job_q[s] <= '0;
      end else if (job_en[s]) begin
        job_q[s] <= job_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[s]     <= 1'b0;
        slot_flat_q[s] <= '0;
      end else if (slot_en[s]) begin
        valid_q[s]     <= alloc_hit;
        slot_flat_q[s] <= alloc_hit ? grant_flat_i : slot_flat_q[s];
      end
    end

    // Abort wins over err: a bus reset drops the err of a draining job.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        abort_q[s] <= 1'b0;
      end else if (abort_en[s]) begin
        abort_q[s] <= ~alloc_hit;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_q[s] <= 1'b0;
      end else if (err_en[s]) begin
        err_q[s] <= ~alloc_hit;
      end
    end
  end

  assign slots_o        = job_q;
  assign load_ptr_o     = load_ptr_q;
  assign slot_dead_o    = abort_q | err_q;

  // ------------------------------------------------------------------------
  // Retire, in order. IN waits for its last TX RAM write and the commit slot.
  // ------------------------------------------------------------------------
  assign rt_job         = job_q[retire_slot];
  assign rt_ready       = (retire_ptr_q != gen_ptr_i) & outst_zero_i[retire_slot];
  assign rt_dead        = abort_q[retire_slot] | err_q[retire_slot] | kill_now[retire_slot];
  assign rt_commit_free = ~commit_q.valid | commit_ready_i;
  assign rt_go          = rt_ready & (~rt_job.dir_in | rt_dead | (~tx_busy_i & rt_commit_free));
  assign rt_commit      = rt_go & rt_job.dir_in & ~rt_dead;

  always_comb begin
    rt_wb             = '0;
    rt_wb.valid       = 1'b1;
    rt_wb.flat        = rt_job.flat;
    rt_wb.killed      = rt_dead;
    rt_wb.err         = err_q[retire_slot] & ~abort_q[retire_slot] & ~kill_now[retire_slot];
    rt_wb.new_done    = rt_job.new_done;
    rt_wb.more        = rt_job.more;
    rt_wb.zlp_owed    = rt_job.zlp_owed;
    rt_wb.grp_left    = rt_job.grp_left;
    rt_wb.out_end     = rt_job.out_end;
    rt_wb.out_short   = rt_job.out_short;
    rt_wb.out_overrun = rt_job.out_overrun;
  end

  assign retire_ptr_en = rt_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_ptr_q <= '0;
    end else if (retire_ptr_en) begin
      retire_ptr_q <= retire_ptr_q + 1'b1;
    end
  end

  // An aborted job never commits: a commit still waiting for ready is
  // withdrawn when its ring is aborted, and the ring's flush follows.
  assign abort_pad = (1 << FlatW)'(abort_now_i);
  assign commit_accept = commit_q.valid & commit_ready_i;
  assign commit_cancel = commit_q.valid & ~commit_ready_i &
                         (kill_pad[commit_wb_q.flat] | abort_pad[commit_wb_q.flat]);
  assign commit_en = rt_commit | commit_accept | commit_cancel;
  assign release_en = rt_go | release_q.valid;
  assign wb_en = rt_go | wb_q.valid;
  assign wb_in_en = commit_accept | commit_cancel | wb_in_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q    <= '0;
      commit_wb_q <= '0;
    end else if (commit_en) begin
      commit_q.valid   <= rt_commit;
      commit_q.ring    <= rt_job.ring;
      commit_q.buf_idx <= rt_job.buf_idx;
      commit_q.len     <= rt_job.len;
      commit_q.pid     <= rt_job.pid;
      commit_q.first   <= rt_job.first;
      commit_wb_q      <= rt_wb;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else if (release_en) begin
      release_q.valid <= rt_go & ~rt_job.dir_in & ~rt_dead;
      release_q.ring  <= rt_job.ring;
    end
  end

  // Write-back at retire: OUT jobs and killed IN jobs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_q <= '0;
    end else if (wb_en) begin
      wb_q       <= rt_wb;
      wb_q.valid <= rt_go & ~rt_commit;
    end
  end

  // Write-back of an IN job when pbuf takes its commit, or killed if withdrawn.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_in_q <= '0;
    end else if (wb_in_en) begin
      wb_in_q        <= commit_wb_q;
      wb_in_q.valid  <= commit_accept | commit_cancel;
      wb_in_q.killed <= commit_cancel;
    end
  end

  logic unused_rt;
  assign unused_rt = ^{rt_job.addr, rt_job.n_obi, rt_job.off, rt_job.end_lane, rt_job.n_q,
                       rt_job.n_rx, rt_job.pbuf_start};

  assign commit_o = commit_q;
  assign release_o = release_q;
  assign wb_o = wb_q;
  assign wb_in_o = wb_in_q;
  assign commit_cancel_o = commit_cancel;
  assign jobs_idle_o = (valid_q == '0);
  assign active_o           = (valid_q != '0) | p_valid_q | l1_valid_q | l2_valid_q |
                              l3_valid_q | l4_valid_q | commit_q.valid | release_q.valid |
                              wb_q.valid | wb_in_q.valid;

endmodule
