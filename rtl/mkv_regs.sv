// mkv_regs: register block (sys_clk). OBI subordinate, global control and status,
// SETUP capture and EP0 unlock, ring config/control, interrupts; the per-ring DMA
// registers live in dma and are reached through regs_dma_reg_o.
module mkv_regs
  import mkv_pkg::*;
  import mkv_regs_pkg::*;
#(
    parameter int unsigned NumIn      = 8,
    parameter int unsigned NumOut     = 8,
    parameter int unsigned TxRamWords = 512,
    parameter int unsigned RxRamWords = 512
) (
    input logic clk_i,
    input logic rst_ni,

    input  obi_req_t reg_obi_req_i,
    output obi_rsp_t reg_obi_rsp_o,
    output logic     irq_o,

    // Ring configuration (pbuf and dma) and cmd slots (pbuf)
    output ring_cfg_t [     NumIn:0] regs_in_cfg_o,
    output ring_cfg_t [    NumOut:0] regs_out_cfg_o,
    output logic      [     NumIn:0] regs_pbuf_in_cfg_set_o,
    output logic      [    NumOut:0] regs_pbuf_out_cfg_set_o,
    output logic      [     NumIn:0] regs_pbuf_in_stall_o,
    output logic      [    NumOut:0] regs_pbuf_out_stall_o,
    output logic      [     NumIn:0] regs_pbuf_in_stall_set_o,
    output logic      [    NumOut:0] regs_pbuf_out_stall_set_o,
    output logic      [     NumIn:0] regs_pbuf_in_toggle_clr_o,
    output logic      [    NumOut:0] regs_pbuf_out_toggle_clr_o,
    output logic      [DevAddrW-1:0] regs_pbuf_dev_addr_o,
    output logic                     regs_pbuf_dev_addr_set_o,
    output tag_t                     regs_pbuf_unlock_tag_o,
    output logic                     regs_pbuf_unlock_set_o,
    output dev_ctrl_t                regs_pbuf_ctrl_o,
    output logic                     regs_pbuf_ctrl_set_o,

    // DMA register port and interrupt sources
    output dma_reg_req_t                regs_dma_reg_o,
    input  logic         [ObiDataW-1:0] dma_regs_rdata_i,
    input  logic         [     NumIn:0] dma_regs_in_done_i,
    input  logic         [    NumOut:0] dma_regs_out_done_i,
    input  logic         [     NumIn:0] dma_regs_in_err_i,
    input  logic         [    NumOut:0] dma_regs_out_err_i,

    // From pbuf
    input evt_msg_t           pbuf_regs_evt_i,
    input setup_t             pbuf_regs_setup_i,
    input logic     [NumIn:0] pbuf_regs_in_flush_done_i,

    // lpm_aon: access wake, remote wakeup, wake status
    output logic                   regs_lpm_busy_o,       // access granted, response pending
    input  logic                   lpm_regs_stop_i,       // no grants: sys_clk about to stop
    output logic                   regs_lpm_rwake_req_o,  // RWAKE_REQ[0]
    output logic                   regs_lpm_rwake_en_o,   // CTRL.RWAKE_EN
    output logic                   regs_lpm_run_o,        // CTRL.RUN: detach in suspend
    output logic                   regs_lpm_wake_ack_o,   // pulse: HOST_RESUME written 1
    input  mkv_lpm_pkg::lpm_wake_t lpm_regs_wake_set_i    // pulses, WAKE_STATUS bit order
);

  localparam int unsigned KiBWords = 1024 / WordBytes;
  // ID: version, NumIn, NumOut, TX RAM KiB, RX RAM KiB
  localparam reg_data_t IdValue = {
    8'(RxRamWords / KiBWords), 8'(TxRamWords / KiBWords), 4'(NumOut), 4'(NumIn), IdVersion
  };
  localparam bit HiBwOk = (TxRamWords >= HiBwRamWords);

  // ------------------------------------------------------------------------
  // OBI front end and decode stage
  // ------------------------------------------------------------------------
  logic      acc_valid_s1;
  reg_off_t  acc_off_s1;
  logic      acc_we_s1;
  reg_be_t   acc_be_s1;
  reg_data_t acc_wdata_s1;
  logic      acc_err_s1;
  reg_data_t acc_rdata_s1;
  logic      acc_fwd_s1;
  logic      acc_wr_s1;
  logic      acc_byte0_wr_s1;  // write with byte lane 0 enabled

  mkv_regs_obi u_obi (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_obi_req_i     (reg_obi_req_i),
      .reg_obi_rsp_o     (reg_obi_rsp_o),
      .obi_acc_valid_s1_o(acc_valid_s1),
      .obi_acc_off_s1_o  (acc_off_s1),
      .obi_acc_we_s1_o   (acc_we_s1),
      .obi_acc_be_s1_o   (acc_be_s1),
      .obi_acc_wdata_s1_o(acc_wdata_s1),
      .acc_obi_err_s1_i  (acc_err_s1),
      .acc_obi_rdata_s1_i(acc_rdata_s1),
      .acc_obi_fwd_s1_i  (acc_fwd_s1),
      .dma_regs_rdata_i  (dma_regs_rdata_i),
      .lpm_regs_stop_i   (lpm_regs_stop_i),
      .obi_busy_o        (regs_lpm_busy_o)
  );

  assign acc_wr_s1       = acc_valid_s1 & acc_we_s1;
  assign acc_byte0_wr_s1 = acc_wr_s1 & acc_be_s1[0];

  // Ring windows
  ring_idx_t ring_idx_s1;
  ring_idx_t dma_ring_s1;
  dma_reg_e  dma_sel_s1;
  logic      in_ring_hit_s1;
  logic      out_ring_hit_s1;
  logic      in_dma_hit_s1;
  logic      out_dma_hit_s1;

  assign ring_idx_s1 = acc_off_s1[RingIdxLsb+:RingW];
  assign dma_ring_s1 = acc_off_s1[DmaIdxLsb+:RingW];
  assign dma_sel_s1 = dma_reg_e'(acc_off_s1[DmaSelLsb+:2]);
  assign in_ring_hit_s1  = (acc_off_s1[RegAddrW-1:RingWinLsb] == InRingOff[RegAddrW-1:RingWinLsb])
                        && (ring_idx_s1 <= ring_idx_t'(NumIn));
  assign out_ring_hit_s1 = (acc_off_s1[RegAddrW-1:RingWinLsb] == OutRingOff[RegAddrW-1:RingWinLsb])
                        && (ring_idx_s1 <= ring_idx_t'(NumOut));
  assign in_dma_hit_s1   = (acc_off_s1[RegAddrW-1:DmaWinLsb] == InDmaOff[RegAddrW-1:DmaWinLsb])
                        && (dma_ring_s1 <= ring_idx_t'(NumIn));
  assign out_dma_hit_s1  = (acc_off_s1[RegAddrW-1:DmaWinLsb] == OutDmaOff[RegAddrW-1:DmaWinLsb])
                        && (dma_ring_s1 <= ring_idx_t'(NumOut));

  // ------------------------------------------------------------------------
  // evt words from prot and lpm
  // ------------------------------------------------------------------------
  evt_word_t evt_word;
  logic      evt_bus_reset;
  logic      evt_speed;
  logic      evt_suspend;
  logic      evt_resume;
  logic      evt_sof;
  logic      evt_stall_clr;
  logic      evt_error;
  logic      evt_underrun;
  logic      evt_unused;

  assign evt_word      = pbuf_regs_evt_i.word;
  assign evt_bus_reset = pbuf_regs_evt_i.valid && (evt_word.kind == EvtBusReset);
  assign evt_speed     = pbuf_regs_evt_i.valid && (evt_word.kind == EvtSpeed);
  assign evt_suspend   = pbuf_regs_evt_i.valid && (evt_word.kind == EvtSuspend);
  assign evt_resume    = pbuf_regs_evt_i.valid && (evt_word.kind == EvtResume);
  assign evt_sof       = pbuf_regs_evt_i.valid && (evt_word.kind == EvtSof);
  assign evt_stall_clr = pbuf_regs_evt_i.valid && (evt_word.kind == EvtStallClr);
  assign evt_error     = pbuf_regs_evt_i.valid && (evt_word.kind == EvtError);
  assign evt_underrun  = pbuf_regs_evt_i.valid && (evt_word.kind == EvtUnderrun);
  // Mask bits above NumIn/NumOut are driven 0 by pbuf.
  assign evt_unused    = ^evt_word;

  // ------------------------------------------------------------------------
  // CTRL, DEV_ADDR, STATUS, FRAME, RWAKE_REQ
  // ------------------------------------------------------------------------
  logic                  ctrl_wr_s1;
  logic                  init_done_q;
  logic                  ctrl_run_q;
  logic                  ctrl_hs_en_q;
  logic                  ctrl_rwake_en_q;
  logic                  ctrl_set_d;
  logic                  ctrl_set_q;
  logic                  dev_addr_wr_s1;
  logic   [DevAddrW-1:0] dev_addr_q;
  logic                  dev_addr_set_q;
  logic                  status_hs_q;
  logic                  status_suspended_q;
  epoch_t                status_epoch_q;
  logic   [  FrameW-1:0] frame_q;
  logic   [ UframeW-1:0] uframe_q;
  logic                  rwake_req_wr_s1;
  logic                  rwake_req_end;
  logic                  rwake_req_q;
  logic                  wake_status_wr_s1;
  logic                  wake_ack_q;

  assign ctrl_wr_s1      = acc_byte0_wr_s1 && (acc_off_s1 == CtrlOff);
  assign dev_addr_wr_s1  = acc_byte0_wr_s1 && (acc_off_s1 == DevAddrOff);
  assign rwake_req_wr_s1 = acc_byte0_wr_s1 && (acc_off_s1 == RwakeReqOff);

  logic ctrl_en;
  assign ctrl_en = ctrl_wr_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_run_q      <= 1'b0;
      ctrl_hs_en_q    <= 1'b1;
      ctrl_rwake_en_q <= 1'b0;
    end else if (ctrl_en) begin
      ctrl_run_q      <= acc_wdata_s1[CtrlRunBit];
      ctrl_hs_en_q    <= acc_wdata_s1[CtrlHsEnBit];
      ctrl_rwake_en_q <= acc_wdata_s1[CtrlRwakeEnBit];
    end
  end

  // One set pulse after reset carries the reset values of CTRL to the utmi side.
  logic init_done_en;
  assign init_done_en = ~init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else if (init_done_en) begin
      init_done_q <= 1'b1;
    end
  end

  assign ctrl_set_d = ctrl_wr_s1 | ~init_done_q;

  logic ctrl_set_en;
  assign ctrl_set_en = ctrl_set_d | ctrl_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_set_q <= 1'b0;
    end else if (ctrl_set_en) begin
      ctrl_set_q <= ctrl_set_d;
    end
  end

  // prot clears its address on bus reset; the register follows, no cmd needed.
  logic dev_addr_en;
  assign dev_addr_en = dev_addr_wr_s1 | evt_bus_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dev_addr_q <= '0;
    end else if (dev_addr_en) begin
      dev_addr_q <= evt_bus_reset ? '0 : acc_wdata_s1[DevAddrW-1:0];
    end
  end

  logic dev_addr_set_en;
  assign dev_addr_set_en = dev_addr_wr_s1 | dev_addr_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dev_addr_set_q <= 1'b0;
    end else if (dev_addr_set_en) begin
      dev_addr_set_q <= dev_addr_wr_s1;
    end
  end

  logic status_hs_en;
  assign status_hs_en = evt_speed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_hs_q <= 1'b0;
    end else if (status_hs_en) begin
      status_hs_q <= evt_word.hs;
    end
  end

  // A bus reset also ends suspend (USB 2.0 section 7.1.7.7).
  logic status_suspended_en;
  assign status_suspended_en = evt_suspend | evt_resume | evt_bus_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_suspended_q <= 1'b0;
    end else if (status_suspended_en) begin
      status_suspended_q <= evt_suspend;
    end
  end

  logic status_epoch_en;
  assign status_epoch_en = evt_bus_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_epoch_q <= '0;
    end else if (status_epoch_en) begin
      status_epoch_q <= evt_word.epoch;
    end
  end

  logic frame_en;
  assign frame_en = evt_sof;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q  <= '0;
      uframe_q <= '0;
    end else if (frame_en) begin
      frame_q  <= evt_word.frame;
      uframe_q <= evt_word.uframe;
    end
  end

  // The request ends when lpm_aon reports it served (K sent) or overtaken by a host
  // resume; that end wins over a write in the same cycle.
  assign rwake_req_end = lpm_regs_wake_set_i.rwake_done | lpm_regs_wake_set_i.resumed_by_host;

  logic rwake_req_en;
  assign rwake_req_en = rwake_req_wr_s1 | rwake_req_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rwake_req_q <= 1'b0;
    end else if (rwake_req_en) begin
      rwake_req_q <= acc_wdata_s1[0] & ~rwake_req_end;
    end
  end

  // Clearing HOST_RESUME acknowledges the wake: lpm_aon drops wake_irq_o.
  assign wake_status_wr_s1 = acc_byte0_wr_s1 && (acc_off_s1 == WakeStatusOff) &&
                             acc_wdata_s1[WakeHostResumeBit];

  logic wake_ack_en;
  assign wake_ack_en = wake_status_wr_s1 | wake_ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_ack_q <= 1'b0;
    end else if (wake_ack_en) begin
      wake_ack_q <= wake_status_wr_s1;
    end
  end

  // ------------------------------------------------------------------------
  // SETUP capture and EP0 unlock (DR-4)
  // ------------------------------------------------------------------------
  logic       setup_valid;
  logic       setup_ctrl_wr_s1;
  logic       setup_ack_req_s1;
  logic       setup_ack_tag_ok_s1;
  logic       setup_ack_s1;
  logic       ack_err_set_s1;
  logic       ack_err_clr_s1;
  logic       arm_err_clr_s1;
  logic       ep0_lock;
  logic       ep0_arm_drop_s1;
  logic       unlock_fire;
  pbuf_word_t setup_data_q;
  tag_t       setup_tag_q;
  logic       setup_pending_q;
  logic       ack_wait_q;
  logic       ep0_in_flushed_q;
  logic       arm_err_q;
  logic       ack_err_q;
  tag_t       unlock_tag_q;
  logic       unlock_set_q;
  logic       flush_done_unused;

  assign setup_valid = pbuf_regs_setup_i.valid;
  assign setup_ctrl_wr_s1 = acc_byte0_wr_s1 && (acc_off_s1 == SetupCtrlOff);
  // The acknowledge names the SETUP it answers. A stale tag means a newer SETUP
  // landed after software read the old one; a SETUP arriving with the acknowledge
  // supersedes it too, as software has not seen it yet.
  assign setup_ack_req_s1 = setup_ctrl_wr_s1 && acc_wdata_s1[SetupCtrlPendingBit];
  assign setup_ack_tag_ok_s1 = (acc_wdata_s1[SetupCtrlTagLsb+:TagW] == setup_tag_q) && !setup_valid;
  assign setup_ack_s1 = setup_ack_req_s1 && setup_ack_tag_ok_s1 && setup_pending_q;
  assign ack_err_set_s1 = setup_ack_req_s1 && !setup_ack_tag_ok_s1;
  assign ack_err_clr_s1 = setup_ctrl_wr_s1 && acc_wdata_s1[SetupCtrlAckErrBit];
  assign arm_err_clr_s1 = setup_ctrl_wr_s1 && acc_wdata_s1[SetupCtrlArmErrBit];
  assign ep0_lock = setup_pending_q | setup_valid;

  // EP0 ARM while a SETUP is pending: not forwarded, answered without err.
  assign ep0_arm_drop_s1  = acc_byte0_wr_s1 && (in_dma_hit_s1 || out_dma_hit_s1)
                         && (dma_ring_s1 == '0)
                         && (dma_sel_s1 == DmaRegCtrl)
                         && acc_wdata_s1[XctrlArmBit] && ep0_lock;

  // EP0 OUT's flush is the SETUP itself; EP0 IN's flush done must follow it.
  assign unlock_fire = ack_wait_q && ep0_in_flushed_q && !setup_valid;
  assign flush_done_unused = ^pbuf_regs_in_flush_done_i[NumIn:1];

  logic setup_en;
  assign setup_en = setup_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_data_q <= '0;
      setup_tag_q  <= '0;
    end else if (setup_en) begin
      setup_data_q <= pbuf_regs_setup_i.data;
      setup_tag_q  <= pbuf_regs_setup_i.tag;
    end
  end

  logic setup_pending_en;
  assign setup_pending_en = setup_valid | setup_ack_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_pending_q <= 1'b0;
    end else if (setup_pending_en) begin
      setup_pending_q <= setup_valid;
    end
  end

  logic ack_wait_en;
  assign ack_wait_en = setup_valid | setup_ack_s1 | unlock_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_wait_q <= 1'b0;
    end else if (ack_wait_en) begin
      ack_wait_q <= setup_ack_s1;
    end
  end

  // A flush done in the SETUP's own cycle is taken as an older one.
  logic ep0_in_flushed_en;
  assign ep0_in_flushed_en = setup_valid | pbuf_regs_in_flush_done_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ep0_in_flushed_q <= 1'b0;
    end else if (ep0_in_flushed_en) begin
      ep0_in_flushed_q <= !setup_valid;
    end
  end

  logic arm_err_en;
  assign arm_err_en = ep0_arm_drop_s1 | arm_err_clr_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_err_q <= 1'b0;
    end else if (arm_err_en) begin
      arm_err_q <= ep0_arm_drop_s1;
    end
  end

  // A refused acknowledge that also writes the clear bit stays visible.
  logic ack_err_en;
  assign ack_err_en = ack_err_set_s1 | ack_err_clr_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_err_q <= 1'b0;
    end else if (ack_err_en) begin
      ack_err_q <= ack_err_set_s1;
    end
  end

  logic unlock_tag_en;
  assign unlock_tag_en = unlock_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlock_tag_q <= '0;
    end else if (unlock_tag_en) begin
      unlock_tag_q <= setup_tag_q;
    end
  end

  logic unlock_set_en;
  assign unlock_set_en = unlock_fire | unlock_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlock_set_q <= 1'b0;
    end else if (unlock_set_en) begin
      unlock_set_q <= unlock_fire;
    end
  end

  // ------------------------------------------------------------------------
  // Ring configuration and control
  // ------------------------------------------------------------------------
  reg_data_t            in_ring_rdata_s1;
  reg_data_t            out_ring_rdata_s1;
  logic      [ NumIn:0] in_stall_clr;
  logic      [NumOut:0] out_stall_clr;
  logic      [ NumIn:0] in_cfg_err;
  logic      [NumOut:0] out_cfg_err;

  // SETUP clears both EP0 stalls in prot; a stale stall in a cmd slot then
  // goes out cleared.
  always_comb begin
    in_stall_clr     = evt_stall_clr ? evt_word.in_mask[NumIn:0] : '0;
    out_stall_clr    = evt_stall_clr ? evt_word.out_mask[NumOut:0] : '0;
    in_stall_clr[0]  = in_stall_clr[0] | setup_valid;
    out_stall_clr[0] = out_stall_clr[0] | setup_valid;
  end

  mkv_regs_ring #(
      .NumRings(NumIn + 1),
      .RamWords(TxRamWords),
      .HiBwOk  (HiBwOk)
  ) u_in_ring (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .acc_ring_wr_s1_i     (acc_wr_s1 & in_ring_hit_s1),
      .acc_ring_ctrl_s1_i   (acc_off_s1[RingCtrlSelBit]),
      .acc_ring_idx_s1_i    (ring_idx_s1),
      .acc_ring_wdata_s1_i  (acc_wdata_s1),
      .acc_ring_be_s1_i     (acc_be_s1),
      .ring_acc_rdata_s1_o  (in_ring_rdata_s1),
      .setup_ring_ep0_lock_i(ep0_lock),
      .evt_ring_bus_reset_i (evt_bus_reset),
      .evt_ring_stall_clr_i (in_stall_clr),
      .ring_cfg_o           (regs_in_cfg_o),
      .ring_cfg_set_o       (regs_pbuf_in_cfg_set_o),
      .ring_stall_o         (regs_pbuf_in_stall_o),
      .ring_stall_set_o     (regs_pbuf_in_stall_set_o),
      .ring_toggle_clr_o    (regs_pbuf_in_toggle_clr_o),
      .ring_cfg_err_o       (in_cfg_err)
  );

  mkv_regs_ring #(
      .NumRings(NumOut + 1),
      .RamWords(RxRamWords),
      .HiBwOk  (1'b0)
  ) u_out_ring (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .acc_ring_wr_s1_i     (acc_wr_s1 & out_ring_hit_s1),
      .acc_ring_ctrl_s1_i   (acc_off_s1[RingCtrlSelBit]),
      .acc_ring_idx_s1_i    (ring_idx_s1),
      .acc_ring_wdata_s1_i  (acc_wdata_s1),
      .acc_ring_be_s1_i     (acc_be_s1),
      .ring_acc_rdata_s1_o  (out_ring_rdata_s1),
      .setup_ring_ep0_lock_i(ep0_lock),
      .evt_ring_bus_reset_i (evt_bus_reset),
      .evt_ring_stall_clr_i (out_stall_clr),
      .ring_cfg_o           (regs_out_cfg_o),
      .ring_cfg_set_o       (regs_pbuf_out_cfg_set_o),
      .ring_stall_o         (regs_pbuf_out_stall_o),
      .ring_stall_set_o     (regs_pbuf_out_stall_set_o),
      .ring_toggle_clr_o    (regs_pbuf_out_toggle_clr_o),
      .ring_cfg_err_o       (out_cfg_err)
  );

  // ------------------------------------------------------------------------
  // Interrupts
  // ------------------------------------------------------------------------
  int_bits_t  int_set;
  err_bits_t  err_set;
  wake_bits_t wake_set;
  logic       irq_hit_s1;
  reg_data_t  irq_rdata_s1;

  assign wake_set.host_resume     = lpm_regs_wake_set_i.host_resume;
  assign wake_set.rwake_done      = lpm_regs_wake_set_i.rwake_done;
  assign wake_set.resumed_by_host = lpm_regs_wake_set_i.resumed_by_host;

  always_comb begin
    int_set           = '0;
    int_set.bus_reset = evt_bus_reset;
    int_set.suspend   = evt_suspend;
    int_set.resume    = evt_resume;
    int_set.sof       = evt_sof;
    int_set.setup     = setup_valid;
    int_set.wake      = |lpm_regs_wake_set_i;
    int_set.pkt_err   = evt_error;
    int_set.cfg_err   = |{in_cfg_err, out_cfg_err};
    int_set.speed     = evt_speed;

    err_set           = '0;
    if (evt_error) begin
      err_set.crc     = evt_word.err.crc;
      err_set.pid     = evt_word.err.pid;
      err_set.rx      = evt_word.err.rx;
      err_set.babble  = evt_word.err.babble;
      err_set.timeout = evt_word.err.timeout;
      err_set.seq     = evt_word.err.seq;
    end
  end

  mkv_regs_irq #(
      .NumIn (NumIn),
      .NumOut(NumOut)
  ) u_irq (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .acc_irq_valid_s1_i   (acc_valid_s1),
      .acc_irq_off_s1_i     (acc_off_s1),
      .acc_irq_we_s1_i      (acc_we_s1),
      .acc_irq_wdata_s1_i   (acc_wdata_s1),
      .acc_irq_be_s1_i      (acc_be_s1),
      .irq_acc_hit_s1_o     (irq_hit_s1),
      .irq_acc_rdata_s1_o   (irq_rdata_s1),
      .src_irq_int_set_i    (int_set),
      .src_irq_err_set_i    (err_set),
      .src_irq_wake_set_i   (wake_set),
      .src_irq_in_done_i    (dma_regs_in_done_i),
      .src_irq_out_done_i   (dma_regs_out_done_i),
      .src_irq_in_err_i     (dma_regs_in_err_i),
      .src_irq_out_err_i    (dma_regs_out_err_i),
      .src_irq_underrun_i   (evt_underrun ? evt_word.in_mask[NumIn:0] : '0),
      .src_irq_cfg_err_in_i (in_cfg_err),
      .src_irq_cfg_err_out_i(out_cfg_err),
      .irq_o                (irq_o)
  );

  // ------------------------------------------------------------------------
  // DMA registers: forwarded as a one-cycle req from the decode stage
  // ------------------------------------------------------------------------
  assign acc_fwd_s1 = acc_valid_s1 && (in_dma_hit_s1 || out_dma_hit_s1) && !ep0_arm_drop_s1;

  always_comb begin
    regs_dma_reg_o.req     = acc_fwd_s1;
    regs_dma_reg_o.we      = acc_we_s1;
    regs_dma_reg_o.dir_in  = ~acc_off_s1[DmaWinLsb];  // 0x200 IN, 0x300 OUT
    regs_dma_reg_o.ring    = dma_ring_s1;
    regs_dma_reg_o.reg_sel = dma_sel_s1;
    regs_dma_reg_o.wdata   = acc_wdata_s1;
    regs_dma_reg_o.be      = acc_be_s1;
  end

  // ------------------------------------------------------------------------
  // Read data of the decode stage
  // ------------------------------------------------------------------------
  logic      glb_hit_s1;
  reg_data_t glb_rdata_s1;
  reg_data_t rdata_s1;

  always_comb begin
    glb_hit_s1   = 1'b1;
    glb_rdata_s1 = '0;
    case (acc_off_s1)
      IdOff: begin
        glb_rdata_s1 = IdValue;
      end
      CtrlOff: begin
        glb_rdata_s1[CtrlRunBit]     = ctrl_run_q;
        glb_rdata_s1[CtrlHsEnBit]    = ctrl_hs_en_q;
        glb_rdata_s1[CtrlRwakeEnBit] = ctrl_rwake_en_q;
      end
      StatusOff: begin
        glb_rdata_s1[StatusHsBit]            = status_hs_q;
        glb_rdata_s1[StatusSuspendedBit]     = status_suspended_q;
        glb_rdata_s1[StatusEpochLsb+:EpochW] = status_epoch_q;
      end
      DevAddrOff:  glb_rdata_s1[DevAddrW-1:0] = dev_addr_q;
      FrameOff: begin
        glb_rdata_s1[FrameW-1:0]              = frame_q;
        glb_rdata_s1[FrameUframeLsb+:UframeW] = uframe_q;
      end
      SetupLoOff:  glb_rdata_s1 = setup_data_q[31:0];
      SetupHiOff:  glb_rdata_s1 = setup_data_q[63:32];
      SetupCtrlOff: begin
        glb_rdata_s1[SetupCtrlPendingBit]   = setup_pending_q;
        glb_rdata_s1[SetupCtrlArmErrBit]    = arm_err_q;
        glb_rdata_s1[SetupCtrlAckErrBit]    = ack_err_q;
        glb_rdata_s1[SetupCtrlTagLsb+:TagW] = setup_tag_q;
      end
      RwakeReqOff: glb_rdata_s1[0] = rwake_req_q;
      default:     glb_hit_s1 = 1'b0;
    endcase
  end

  // The hits are exclusive: an AND-OR mux.
  assign rdata_s1 = ({ObiDataW{glb_hit_s1}} & glb_rdata_s1)
                  | ({ObiDataW{irq_hit_s1}} & irq_rdata_s1)
                  | ({ObiDataW{in_ring_hit_s1}} & in_ring_rdata_s1)
                  | ({ObiDataW{out_ring_hit_s1}} & out_ring_rdata_s1);

  assign acc_rdata_s1 = acc_we_s1 ? '0 : rdata_s1;
  assign acc_err_s1   = !(glb_hit_s1 || irq_hit_s1 || in_ring_hit_s1 || out_ring_hit_s1
                          || in_dma_hit_s1 || out_dma_hit_s1);

  // ------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------
  assign regs_pbuf_dev_addr_o = dev_addr_q;
  assign regs_pbuf_dev_addr_set_o = dev_addr_set_q;
  assign regs_pbuf_unlock_tag_o = unlock_tag_q;
  assign regs_pbuf_unlock_set_o = unlock_set_q;
  assign regs_pbuf_ctrl_o.run = ctrl_run_q;
  assign regs_pbuf_ctrl_o.hs_en = ctrl_hs_en_q;
  assign regs_pbuf_ctrl_set_o = ctrl_set_q;
  assign regs_lpm_rwake_req_o = rwake_req_q;
  assign regs_lpm_rwake_en_o = ctrl_rwake_en_q;
  assign regs_lpm_run_o = ctrl_run_q;
  assign regs_lpm_wake_ack_o = wake_ack_q;

endmodule
