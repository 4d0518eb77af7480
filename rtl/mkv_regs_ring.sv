// Ring configuration and control registers of one direction (IN_CFG/IN_CTRL or
// OUT_CFG/OUT_CTRL). CFG writes are checked one stage after the decode stage
// and committed with the ring's set pulse; a refused one leaves the ring disabled.
module mkv_regs_ring
  import mkv_pkg::*;
  import mkv_regs_pkg::*;
#(
    parameter int unsigned NumRings = 9,    // EP0 plus the data rings of this direction
    parameter int unsigned RamWords = 512,  // 64-bit words of this direction's data RAM
    parameter bit          HiBwOk   = 1'b1  // mult 2-3 allowed on iso data rings
) (
    input logic clk_i,
    input logic rst_ni,

    // Decode stage: access to this direction's window, ring already range-checked
    input  logic      acc_ring_wr_s1_i,
    input  logic      acc_ring_ctrl_s1_i,   // 1 = CTRL, 0 = CFG
    input  ring_idx_t acc_ring_idx_s1_i,
    input  reg_data_t acc_ring_wdata_s1_i,
    input  reg_be_t   acc_ring_be_s1_i,
    output reg_data_t ring_acc_rdata_s1_o,

    input logic                setup_ring_ep0_lock_i,  // SETUP pending: EP0 STALL refused
    input logic                evt_ring_bus_reset_i,   // data rings disabled, stalls cleared
    input logic [NumRings-1:0] evt_ring_stall_clr_i,   // prot cleared these stalls

    output ring_cfg_t [NumRings-1:0] ring_cfg_o,
    output logic      [NumRings-1:0] ring_cfg_set_o,
    output logic      [NumRings-1:0] ring_stall_o,
    output logic      [NumRings-1:0] ring_stall_set_o,
    output logic      [NumRings-1:0] ring_toggle_clr_o,
    output logic      [NumRings-1:0] ring_cfg_err_o      // CFG write refused (pulse)
);

  localparam int unsigned BufWordsW = MpsW - ByteOffW + 2;  // 2 * ceil(mps / 8)
  localparam int unsigned RoomW = RamAddrW + 2;  // RamWords - base, MSB = borrow
  // MULT 0 reads as 1, from reset on, so consumers never see 0.
  localparam ring_cfg_t CfgReset = '{
      enable: 1'b0,
      ep_type: EpCtrl,
      mult: 2'd1,
      mps: '0,
      base: '0
  };

  ring_cfg_t [ NumRings-1:0] cfg_q;
  logic      [ NumRings-1:0] cfg_en;
  ring_cfg_t [ NumRings-1:0] cfg_d;
  logic      [ NumRings-1:0] cfg_set_d;
  logic      [ NumRings-1:0] cfg_set_q;
  logic      [ NumRings-1:0] stall_q;
  logic      [ NumRings-1:0] stall_en;
  logic      [ NumRings-1:0] stall_d;
  logic      [ NumRings-1:0] stall_set_d;
  logic      [ NumRings-1:0] stall_set_q;
  logic      [ NumRings-1:0] toggle_clr_d;
  logic      [ NumRings-1:0] toggle_clr_q;
  logic      [ NumRings-1:0] cfg_set_en;
  logic      [ NumRings-1:0] stall_set_en;
  logic      [ NumRings-1:0] toggle_clr_en;

  logic                      cfg_wr_s1;
  logic                      ctrl_wr_s1;
  ring_cfg_t                 cfg_old_s1;
  reg_data_t                 cfg_old_reg_s1;
  logic                      stall_old_s1;
  cfg_reg_t                  cfg_new_s1;
  logic      [BufWordsW-1:0] buf_words_s1;
  logic      [    RoomW-1:0] room_s1;

  // Check stage (s2)
  logic                      chk_valid_q;
  ring_idx_t                 chk_ring_q;
  ring_cfg_t                 chk_cfg_q;
  logic      [BufWordsW-1:0] chk_buf_words_q;
  logic      [    RoomW-1:0] chk_room_q;
  logic                      chk_ep0_s2;
  logic                      chk_mps_ok_s2;
  logic                      chk_region_ok_s2;
  logic                      chk_mult_ok_s2;
  logic                      chk_ok_s2;
  ring_cfg_t                 chk_cfg_s2;

  // ------------------------------------------------------------------------
  // Decode stage: merge the write into the current value, start the check
  // ------------------------------------------------------------------------
  assign cfg_wr_s1  = acc_ring_wr_s1_i & ~acc_ring_ctrl_s1_i;
  assign ctrl_wr_s1 = acc_ring_wr_s1_i & acc_ring_ctrl_s1_i & acc_ring_be_s1_i[0];

  always_comb begin
    cfg_old_s1   = '0;
    stall_old_s1 = 1'b0;
    for (int r = 0; r < NumRings; r++) begin
      if (acc_ring_idx_s1_i == ring_idx_t'(r)) begin
        cfg_old_s1   = cfg_q[r];
        stall_old_s1 = stall_q[r];
      end
    end
  end

  assign cfg_old_reg_s1 = reg_data_t'(cfg_to_reg(cfg_old_s1));

  always_comb begin
    cfg_new_s1      = cfg_reg_t'(be_merge(cfg_old_reg_s1, acc_ring_wdata_s1_i, acc_ring_be_s1_i));
    cfg_new_s1.rsvd = '0;
    if (cfg_new_s1.mult == 2'd0) begin
      cfg_new_s1.mult = 2'd1;
    end
  end

  // The two halves of the region check run in parallel; s2 compares them.
  assign buf_words_s1 = {mps_words(cfg_new_s1.mps), 1'b0};
  assign room_s1 = RoomW'(RamWords) - RoomW'(cfg_new_s1.base);

  assign ring_acc_rdata_s1_o = acc_ring_ctrl_s1_i ? reg_data_t'(stall_old_s1) : cfg_old_reg_s1;

  logic chk_valid_en;
  assign chk_valid_en = cfg_wr_s1 | chk_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q <= 1'b0;
    end else if (chk_valid_en) begin
      chk_valid_q <= cfg_wr_s1;
    end
  end

  logic chk_en;
  assign chk_en = cfg_wr_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_ring_q      <= '0;
      chk_cfg_q       <= '0;
      chk_buf_words_q <= '0;
      chk_room_q      <= '0;
    end else if (chk_en) begin
      chk_ring_q      <= acc_ring_idx_s1_i;
      chk_cfg_q       <= cfg_from_reg(cfg_new_s1);
      chk_buf_words_q <= buf_words_s1;
      chk_room_q      <= room_s1;
    end
  end

  // ------------------------------------------------------------------------
  // Check stage: only a write that enables the ring is checked
  // ------------------------------------------------------------------------
  assign chk_ep0_s2 = (chk_ring_q == '0);

  always_comb begin
    chk_mps_ok_s2 = (chk_cfg_q.mps != '0) && (chk_cfg_q.mps <= MpsW'(MpsMax));
    if (chk_cfg_q.ep_type == EpBulk && chk_cfg_q.mps > MpsW'(MpsMaxBulk)) begin
      chk_mps_ok_s2 = 1'b0;
    end
    if (chk_cfg_q.ep_type == EpCtrl && chk_cfg_q.mps > MpsW'(MpsMaxCtrl)) begin
      chk_mps_ok_s2 = 1'b0;
    end
  end

  // EP0 has its own arrays and ignores BASE.
  assign chk_region_ok_s2 = chk_ep0_s2
                          ? (chk_cfg_q.mps <= MpsW'(MpsMaxEp0))
                          : (!chk_room_q[RoomW-1] &&
                             (RoomW'(chk_buf_words_q) <= chk_room_q));

  assign chk_mult_ok_s2 = (chk_cfg_q.mult <= 2'd1)
                        || (HiBwOk && !chk_ep0_s2 && chk_cfg_q.ep_type == EpIso);

  assign chk_ok_s2 = !chk_cfg_q.enable || (chk_mps_ok_s2 && chk_region_ok_s2 && chk_mult_ok_s2);

  always_comb begin
    chk_cfg_s2        = chk_cfg_q;
    chk_cfg_s2.enable = chk_cfg_q.enable & chk_ok_s2;
  end

  // ------------------------------------------------------------------------
  // Per-ring state
  // ------------------------------------------------------------------------
  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      cfg_set_d[r]      = chk_valid_q && (chk_ring_q == ring_idx_t'(r));
      ring_cfg_err_o[r] = cfg_set_d[r] && !chk_ok_s2;
      // A bus reset wins over a commit in the same cycle: prot has disabled the ring.
      cfg_d[r]          = cfg_set_d[r] ? chk_cfg_s2 : cfg_q[r];
      if (evt_ring_bus_reset_i && r != 0) begin
        cfg_d[r].enable = 1'b0;
      end
      cfg_en[r] = cfg_set_d[r] || (evt_ring_bus_reset_i && r != 0 && cfg_q[r].enable);

      // EP0 STALL cannot be set while a SETUP is unacknowledged.
      stall_set_d[r]    = ctrl_wr_s1 && (acc_ring_idx_s1_i == ring_idx_t'(r))
                       && !(r == 0 && setup_ring_ep0_lock_i
                            && acc_ring_wdata_s1_i[RingCtrlStallBit]);
      toggle_clr_d[r]   = ctrl_wr_s1 && (acc_ring_idx_s1_i == ring_idx_t'(r))
                       && acc_ring_wdata_s1_i[RingCtrlToggleClrBit];
      // A clear from prot (bus reset, SETUP) wins: a stall set pulse in the
      // same cycle then sends the cleared value.
      stall_d[r]        = (evt_ring_bus_reset_i || evt_ring_stall_clr_i[r])
                        ? 1'b0 : acc_ring_wdata_s1_i[RingCtrlStallBit];
      stall_en[r]       = stall_set_d[r]
                       || ((evt_ring_bus_reset_i || evt_ring_stall_clr_i[r]) && stall_q[r]);
    end
  end

  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[r] <= CfgReset;
      end else if (cfg_en[r]) begin
        cfg_q[r] <= cfg_d[r];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stall_q[r] <= 1'b0;
      end else if (stall_en[r]) begin
        stall_q[r] <= stall_d[r];
      end
    end

    // Set pulses rise with the new value; pbuf reads the value when it sends
    // the slot. A refused CFG write also pulses, so prot learns the disable.
    assign cfg_set_en[r] = cfg_set_d[r] | cfg_set_q[r];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_set_q[r] <= 1'b0;
      end else if (cfg_set_en[r]) begin
        cfg_set_q[r] <= cfg_set_d[r];
      end
    end

    assign stall_set_en[r] = stall_set_d[r] | stall_set_q[r];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stall_set_q[r] <= 1'b0;
      end else if (stall_set_en[r]) begin
        stall_set_q[r] <= stall_set_d[r];
      end
    end

    assign toggle_clr_en[r] = toggle_clr_d[r] | toggle_clr_q[r];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        toggle_clr_q[r] <= 1'b0;
      end else if (toggle_clr_en[r]) begin
        toggle_clr_q[r] <= toggle_clr_d[r];
      end
    end
  end

  assign ring_cfg_o        = cfg_q;
  assign ring_cfg_set_o    = cfg_set_q;
  assign ring_stall_o      = stall_q;
  assign ring_stall_set_o  = stall_set_q;
  assign ring_toggle_clr_o = toggle_clr_q;

endmodule
