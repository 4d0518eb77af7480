// Protocol engine state of one IN ring: configuration, stall, data toggle, iso
// microframe sequence, and the registered response record for its next IN token.
module mkv_prot_ring_in
  import mkv_pkg::*;
#(
    parameter bit IsEp0 = 1'b0  // EP0: own array, keeps its configuration over a bus reset
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  in_head_t  pbuf_prot_in_head_i,
    input  logic      lock_i,               // EP0 locked by an unacknowledged SETUP
    input  logic      cfg_set_i,
    input  ring_cfg_t cfg_i,
    input  logic      stall_set_i,
    input  logic      stall_i,
    input  logic      toggle_clr_i,
    input  logic      setup_i,              // SETUP accepted: stall off, toggle DATA1
    input  logic      release_i,            // head released: ACK, or end of an iso packet
    input  logic      iso_sent_i,           // iso packet sent in this microframe
    input  pid_e      iso_sent_pid_i,
    input  logic      uframe_start_i,
    input  logic      bus_reset_i,
    output in_rec_t   rec_o,
    output logic      rec_has_buf_o,        // record sends the head buffer
    output logic      rec_underrun_o,       // record is an iso zero-length packet for lack of data
    output logic      rec_first_o,          // record's head buffer is first of its group
    output logic      drop_req_o,           // iso head left from a cut group: release it unsent
    output logic      iso_o,
    output logic      stall_o
);

  // The head view lags a release by the pbuf round trip (release flop, R
  // update, view); hold the record at NAK / underrun over that window.
  localparam int unsigned GuardCycles = 3;
  localparam int unsigned GuardW = $clog2(GuardCycles + 1);

  logic                    enable_q;
  ep_type_e                ep_type_q;
  logic     [         1:0] mult_q;
  logic     [RamAddrW-1:0] buf0_base_q;
  logic     [RamAddrW-1:0] buf1_base_q;
  logic                    stall_q;
  logic                    toggle_q;
  logic     [  GuardW-1:0] guard_q;
  logic     [         1:0] iso_cnt_q;  // packets sent in this microframe
  logic                    iso_done_q;  // DATA0 sent or mult reached: nothing more this microframe

  in_rec_t                 rec_d;
  in_rec_t                 rec_q;
  logic                    has_buf_d;
  logic                    has_buf_q;
  logic                    underrun_d;
  logic                    underrun_q;
  logic                    first_q;

  logic                    iso;
  logic                    guard;
  logic     [         1:0] mult;
  logic     [         1:0] iso_cnt_base;
  logic     [         1:0] iso_cnt_next;
  logic                    iso_done_base;
  logic                    head_stale;
  logic                    head_in_order;  // head may go as the next packet of the microframe

  assign iso   = ep_type_q == EpIso;
  assign guard = release_i || (guard_q != '0);
  assign mult  = (mult_q == 2'd0) ? 2'd1 : mult_q;

  // Configuration; buffer 1 address registered when the configuration is written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q    <= 1'b0;
      ep_type_q   <= EpCtrl;
      mult_q      <= '0;
      buf0_base_q <= '0;
      buf1_base_q <= '0;
    end else if (cfg_set_i) begin
      enable_q    <= cfg_i.enable;
      ep_type_q   <= cfg_i.ep_type;
      mult_q      <= cfg_i.mult;
      buf0_base_q <= cfg_i.base;
      buf1_base_q <= cfg_i.base + mps_words(cfg_i.mps);
    end else if (bus_reset_i && !IsEp0) begin
      enable_q <= 1'b0;  // EP0 keeps its configuration over a bus reset
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else if (bus_reset_i || setup_i) begin
      stall_q <= 1'b0;
    end else if (stall_set_i) begin
      stall_q <= stall_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      toggle_q <= 1'b0;
    end else if (bus_reset_i || toggle_clr_i) begin
      toggle_q <= 1'b0;
    end else if (setup_i) begin
      toggle_q <= 1'b1;
    end else if (release_i && !iso) begin
      toggle_q <= ~toggle_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_q <= '0;
    end else if (bus_reset_i) begin
      guard_q <= '0;
    end else if (release_i) begin
      guard_q <= GuardW'(GuardCycles);
    end else if (guard_q != '0) begin
      guard_q <= guard_q - 1'b1;
    end
  end

  // Hi-bw iso IN: each microframe restarts the sequence; after DATA0 or mult
  // packets the ring answers zero-length DATA0 until the next microframe.
  // The record and the drop see a microframe start on its own cycle, like the count.
  assign iso_cnt_base  = uframe_start_i ? 2'd0 : iso_cnt_q;
  assign iso_done_base = uframe_start_i ? 1'b0 : iso_done_q;
  assign iso_cnt_next  = iso_cnt_base + 2'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iso_cnt_q  <= '0;
      iso_done_q <= 1'b0;
    end else if (bus_reset_i) begin
      iso_cnt_q  <= '0;
      iso_done_q <= 1'b0;
    end else if (iso_sent_i) begin
      iso_cnt_q  <= iso_cnt_next;
      iso_done_q <= (iso_sent_pid_i == PidData0) || (iso_cnt_next >= mult);
    end else if (uframe_start_i) begin
      iso_cnt_q  <= '0;
      iso_done_q <= 1'b0;
    end
  end

  // A microframe must start with a group's first buffer: with nothing sent yet
  // in this microframe, a head that is the rest of an older group (the host
  // stopped reading it) is released unsent, so later groups keep their frame.
  assign head_stale = enable_q && iso && (iso_cnt_base == 2'd0) &&
                      pbuf_prot_in_head_i.ready && !pbuf_prot_in_head_i.first;
  // guard_q, not the release itself: the release comes from this request.
  assign drop_req_o = head_stale && (guard_q == '0);
  // A group's first buffer goes only as the first packet of a microframe, the rest only
  // after it; a first buffer behind a cut group waits for the next microframe.
  assign head_in_order = pbuf_prot_in_head_i.first == (iso_cnt_base == 2'd0);

  // Response record, recomputed every cycle from local state and the head view.
  always_comb begin
    rec_d         = '0;
    rec_d.rsp     = InRspNone;
    rec_d.pid     = PidData0;
    rec_d.buf_idx = pbuf_prot_in_head_i.buf_idx;
    rec_d.len     = pbuf_prot_in_head_i.len;
    if (IsEp0) begin
      rec_d.addr = {
        1'b1, (RamAddrW - Ep0AddrW)'(0), pbuf_prot_in_head_i.buf_idx, (Ep0AddrW - 1)'(0)
      };
    end else begin
      rec_d.addr = {1'b0, pbuf_prot_in_head_i.buf_idx ? buf1_base_q : buf0_base_q};
    end
    has_buf_d  = 1'b0;
    underrun_d = 1'b0;

    if (!enable_q) begin
      rec_d.rsp = InRspNone;
    end else if (iso) begin
      // Iso never handshakes: zero-length DATA0 when there is nothing to send.
      rec_d.rsp = InRspData;
      if (!iso_done_base && !stall_q && pbuf_prot_in_head_i.ready && !guard && head_in_order) begin
        rec_d.pid = pbuf_prot_in_head_i.pid;
        has_buf_d = 1'b1;
      end else begin
        rec_d.len  = '0;
        underrun_d = !iso_done_base;
      end
    end else if (lock_i) begin
      rec_d.rsp = InRspNak;
    end else if (stall_q) begin
      rec_d.rsp = InRspStall;
    end else if (!pbuf_prot_in_head_i.ready || guard) begin
      rec_d.rsp = InRspNak;
    end else begin
      rec_d.rsp = InRspData;
      rec_d.pid = toggle_q ? PidData1 : PidData0;
      has_buf_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q      <= '0;
      has_buf_q  <= 1'b0;
      underrun_q <= 1'b0;
      first_q    <= 1'b0;
    end else begin
      rec_q      <= rec_d;
      has_buf_q  <= has_buf_d;
      underrun_q <= underrun_d;
      first_q    <= pbuf_prot_in_head_i.first;
    end
  end

  assign rec_o          = rec_q;
  assign rec_has_buf_o  = has_buf_q;
  assign rec_underrun_o = underrun_q;
  assign rec_first_o    = first_q;
  assign iso_o          = iso;
  assign stall_o        = stall_q;

endmodule
