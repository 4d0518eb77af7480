// Cover points of the verification plan (Cover points table) that no other bound checker
// holds: answers by endpoint type, flush with nothing held, OBI err positions, hi-bw iso
// group cuts, SETUP corner cases, bus reset during a read err, NAK while a commit crosses.
module mkv_cover_checker
  import mkv_pkg::*;
  import mkv_dma_pkg::*;
#(
    parameter int unsigned NumIn      = 8,
    parameter int unsigned NumOut     = 8,
    parameter int unsigned TxRamWords = 512
) (
    input logic utmi_clk_i,
    input logic utmi_rst_ni,
    input logic sys_clk_i,
    input logic sys_rst_ni,

    // ---------------- prot (utmi) ----------------
    input rx_evt_t pkt_prot_rx_evt,
    input tx_req_t prot_pkt_tx_req,
    input pid_e tok_pid,  // token of the current transaction
    input ring_idx_t tok_ring,
    input logic tok_in_iso,
    input logic tok_in_underrun,
    input logic tok_in_has_buf,
    input logic tok_done,
    input logic tok_ep0_ack_tok,
    input logic [1:0] prot_state,  // 3: OUT data awaited (StOutWaitData)
    input out_rsp_e xact_rsp,
    input logic xact_toggle,
    input logic xact_iso,
    input logic xact_take,
    input logic xact_setup,
    input ep_type_e [NumOut:0] out_type,
    input ring_cfg_t [NumIn:0] in_cfg,  // as regs holds it (type, mult)
    input logic [NumIn:0] in_stall,
    input logic [NumOut:0] out_stall,
    input logic [NumIn:0] in_iso_sent,
    input pid_e iso_sent_pid,
    input logic [NumIn:0] in_drop_req,
    input logic [NumIn:0] in_release,
    input logic uframe_start,
    input logic setup_accept,
    input logic ep0_lock,
    input logic ep0_in_unacked,
    input logic ep0_in_acked,
    input logic tok_addr_apply,
    input logic dev_addr_pend_valid,
    input commit_t prot_pbuf_out_commit,
    input logic pbuf_prot_out_commit_ready,
    input out_free_t ep0_out_free,
    input logic cmd_valid,
    input logic cmd_stale_epoch,  // cmd word dropped by its epoch (DR-8)
    input logic cmd_stale_tag,  // address, unlock or EP0 stall of an old SETUP
    input logic sof_predicted,
    input logic [2:0] sof_pred_cnt,
    input logic [2:0] sof_uframe,

    // ---------------- pbuf ----------------
    input logic                   in_flush_apply,     // utmi
    input ring_idx_t              in_flush_ring,
    input logic        [ NumIn:0] prot_pbuf_in_busy,
    input ring_cnt_t   [ NumIn:0] in_wcnt_gray,       // sys, W
    input ring_cnt_t   [ NumIn:0] in_utmi_wcnt_gray,  // utmi, W synchronized
    input logic                   in_src_busy,
    input in_st_kind_e            in_src_kind,
    input ring_idx_t              in_src_ring,
    input logic                   out_flush_apply,    // sys
    input ring_idx_t              out_flush_ring,
    input logic        [NumOut:0] dma_pbuf_out_busy,
    input logic                   cmd_all_dirty,
    input logic        [ NumIn:0] in_flush_done,      // sys

    // ---------------- dma (sys) ----------------
    input commit_t        dma_pbuf_in_commit,
    input logic           pbuf_dma_in_commit_ready,
    input logic           dma_rsp_valid,
    input logic           dma_rsp_err,
    input obi_tag_t       dma_rsp_tag,
    input logic           dma_gen_issue,
    input logic           dma_gen_in,
    input logic           dma_gen_first,
    input logic           dma_gen_last,
    input logic     [1:0] dma_gen_off,
    input logic     [1:0] dma_gen_end,
    input logic     [2:0] dma_tag_count,
    input logic           dma_req,
    input logic           dma_gnt,
    input logic           dma_drain,
    input logic           dma_bus_reset_ev,
    input logic           dma_jobs_idle,
    input logic           dma_gate_en,
    input logic           dma_wb_valid,
    input logic           dma_wb_overrun,
    input logic           cfg_refused_in,
    input logic           cfg_refused_out
);

  // Hi-bw iso IN needs 2 x 1,024 bytes in the TX RAM (architecture, packet buffer).
  localparam bit HiBwIso = TxRamWords >= 256;
  localparam logic [1:0] StOutWaitData = 2'd3;

  // ==========================================================================
  // utmi side
  // ==========================================================================
  logic               utmi_past_q;
  tx_req_t            tx_req_q;
  logic               answer;  // prot's answer to the current token (a tx request rises)
  logic               in_answer;
  logic               out_answer;
  logic               ping_answer;
  ep_type_e           tok_in_type;
  ep_type_e           tok_out_type;
  logic               tok_in_crossing;
  logic               in_data;
  logic               in_zlp;
  logic               out_data_ok;  // good data packet after an OUT token
  logic               nyet_seen_q;  // last OUT answer was NYET
  logic               ep0_data_q;  // an EP0 data packet with payload since the last SETUP
  logic     [NumIn:0] in_crossing;  // IN ring: commit in the channel or W not yet seen

  always_ff @(posedge utmi_clk_i or negedge utmi_rst_ni) begin
    if (!utmi_rst_ni) begin
      utmi_past_q <= 1'b0;
      tx_req_q    <= '0;
    end else begin
      utmi_past_q <= 1'b1;
      tx_req_q    <= prot_pkt_tx_req;
    end
  end

  for (genvar r = 0; r <= NumIn; r++) begin : g_in_cross
    assign in_crossing[r] = (in_src_busy && (in_src_kind == InStCommit) &&
                             (in_src_ring == ring_idx_t'(r))) ||
                            (in_wcnt_gray[r] != in_utmi_wcnt_gray[r]);
  end

  always_comb begin
    tok_in_type     = EpCtrl;
    tok_out_type    = EpCtrl;
    tok_in_crossing = 1'b0;
    for (int r = 0; r <= NumIn; r++) begin
      if (tok_ring == ring_idx_t'(r)) begin
        tok_in_type     = in_cfg[r].ep_type;
        tok_in_crossing = in_crossing[r];
      end
    end
    for (int r = 0; r <= NumOut; r++) begin
      if (tok_ring == ring_idx_t'(r)) begin
        tok_out_type = out_type[r];
      end
    end
  end

  assign answer = prot_pkt_tx_req.valid && !tx_req_q.valid;
  assign in_answer = answer && (tok_pid == PidIn);
  assign out_answer = answer && (tok_pid == PidOut);
  assign ping_answer = answer && (tok_pid == PidPing);
  assign in_data = in_answer && prot_pkt_tx_req.data && !tok_in_iso;
  assign in_zlp = in_answer && prot_pkt_tx_req.data && tok_in_iso && !tok_in_has_buf;
  assign out_data_ok = pkt_prot_rx_evt.done && (pkt_prot_rx_evt.kind == RxData) &&
                       pkt_prot_rx_evt.ok && (prot_state == StOutWaitData) && !xact_setup;

  always_ff @(posedge utmi_clk_i or negedge utmi_rst_ni) begin
    if (!utmi_rst_ni) begin
      nyet_seen_q <= 1'b0;
    end else if (out_answer) begin
      nyet_seen_q <= prot_pkt_tx_req.pid == PidNyet;
    end
  end

  always_ff @(posedge utmi_clk_i or negedge utmi_rst_ni) begin
    if (!utmi_rst_ni) begin
      ep0_data_q <= 1'b0;
    end else if (setup_accept) begin
      ep0_data_q <= 1'b0;
    end else if ((in_answer && prot_pkt_tx_req.data && (tok_ring == '0) &&
                  (prot_pkt_tx_req.len != '0)) ||
                 (prot_pbuf_out_commit.valid && (prot_pbuf_out_commit.ring == '0) &&
                  (prot_pbuf_out_commit.len != '0))) begin
      ep0_data_q <= 1'b1;
    end
  end

  default clocking cb_utmi @(posedge utmi_clk_i);
  endclocking
  /* verilator lint_off SYNCASYNCNET */  // disable iff reads the asynchronous reset
  default disable iff (!utmi_rst_ni || !utmi_past_q);
  /* verilator lint_on SYNCASYNCNET */

  // ---------------- answers by endpoint type (USB 2.0 section 8.4.6) ----------------
  c_in_ctrl_data :
  cover property (in_data && tok_in_type == EpCtrl);
  c_in_ctrl_nak :
  cover property (in_answer && prot_pkt_tx_req.pid == PidNak && tok_in_type == EpCtrl);
  c_in_ctrl_stall :
  cover property (in_answer && prot_pkt_tx_req.pid == PidStall && tok_in_type == EpCtrl);
  c_in_bulk_data :
  cover property (in_data && tok_in_type == EpBulk);
  c_in_bulk_nak :
  cover property (in_answer && prot_pkt_tx_req.pid == PidNak && tok_in_type == EpBulk);
  c_in_bulk_stall :
  cover property (in_answer && prot_pkt_tx_req.pid == PidStall && tok_in_type == EpBulk);
  c_in_intr_data :
  cover property (in_data && tok_in_type == EpIntr);
  c_in_intr_nak :
  cover property (in_answer && prot_pkt_tx_req.pid == PidNak && tok_in_type == EpIntr);
  c_in_intr_stall :
  cover property (in_answer && prot_pkt_tx_req.pid == PidStall && tok_in_type == EpIntr);
  c_in_iso_data :
  cover property (in_answer && tok_in_iso && tok_in_has_buf);
  c_in_iso_zlp :
  cover property (in_zlp);
  c_in_data0 :
  cover property (in_data && prot_pkt_tx_req.pid == PidData0);
  c_in_data1 :
  cover property (in_data && prot_pkt_tx_req.pid == PidData1);

  c_out_ctrl_ack :
  cover property (out_answer && prot_pkt_tx_req.pid == PidAck && tok_out_type == EpCtrl);
  c_out_ctrl_nyet :
  cover property (out_answer && prot_pkt_tx_req.pid == PidNyet && tok_out_type == EpCtrl);
  c_out_ctrl_nak :
  cover property (out_answer && prot_pkt_tx_req.pid == PidNak && tok_out_type == EpCtrl);
  c_out_ctrl_stall :
  cover property (out_answer && prot_pkt_tx_req.pid == PidStall && tok_out_type == EpCtrl);
  c_out_bulk_ack :
  cover property (out_answer && prot_pkt_tx_req.pid == PidAck && tok_out_type == EpBulk);
  c_out_bulk_nyet :
  cover property (out_answer && prot_pkt_tx_req.pid == PidNyet && tok_out_type == EpBulk);
  c_out_bulk_nak :
  cover property (out_answer && prot_pkt_tx_req.pid == PidNak && tok_out_type == EpBulk);
  c_out_bulk_stall :
  cover property (out_answer && prot_pkt_tx_req.pid == PidStall && tok_out_type == EpBulk);
  c_out_intr_ack :
  cover property (out_answer && prot_pkt_tx_req.pid == PidAck && tok_out_type == EpIntr);
  c_out_intr_nak :
  cover property (out_answer && prot_pkt_tx_req.pid == PidNak && tok_out_type == EpIntr);
  c_out_intr_stall :
  cover property (out_answer && prot_pkt_tx_req.pid == PidStall && tok_out_type == EpIntr);
  c_out_iso_taken :
  cover property (prot_pbuf_out_commit.valid && pbuf_prot_out_commit_ready &&
                  out_type[prot_pbuf_out_commit.ring] == EpIso);
  c_out_iso_dropped :
  cover property (out_data_ok && xact_iso && !xact_take);
  c_out_stale_toggle :
  cover property (out_data_ok && !xact_iso && (xact_rsp inside {OutRspAck, OutRspNyet}) &&
                  ((pkt_prot_rx_evt.pid == PidData1) != xact_toggle));

  c_ping_ctrl_ack :
  cover property (ping_answer && prot_pkt_tx_req.pid == PidAck && tok_out_type == EpCtrl);
  c_ping_ctrl_nak :
  cover property (ping_answer && prot_pkt_tx_req.pid == PidNak && tok_out_type == EpCtrl);
  c_ping_ctrl_stall :
  cover property (ping_answer && prot_pkt_tx_req.pid == PidStall && tok_out_type == EpCtrl);
  c_ping_bulk_ack :
  cover property (ping_answer && prot_pkt_tx_req.pid == PidAck && tok_out_type == EpBulk);
  c_ping_bulk_nak :
  cover property (ping_answer && prot_pkt_tx_req.pid == PidNak && tok_out_type == EpBulk);
  c_ping_bulk_stall :
  cover property (ping_answer && prot_pkt_tx_req.pid == PidStall && tok_out_type == EpBulk);
  c_ping_after_nyet :
  cover property (ping_answer && nyet_seen_q);

  // Answers the specification rules out: interrupt OUT never NYET, iso never handshakes.
  a_intr_out_no_nyet :
  assert property (out_answer && tok_out_type == EpIntr |-> prot_pkt_tx_req.pid != PidNyet);
  a_iso_in_no_handshake :
  assert property (in_answer && tok_in_iso |-> prot_pkt_tx_req.data);
  a_iso_out_no_handshake :
  assert property (!(out_answer && tok_out_type == EpIso));

  // ---------------- NAK while a commit crosses; iso underrun causes ----------------
  c_in_nak_commit_crossing :
  cover property (in_answer && prot_pkt_tx_req.pid == PidNak && tok_in_crossing);
  c_in_nak_no_buffer :
  cover property (in_answer && prot_pkt_tx_req.pid == PidNak && !tok_in_crossing);
  c_iso_underrun_stalled :
  cover property (in_zlp && tok_in_underrun && in_stall[tok_ring]);
  c_iso_underrun_crossing :
  cover property (in_zlp && tok_in_underrun && !in_stall[tok_ring] && tok_in_crossing);
  c_iso_underrun_empty :
  cover property (in_zlp && tok_in_underrun && !in_stall[tok_ring] && !tok_in_crossing);

  // ---------------- SETUP (DR-4, DR-18) ----------------
  c_setup_ep0_stalled :
  cover property (setup_accept && (in_stall[0] || out_stall[0]));
  c_setup_ep0_full :
  cover property (setup_accept && ep0_out_free.free == '0);
  c_setup_mid_data_stage :
  cover property (setup_accept && ep0_data_q);
  c_setup_before_unlock :
  cover property (setup_accept && ep0_lock);
  c_setup_malformed :
  cover property (pkt_prot_rx_evt.done && (pkt_prot_rx_evt.kind == RxData) && pkt_prot_rx_evt.ok &&
                  (prot_state == StOutWaitData) && xact_setup && !setup_accept);
  // DR-16: status OUT or PING while the last EP0 IN data awaits its ACK
  c_dr16_status_counts_as_ack :
  cover property (tok_done && tok_ep0_ack_tok && ep0_in_unacked);

  // ---------------- SET_ADDRESS (USB 2.0 section 9.4.6) ----------------
  c_addr_after_status :
  cover property (ep0_in_acked && dev_addr_pend_valid);
  c_addr_by_token :
  cover property (tok_addr_apply);
  c_addr_abandoned :
  cover property (setup_accept && dev_addr_pend_valid);

  // ---------------- cmd (DR-2, DR-8, R-2) ----------------
  c_cmd_stale_epoch :
  cover property (cmd_valid && cmd_stale_epoch);
  c_cmd_stale_tag :
  cover property (cmd_valid && cmd_stale_tag);

  // ---------------- SOF timer (DR-17) ----------------
  c_sof_lost_one :
  cover property (sof_predicted && sof_pred_cnt == 3'd1);
  c_sof_lost_several :
  cover property (sof_predicted && sof_pred_cnt >= 3'd2);
  c_sof_lost_uframe0 :
  cover property (uframe_start && sof_predicted && sof_uframe == '0);
  c_sof_predictions_held :
  cover property (sof_pred_cnt == 3'd4);

  // ---------------- flush with no buffer held (DR-1, DR-5) ----------------
  // The held case (buffer awaiting ACK) is mkv_pbuf_checker's c_flush_held_busy per ring.
  c_flush_in_none_held :
  cover property (in_flush_apply && !prot_pbuf_in_busy[in_flush_ring]);

  // ---------------- hi-bw iso IN: full, short and cut groups (R-4) ----------------
  if (HiBwIso) begin : g_hibw
    logic [NumIn:0] m1_full;
    logic [NumIn:0] m2_full;
    logic [NumIn:0] m2_short1;
    logic [NumIn:0] m2_cut1;
    logic [NumIn:0] m3_full;
    logic [NumIn:0] m3_short1;
    logic [NumIn:0] m3_short2;
    logic [NumIn:0] m3_cut1;
    logic [NumIn:0] m3_cut2;
    logic [NumIn:0] cut_drop;

    for (genvar r = 0; r <= NumIn; r++) begin : g_ring
      logic [1:0] sent_q;  // packets with data sent in this microframe
      logic       last0_q;  // the last of them was DATA0
      logic [1:0] mult;
      logic       iso;
      logic       data_sent;

      assign mult      = (in_cfg[r].mult == 2'd0) ? 2'd1 : in_cfg[r].mult;
      assign iso       = in_cfg[r].ep_type == EpIso;
      assign data_sent = in_iso_sent[r] && tok_in_has_buf;

      always_ff @(posedge utmi_clk_i or negedge utmi_rst_ni) begin
        if (!utmi_rst_ni) begin
          sent_q  <= '0;
          last0_q <= 1'b0;
        end else if (uframe_start) begin
          sent_q  <= {1'b0, data_sent};
          last0_q <= data_sent && iso_sent_pid == PidData0;
        end else if (data_sent && sent_q != 2'd3) begin
          sent_q  <= sent_q + 2'd1;
          last0_q <= iso_sent_pid == PidData0;
        end
      end

      // Classified when the microframe ends.
      assign m1_full[r]   = uframe_start && iso && mult == 2'd1 && sent_q == 2'd1;
      assign m2_full[r]   = uframe_start && iso && mult == 2'd2 && sent_q == 2'd2 && last0_q;
      assign m2_short1[r] = uframe_start && iso && mult == 2'd2 && sent_q == 2'd1 && last0_q;
      assign m2_cut1[r]   = uframe_start && iso && mult == 2'd2 && sent_q == 2'd1 && !last0_q;
      assign m3_full[r]   = uframe_start && iso && mult == 2'd3 && sent_q == 2'd3 && last0_q;
      assign m3_short1[r] = uframe_start && iso && mult == 2'd3 && sent_q == 2'd1 && last0_q;
      assign m3_short2[r] = uframe_start && iso && mult == 2'd3 && sent_q == 2'd2 && last0_q;
      assign m3_cut1[r]   = uframe_start && iso && mult == 2'd3 && sent_q == 2'd1 && !last0_q;
      assign m3_cut2[r]   = uframe_start && iso && mult == 2'd3 && sent_q == 2'd2 && !last0_q;
      assign cut_drop[r]  = in_drop_req[r] && in_release[r];
    end

    c_iso_m1_full :
    cover property (|m1_full);
    c_iso_m2_full :
    cover property (|m2_full);
    c_iso_m2_short1 :
    cover property (|m2_short1);
    c_iso_m2_cut1 :
    cover property (|m2_cut1);
    c_iso_m3_full :
    cover property (|m3_full);
    c_iso_m3_short1 :
    cover property (|m3_short1);
    c_iso_m3_short2 :
    cover property (|m3_short2);
    c_iso_m3_cut1 :
    cover property (|m3_cut1);
    c_iso_m3_cut2 :
    cover property (|m3_cut2);
    c_iso_cut_drop :
    cover property (|cut_drop);
  end

  // ==========================================================================
  // sys side
  // ==========================================================================
  logic           sys_past_q;
  logic           read_err_q;  // a read err response in the last 64 sys cycles
  logic [    5:0] read_err_age_q;
  logic           gate_en_q;
  logic [NumIn:0] flushed_q;  // IN ring flushed, no commit since

  always_ff @(posedge sys_clk_i or negedge sys_rst_ni) begin
    if (!sys_rst_ni) begin
      sys_past_q <= 1'b0;
      gate_en_q  <= 1'b1;
    end else begin
      sys_past_q <= 1'b1;
      gate_en_q  <= dma_gate_en;
    end
  end

  always_ff @(posedge sys_clk_i or negedge sys_rst_ni) begin
    if (!sys_rst_ni) begin
      read_err_q     <= 1'b0;
      read_err_age_q <= '0;
    end else if (dma_rsp_valid && dma_rsp_err && dma_rsp_tag.dir_in) begin
      read_err_q     <= 1'b1;
      read_err_age_q <= '0;
    end else if (read_err_q) begin
      read_err_q     <= read_err_age_q != '1;
      read_err_age_q <= read_err_age_q + 1'b1;
    end
  end

  for (genvar r = 0; r <= NumIn; r++) begin : g_flushed
    always_ff @(posedge sys_clk_i or negedge sys_rst_ni) begin
      if (!sys_rst_ni) begin
        flushed_q[r] <= 1'b0;
      end else if (in_flush_done[r]) begin
        flushed_q[r] <= 1'b1;
      end else if (dma_pbuf_in_commit.valid && pbuf_dma_in_commit_ready &&
                   dma_pbuf_in_commit.ring == ring_idx_t'(r)) begin
        flushed_q[r] <= 1'b0;
      end
    end
  end

  // ---------------- OBI err at each beat of a job, read and write ----------------
  logic rsp_err;
  assign rsp_err = dma_rsp_valid && dma_rsp_err;

  c_obi_err_read_first :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  rsp_err && dma_rsp_tag.dir_in && dma_rsp_tag.first && !dma_rsp_tag.last);
  c_obi_err_read_middle :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  rsp_err && dma_rsp_tag.dir_in && !dma_rsp_tag.first && !dma_rsp_tag.last);
  c_obi_err_read_last :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  rsp_err && dma_rsp_tag.dir_in && !dma_rsp_tag.first && dma_rsp_tag.last);
  c_obi_err_read_single :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  rsp_err && dma_rsp_tag.dir_in && dma_rsp_tag.first && dma_rsp_tag.last);
  c_obi_err_write_first :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  rsp_err && !dma_rsp_tag.dir_in && dma_rsp_tag.first && !dma_rsp_tag.last);
  c_obi_err_write_middle :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  rsp_err && !dma_rsp_tag.dir_in && !dma_rsp_tag.first && !dma_rsp_tag.last);
  c_obi_err_write_last :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  rsp_err && !dma_rsp_tag.dir_in && !dma_rsp_tag.first && dma_rsp_tag.last);
  c_obi_err_write_single :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  rsp_err && !dma_rsp_tag.dir_in && dma_rsp_tag.first && dma_rsp_tag.last);

  // ---------------- OBI pipeline ----------------
  c_obi_four_outstanding :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  dma_tag_count == 3'd4);
  c_obi_gnt_stall :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  dma_req && !dma_gnt);

  // ---------------- unaligned start and end byte, read (IN) and write (OUT) ----------------
  `define MKV_DMA_ALIGN_COVER(name, rd, first_last, sel, off)                        \
    name : cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q) \
                           dma_gen_issue && (dma_gen_in == rd) && first_last && sel == 2'd``off);

  `MKV_DMA_ALIGN_COVER(c_dma_read_start0, 1'b1, dma_gen_first, dma_gen_off, 0)
  `MKV_DMA_ALIGN_COVER(c_dma_read_start1, 1'b1, dma_gen_first, dma_gen_off, 1)
  `MKV_DMA_ALIGN_COVER(c_dma_read_start2, 1'b1, dma_gen_first, dma_gen_off, 2)
  `MKV_DMA_ALIGN_COVER(c_dma_read_start3, 1'b1, dma_gen_first, dma_gen_off, 3)
  `MKV_DMA_ALIGN_COVER(c_dma_read_end0, 1'b1, dma_gen_last, dma_gen_end, 0)
  `MKV_DMA_ALIGN_COVER(c_dma_read_end1, 1'b1, dma_gen_last, dma_gen_end, 1)
  `MKV_DMA_ALIGN_COVER(c_dma_read_end2, 1'b1, dma_gen_last, dma_gen_end, 2)
  `MKV_DMA_ALIGN_COVER(c_dma_read_end3, 1'b1, dma_gen_last, dma_gen_end, 3)
  `MKV_DMA_ALIGN_COVER(c_dma_write_start0, 1'b0, dma_gen_first, dma_gen_off, 0)
  `MKV_DMA_ALIGN_COVER(c_dma_write_start1, 1'b0, dma_gen_first, dma_gen_off, 1)
  `MKV_DMA_ALIGN_COVER(c_dma_write_start2, 1'b0, dma_gen_first, dma_gen_off, 2)
  `MKV_DMA_ALIGN_COVER(c_dma_write_start3, 1'b0, dma_gen_first, dma_gen_off, 3)
  `MKV_DMA_ALIGN_COVER(c_dma_write_end0, 1'b0, dma_gen_last, dma_gen_end, 0)
  `MKV_DMA_ALIGN_COVER(c_dma_write_end1, 1'b0, dma_gen_last, dma_gen_end, 1)
  `MKV_DMA_ALIGN_COVER(c_dma_write_end2, 1'b0, dma_gen_last, dma_gen_end, 2)
  `MKV_DMA_ALIGN_COVER(c_dma_write_end3, 1'b0, dma_gen_last, dma_gen_end, 3)

  `undef MKV_DMA_ALIGN_COVER

  c_dma_in_zlp_commit :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  dma_pbuf_in_commit.valid && pbuf_dma_in_commit_ready &&
                  dma_pbuf_in_commit.len == '0);
  c_dma_out_overrun :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  dma_wb_valid && dma_wb_overrun);
  // DR-5: a zero-length commit right after the ring's flush
  c_zlp_after_flush :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  dma_pbuf_in_commit.valid && pbuf_dma_in_commit_ready &&
                  dma_pbuf_in_commit.len == '0 && flushed_q[dma_pbuf_in_commit.ring]);

  // ---------------- flush of an OUT ring with no dma write outstanding ----------------
  c_flush_out_none_held :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  out_flush_apply && !dma_pbuf_out_busy[out_flush_ring]);

  // ---------------- bus reset: idle, under traffic, dma gated, during a read err ----------------
  c_bus_reset_idle :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  dma_bus_reset_ev && dma_jobs_idle);
  c_bus_reset_traffic :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  dma_bus_reset_ev && !dma_jobs_idle);
  c_bus_reset_dma_gated :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  dma_bus_reset_ev && !gate_en_q);
  // err on a read answered while the reset drains it, or a reset within 64 cycles of one
  c_bus_reset_drain_read_err :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  dma_drain && rsp_err && dma_rsp_tag.dir_in);
  c_bus_reset_after_read_err :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q)
                  dma_bus_reset_ev && read_err_q);

  // ---------------- cmd slots and configuration refusal (DR-2, DR-9) ----------------
  c_cmd_all_dirty :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q) cmd_all_dirty);
  c_cfg_refused_in :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q) cfg_refused_in);
  c_cfg_refused_out :
  cover property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !sys_past_q) cfg_refused_out);

endmodule

bind mkv_usbdev mkv_cover_checker #(
    .NumIn     (NumIn),
    .NumOut    (NumOut),
    .TxRamWords(TxRamWords)
) u_cover_checker (
    .utmi_clk_i(utmi_clk_i),
    .utmi_rst_ni(utmi_rst_n),
    .sys_clk_i(sys_clk_i),
    .sys_rst_ni(sys_rst_n),
    .pkt_prot_rx_evt(pkt_prot_rx_evt),
    .prot_pkt_tx_req(prot_pkt_tx_req),
    .tok_pid(u_prot.stage_q.pid),
    .tok_ring(u_prot.stage_q.ring),
    .tok_in_iso(u_prot.stage_q.in_iso),
    .tok_in_underrun(u_prot.stage_q.in_underrun),
    .tok_in_has_buf(u_prot.stage_q.in_has_buf),
    .tok_done(u_prot.tok_done),
    .tok_ep0_ack_tok(u_prot.stage_q.ep0_ack_tok),
    .prot_state(u_prot.state_q),
    .xact_rsp(u_prot.xact_q.out_rec.rsp),
    .xact_toggle(u_prot.xact_q.out_rec.toggle),
    .xact_iso(u_prot.xact_q.iso),
    .xact_take(u_prot.xact_q.take),
    .xact_setup(u_prot.xact_q.setup),
    .out_type(u_prot.out_type),
    .in_cfg(regs_in_cfg),
    .in_stall(u_prot.in_stall),
    .out_stall(u_prot.out_stall),
    .in_iso_sent(u_prot.in_iso_sent),
    .iso_sent_pid(u_prot.iso_sent_pid),
    .in_drop_req(u_prot.in_drop_req),
    .in_release(u_prot.in_release),
    .uframe_start(u_prot.uframe_start),
    .setup_accept(u_prot.setup_accept),
    .ep0_lock(u_prot.lock),
    .ep0_in_unacked(u_prot.ep0_in_unacked_q),
    .ep0_in_acked(u_prot.ep0_in_acked),
    .tok_addr_apply(u_prot.tok_addr_apply),
    .dev_addr_pend_valid(u_prot.dev_addr_pend_valid),
    .prot_pbuf_out_commit(prot_pbuf_out_commit),
    .pbuf_prot_out_commit_ready(pbuf_prot_out_commit_ready),
    .ep0_out_free(pbuf_prot_out_free[0]),
    .cmd_valid(pbuf_prot_cmd_valid),
    .cmd_stale_epoch           (!u_prot.u_dev.bus_reset_i && (pbuf_prot_cmd.kind != CmdRun) &&
                                (pbuf_prot_cmd.epoch != u_prot.u_dev.epoch_q)),
    .cmd_stale_tag             (u_prot.u_dev.cmd_take &&
                                (pbuf_prot_cmd.kind inside {CmdAddress, CmdUnlock} ||
                                 (pbuf_prot_cmd.kind == CmdStall && pbuf_prot_cmd.ring == '0)) &&
                                (pbuf_prot_cmd.tag != u_prot.u_dev.setup_tag_q)),
    .sof_predicted(u_prot.u_sof.predicted_q),
    .sof_pred_cnt(3'(u_prot.u_sof.pred_cnt_q)),
    .sof_uframe(3'(u_prot.u_sof.uframe_q)),
    .in_flush_apply(u_pbuf.u_in_chan.flush_apply),
    .in_flush_ring(u_pbuf.u_in_chan.chan_dst_word.ring),
    .prot_pbuf_in_busy(prot_pbuf_in_busy),
    .in_wcnt_gray(u_pbuf.u_in_chan.wcnt_gray_q),
    .in_utmi_wcnt_gray(u_pbuf.u_in_chan.utmi_wcnt_gray),
    .in_src_busy(u_pbuf.u_in_chan.chan_busy_q),
    .in_src_kind(u_pbuf.u_in_chan.chan_kind_q),
    .in_src_ring(u_pbuf.u_in_chan.chan_ring_q),
    .out_flush_apply(u_pbuf.u_out_chan.flush_apply),
    .out_flush_ring(u_pbuf.u_out_chan.chan_dst_word.ring),
    .dma_pbuf_out_busy(dma_pbuf_out_busy),
    .cmd_all_dirty(&u_pbuf.u_cmd.dirty_q),
    .in_flush_done(pbuf_regs_in_flush_done),
    .dma_pbuf_in_commit(dma_pbuf_in_commit),
    .pbuf_dma_in_commit_ready(pbuf_dma_in_commit_ready),
    .dma_rsp_valid(u_dma.u_obi.rsp_valid_o),
    .dma_rsp_err(u_dma.u_obi.rsp_err_o),
    .dma_rsp_tag(u_dma.u_obi.rsp_tag_o),
    .dma_gen_issue(u_dma.u_obi.gen_issue),
    .dma_gen_in(u_dma.u_obi.gen_in_q),
    .dma_gen_first(u_dma.u_obi.gen_first_q),
    .dma_gen_last(u_dma.u_obi.gen_last_q),
    .dma_gen_off(u_dma.u_obi.gen_off_q),
    .dma_gen_end(u_dma.u_obi.gen_end_q),
    .dma_tag_count(3'(u_dma.u_obi.tag_count)),
    .dma_req(dma_req_o),
    .dma_gnt(dma_gnt_i),
    .dma_drain(u_dma.u_regfile.drain_q),
    .dma_bus_reset_ev(u_dma.u_regfile.bus_reset_ev),
    .dma_jobs_idle(u_dma.u_ctx.jobs_idle_o),
    .dma_gate_en(u_dma.gate_en),
    .dma_wb_valid(u_dma.u_ctx.wb_o.valid),
    .dma_wb_overrun(u_dma.u_ctx.wb_o.out_overrun),
    .cfg_refused_in(|u_regs.in_cfg_err),
    .cfg_refused_out(|u_regs.out_cfg_err)
);
