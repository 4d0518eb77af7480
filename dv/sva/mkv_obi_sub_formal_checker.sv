// Checker for mkv_regs_obi (architecture section 7): one decode and one rvalid per grant,
// in order and bounded, matching data and err, busy to the response, no gnt once closed.
// Immediate form under FORMAL (sby), concurrent SVA otherwise.
module mkv_obi_sub_formal_checker
  import mkv_pkg::*;
  import mkv_regs_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input obi_req_t  reg_obi_req_i,
    input obi_rsp_t  reg_obi_rsp_o,
    input logic      obi_acc_valid_s1_o,
    input reg_off_t  obi_acc_off_s1_o,
    input logic      obi_acc_we_s1_o,
    input reg_be_t   obi_acc_be_s1_o,
    input reg_data_t obi_acc_wdata_s1_o,
    input logic      acc_obi_err_s1_i,
    input reg_data_t acc_obi_rdata_s1_i,
    input logic      acc_obi_fwd_s1_i,
    input reg_data_t dma_regs_rdata_i,
    input logic      lpm_regs_stop_i,
    input logic      obi_busy_o
);

  logic      grant;
  logic      owed_q;         // granted, response not yet given
  logic [1:0] age_q;         // cycles since the grant
  logic      grant_q;        // a grant last cycle: its decode stage is now
  obi_req_t  granted_q;      // that request
  logic      stop_q;         // port closed last cycle
  logic      fwd_q;          // decode stage last cycle was forwarded to dma
  logic      exp_valid;      // the response due this cycle
  logic      exp_err_d;
  reg_data_t exp_rdata_d;
  logic      exp_valid_q;
  logic      exp_err_q;
  reg_data_t exp_rdata_q;
  logic      fwd_we_q;
  logic      fwd_err_q;

  assign grant = reg_obi_req_i.req & reg_obi_rsp_o.gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q    <= 1'b0;
      age_q     <= '0;
      grant_q   <= 1'b0;
      granted_q <= '0;
      stop_q    <= 1'b0;
      fwd_q     <= 1'b0;
      fwd_we_q  <= 1'b0;
      fwd_err_q <= 1'b0;
    end else begin
      owed_q    <= grant | (owed_q & ~reg_obi_rsp_o.rvalid);
      age_q     <= grant ? '0 : (owed_q && age_q != 2'd3) ? age_q + 1'b1 : age_q;
      grant_q   <= grant;
      granted_q <= reg_obi_req_i;
      stop_q    <= lpm_regs_stop_i;
      fwd_q     <= obi_acc_valid_s1_o & acc_obi_fwd_s1_i;
      fwd_we_q  <= obi_acc_we_s1_o;
      fwd_err_q <= acc_obi_err_s1_i;
    end
  end

  // Expected response: the decode stage's answer, or for a forwarded access dma's read
  // data one cycle later (0 on a write).
  always_comb begin
    exp_valid   = (obi_acc_valid_s1_o & ~acc_obi_fwd_s1_i) | fwd_q;
    exp_err_d   = fwd_q ? fwd_err_q : acc_obi_err_s1_i;
    exp_rdata_d = fwd_q ? (fwd_we_q ? '0 : dma_regs_rdata_i) : acc_obi_rdata_s1_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_valid_q <= 1'b0;
      exp_err_q   <= 1'b0;
      exp_rdata_q <= '0;
    end else begin
      exp_valid_q <= exp_valid;
      exp_err_q   <= exp_err_d;
      exp_rdata_q <= exp_rdata_d;
    end
  end

  logic one_owed_ok;
  logic rvalid_owed_ok;
  logic rsp_time_ok;
  logic decode_ok;
  logic rsp_ok;
  logic busy_ok;
  logic closed_ok;

  // At most one access in flight: no grant while one is owed, unless answered now.
  assign one_owed_ok    = ~grant | ~owed_q | reg_obi_rsp_o.rvalid;
  assign rvalid_owed_ok = ~reg_obi_rsp_o.rvalid | owed_q;
  assign rsp_time_ok    = ~owed_q | (age_q != 2'd3) | reg_obi_rsp_o.rvalid;
  assign decode_ok      = (obi_acc_valid_s1_o == grant_q) &
                          (~grant_q | ((obi_acc_off_s1_o == {granted_q.addr[RegAddrW-1:2], 2'b00}) &
                                       (obi_acc_we_s1_o == granted_q.we) &
                                       (obi_acc_be_s1_o == granted_q.be) &
                                       (obi_acc_wdata_s1_o == granted_q.wdata)));
  assign rsp_ok         = (reg_obi_rsp_o.rvalid == exp_valid_q) &
                          (~reg_obi_rsp_o.rvalid | ((reg_obi_rsp_o.err == exp_err_q) &
                                                    (reg_obi_rsp_o.rdata == exp_rdata_q)));
  assign busy_ok        = ~(owed_q | reg_obi_rsp_o.gnt) | obi_busy_o;
  assign closed_ok      = ~stop_q | ~reg_obi_rsp_o.gnt;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      sub_one_owed : assert (one_owed_ok);
      sub_rvalid_owed : assert (rvalid_owed_ok);
      sub_rsp_time : assert (rsp_time_ok);
      sub_decode_once : assert (decode_ok);
      sub_rsp_match : assert (rsp_ok);
      sub_busy : assert (busy_ok);
      sub_closed_no_gnt : assert (closed_ok);
    end
  end
`else
  sub_one_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_owed_ok)
  else begin
    $display("TEST FAILED: %m: regs OBI granted a second access before the response");
    $fatal(1, "regs OBI");
  end

  sub_rvalid_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_owed_ok)
  else begin
    $display("TEST FAILED: %m: regs OBI rvalid with no granted access");
    $fatal(1, "regs OBI");
  end

  sub_rsp_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_time_ok)
  else begin
    $display("TEST FAILED: %m: regs OBI no response within three cycles of gnt");
    $fatal(1, "regs OBI");
  end

  sub_decode_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decode_ok)
  else begin
    $display("TEST FAILED: %m: regs OBI decode stage is not the granted access");
    $fatal(1, "regs OBI");
  end

  sub_rsp_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_ok)
  else begin
    $display("TEST FAILED: %m: regs OBI response is not its access's decode result");
    $fatal(1, "regs OBI");
  end

  sub_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_ok)
  else begin
    $display("TEST FAILED: %m: regs OBI busy low with an access in flight");
    $fatal(1, "regs OBI");
  end

  sub_closed_no_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closed_ok)
  else begin
    $display("TEST FAILED: %m: regs OBI gnt after the port closed for a clock stop");
    $fatal(1, "regs OBI");
  end
`endif

endmodule

bind mkv_regs_obi mkv_obi_sub_formal_checker u_obi_sub_formal_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .reg_obi_req_i     (reg_obi_req_i),
    .reg_obi_rsp_o     (reg_obi_rsp_o),
    .obi_acc_valid_s1_o(obi_acc_valid_s1_o),
    .obi_acc_off_s1_o  (obi_acc_off_s1_o),
    .obi_acc_we_s1_o   (obi_acc_we_s1_o),
    .obi_acc_be_s1_o   (obi_acc_be_s1_o),
    .obi_acc_wdata_s1_o(obi_acc_wdata_s1_o),
    .acc_obi_err_s1_i  (acc_obi_err_s1_i),
    .acc_obi_rdata_s1_i(acc_obi_rdata_s1_i),
    .acc_obi_fwd_s1_i  (acc_obi_fwd_s1_i),
    .dma_regs_rdata_i  (dma_regs_rdata_i),
    .lpm_regs_stop_i   (lpm_regs_stop_i),
    .obi_busy_o        (obi_busy_o)
);
