// DMA engine (sys_clk): per-ring transfer registers, scheduler, job context,
// OBI manager (<= 4 outstanding) and aligner between system memory and the
// packet buffer. The core clock is gated off when nothing is pending.
module mkv_dma
  import mkv_pkg::*;
  import mkv_dma_pkg::*;
#(
    parameter int unsigned NumIn  = 8,
    parameter int unsigned NumOut = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // OBI manager
    output obi_req_t dma_obi_req_o,
    input  obi_rsp_t dma_obi_rsp_i,

    // Register port from regs and per-ring configuration
    input  dma_reg_req_t                regs_dma_reg_i,
    output logic         [ObiDataW-1:0] dma_regs_rdata_o,
    input  ring_cfg_t    [     NumIn:0] regs_dma_in_cfg_i,
    input  ring_cfg_t    [    NumOut:0] regs_dma_out_cfg_i,
    output logic         [     NumIn:0] dma_regs_in_done_o,
    output logic         [    NumOut:0] dma_regs_out_done_o,
    output logic         [     NumIn:0] dma_regs_in_err_o,
    output logic         [    NumOut:0] dma_regs_out_err_o,

    // Events and EP0 SETUP abort from pbuf
    input evt_msg_t pbuf_dma_evt_i,
    input logic     pbuf_dma_ep0_abort_i,

    // Packet buffer
    output ram_wr_t               dma_pbuf_tx_wr_o,
    output ram_rd_t               dma_pbuf_rx_rd_o,
    input  pbuf_word_t            pbuf_dma_rx_rdata_i,
    input  in_space_t  [ NumIn:0] pbuf_dma_in_space_i,
    output commit_t               dma_pbuf_in_commit_o,
    input  logic                  pbuf_dma_in_commit_ready_i,
    output logic       [ NumIn:0] dma_pbuf_in_flush_o,
    input  out_head_t  [NumOut:0] pbuf_dma_out_head_i,
    output ring_req_t             dma_pbuf_out_release_o,
    output logic       [NumOut:0] dma_pbuf_out_busy_o,

    // lpm_aon: stop latched on the suspend evt and nothing in flight (DR-7)
    output logic dma_lpm_quiescent_o
);

  localparam int unsigned NumRings = NumIn + NumOut + 2;
  localparam int unsigned RstHoldCycles = 4;  // core clock kept on after reset

  if (NumRings > (1 << FlatW)) begin : g_param_check
    $error("mkv_dma: NumIn + NumOut + 2 rings exceed the flat ring index");
  end

  logic                                             clk_core;
  logic                                             gate_en;
  logic      [     RstHoldCycles-1:0]               rst_hold_q;
  logic                                             evt_wake;
  logic                                             ep0_abort_q;

  ring_cfg_t [          NumRings-1:0]               cfg_flat;
  logic      [          NumRings-1:0]               elig;
  logic      [          NumRings-1:0]               periodic;
  logic                                             pick_en;
  logic      [          NumRings-1:0]               kill;
  logic      [          NumRings-1:0][ObiAddrW-1:0] ring_addr;
  xfer_len_t [          NumRings-1:0]               ring_len;
  xfer_len_t [          NumRings-1:0]               ring_done_cnt;
  logic      [          NumRings-1:0]               ring_zlp;
  logic      [          NumRings-1:0][         1:0] ring_grp_left;
  logic      [          NumRings-1:0]               grant;
  logic                                             grant_valid;
  flat_t                                            grant_flat;
  logic                                             can_alloc;

  job_t      [          NumSlots-1:0]               slots;
  slot_ptr_t                                        load_ptr;
  slot_ptr_t                                        gen_ptr;
  logic      [          NumSlots-1:0]               slot_dead;
  logic      [          NumSlots-1:0]               outst_zero;
  job_wb_t                                          wb;
  job_wb_t                                          wb_in;
  logic                                             commit_cancel;
  logic      [          NumRings-1:0]               abort_now;
  logic                                             jobs_idle;

  logic                                             wdata_valid;
  logic      [          ObiDataW-1:0]               wdata;
  logic      [            ObiBeW-1:0]               wbe;
  logic                                             wdata_pop;
  logic                                             rsp_valid;
  logic      [          ObiDataW-1:0]               rsp_rdata;
  logic                                             rsp_err;
  obi_tag_t                                         rsp_tag;
  logic                                             tx_busy;

  // Nets watched by the bound checker
  logic                                             tag_push;
  logic                                             tag_full;
  logic      [$clog2(MaxOutst+1)-1:0]               tag_count;
  logic                                             tx_skid_overflow;

  logic                                             rf_active;
  logic                                             ctx_active;
  logic                                             obi_active;
  logic                                             align_active;

  logic                                             rf_stop;
  logic                                             rf_in_flight;
  logic                                             quiescent_d;
  logic                                             quiescent_q;

  // ------------------------------------------------------------------------
  // Core clock gate (DR-10): enabled from ungated state and inputs only, and
  // during and just after reset so that a reset held from power-up reaches
  // every flop. The reset itself only reaches async pins: rst_hold_q is set by
  // it and shifts out on the free-running clock.
  // ------------------------------------------------------------------------
  logic                                             rst_hold_en;
  assign rst_hold_en = rst_hold_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_hold_q <= '1;
    end else if (rst_hold_en) begin
      rst_hold_q <= rst_hold_q >> 1;
    end
  end

  assign evt_wake = pbuf_dma_evt_i.valid &
                    (pbuf_dma_evt_i.word.kind inside {EvtBusReset, EvtSuspend, EvtResume});
  assign gate_en  = rst_hold_q[0] | regs_dma_reg_i.req | evt_wake |
                    (pbuf_dma_ep0_abort_i != ep0_abort_q) | rf_active | ctx_active | obi_active |
                    align_active;

  mkv_clk_gate u_clk_gate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(1'b0),
      .clk_o    (clk_core)
  );

  for (genvar r = 0; r < NumRings; r++) begin : g_cfg
    if (r <= NumIn) begin : g_in
      assign cfg_flat[r] = regs_dma_in_cfg_i[r];
    end else begin : g_out
      assign cfg_flat[r] = regs_dma_out_cfg_i[r-NumIn-1];
    end
  end

  // ------------------------------------------------------------------------
  // Ring registers and scheduler
  // ------------------------------------------------------------------------
  mkv_dma_regfile #(
      .NumIn (NumIn),
      .NumOut(NumOut)
  ) u_regfile (
      .clk_i        (clk_core),
      .rst_ni       (rst_ni),
      .reg_i        (regs_dma_reg_i),
      .rdata_o      (dma_regs_rdata_o),
      .cfg_i        (cfg_flat),
      .in_space_i   (pbuf_dma_in_space_i),
      .out_head_i   (pbuf_dma_out_head_i),
      .evt_i        (pbuf_dma_evt_i),
      .ep0_abort_i  (pbuf_dma_ep0_abort_i),
      .ep0_abort_q_o(ep0_abort_q),
      .grant_i      (grant),
      .wb_i         (wb),
      .wb_in_i      (wb_in),
      .jobs_idle_i  (jobs_idle),
      .elig_o       (elig),
      .periodic_o   (periodic),
      .pick_en_o    (pick_en),
      .kill_o       (kill),
      .abort_now_o  (abort_now),
      .addr_o       (ring_addr),
      .len_o        (ring_len),
      .done_cnt_o   (ring_done_cnt),
      .zlp_o        (ring_zlp),
      .grp_left_o   (ring_grp_left),
      .in_done_o    (dma_regs_in_done_o),
      .out_done_o   (dma_regs_out_done_o),
      .in_err_o     (dma_regs_in_err_o),
      .out_err_o    (dma_regs_out_err_o),
      .in_flush_o   (dma_pbuf_in_flush_o),
      .out_busy_o   (dma_pbuf_out_busy_o),
      .active_o     (rf_active),
      .stop_o       (rf_stop),
      .in_flight_o  (rf_in_flight)
  );

  mkv_dma_sched #(
      .NumRings(NumRings)
  ) u_sched (
      .clk_i        (clk_core),
      .rst_ni       (rst_ni),
      .en_i         (pick_en & can_alloc),
      .req_i        (elig),
      .periodic_i   (periodic),
      .grant_o      (grant),
      .grant_valid_o(grant_valid),
      .grant_flat_o (grant_flat)
  );

  // ------------------------------------------------------------------------
  // Job context, OBI manager, aligner
  // ------------------------------------------------------------------------
  mkv_dma_ctx #(
      .NumIn (NumIn),
      .NumOut(NumOut)
  ) u_ctx (
      .clk_i          (clk_core),
      .rst_ni         (rst_ni),
      .grant_valid_i  (grant_valid),
      .grant_flat_i   (grant_flat),
      .grant_i        (grant),
      .can_alloc_o    (can_alloc),
      .cfg_i          (cfg_flat),
      .addr_i         (ring_addr),
      .len_i          (ring_len),
      .done_cnt_i     (ring_done_cnt),
      .zlp_i          (ring_zlp),
      .grp_left_i     (ring_grp_left),
      .in_space_i     (pbuf_dma_in_space_i),
      .out_head_i     (pbuf_dma_out_head_i),
      .kill_i         (kill),
      .abort_now_i    (abort_now),
      .slots_o        (slots),
      .load_ptr_o     (load_ptr),
      .slot_dead_o    (slot_dead),
      .gen_ptr_i      (gen_ptr),
      .outst_zero_i   (outst_zero),
      .rsp_valid_i    (rsp_valid),
      .rsp_err_i      (rsp_err),
      .rsp_slot_i     (rsp_tag.slot),
      .tx_busy_i      (tx_busy),
      .commit_o       (dma_pbuf_in_commit_o),
      .commit_ready_i (pbuf_dma_in_commit_ready_i),
      .release_o      (dma_pbuf_out_release_o),
      .wb_o           (wb),
      .wb_in_o        (wb_in),
      .commit_cancel_o(commit_cancel),
      .jobs_idle_o    (jobs_idle),
      .active_o       (ctx_active)
  );

  mkv_dma_obi u_obi (
      .clk_i        (clk_core),
      .rst_ni       (rst_ni),
      .slots_i      (slots),
      .load_ptr_i   (load_ptr),
      .slot_dead_i  (slot_dead),
      .gen_ptr_o    (gen_ptr),
      .outst_zero_o (outst_zero),
      .wdata_valid_i(wdata_valid),
      .wdata_i      (wdata),
      .wbe_i        (wbe),
      .wdata_pop_o  (wdata_pop),
      .obi_req_o    (dma_obi_req_o),
      .obi_rsp_i    (dma_obi_rsp_i),
      .rsp_valid_o  (rsp_valid),
      .rsp_rdata_o  (rsp_rdata),
      .rsp_err_o    (rsp_err),
      .rsp_tag_o    (rsp_tag),
      .tag_push_o   (tag_push),
      .tag_full_o   (tag_full),
      .tag_count_o  (tag_count),
      .active_o     (obi_active)
  );

  mkv_dma_align u_align (
      .clk_i             (clk_core),
      .rst_ni            (rst_ni),
      .slots_i           (slots),
      .load_ptr_i        (load_ptr),
      .slot_dead_i       (slot_dead),
      .rsp_valid_i       (rsp_valid),
      .rsp_rdata_i       (rsp_rdata),
      .rsp_err_i         (rsp_err),
      .rsp_tag_i         (rsp_tag),
      .tx_wr_o           (dma_pbuf_tx_wr_o),
      .tx_busy_o         (tx_busy),
      .tx_skid_overflow_o(tx_skid_overflow),
      .rx_rd_o           (dma_pbuf_rx_rd_o),
      .rx_rdata_i        (pbuf_dma_rx_rdata_i),
      .wdata_valid_o     (wdata_valid),
      .wdata_o           (wdata),
      .wbe_o             (wbe),
      .wdata_pop_i       (wdata_pop),
      .active_o          (align_active)
  );

  // ------------------------------------------------------------------------
  // Quiescent (DR-7): from the latched stop, once every job, OBI transaction,
  // commit, release and flush has ended. On the free-running clock: it rises
  // after the core clock has gated off for want of activity.
  // ------------------------------------------------------------------------
  assign quiescent_d = rf_stop & ~rf_in_flight & ~ctx_active & ~obi_active & ~align_active;

  logic quiescent_en;
  assign quiescent_en = quiescent_d ^ quiescent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiescent_q <= 1'b0;
    end else if (quiescent_en) begin
      quiescent_q <= quiescent_d;
    end
  end

  assign dma_lpm_quiescent_o = quiescent_q;

  logic unused_chk;
  assign unused_chk = ^{tag_push, tag_full, tag_count, tx_skid_overflow, commit_cancel};

endmodule
