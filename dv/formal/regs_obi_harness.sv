// Formal harness for mkv_regs_obi: free OBI manager under OBI's rule (address phase held
// from req until gnt), free decode answers (never forwarded and err at once), dma read data and port close; reset at the
// first step only.
module regs_obi_harness
  import mkv_pkg::*;
  import mkv_regs_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input obi_req_t  reg_obi_req_i,
    input logic      acc_obi_err_s1_i,
    input reg_data_t acc_obi_rdata_s1_i,
    input logic      acc_obi_fwd_s1_i,
    input reg_data_t dma_regs_rdata_i,
    input logic      lpm_regs_stop_i
);

  logic      init;
  obi_rsp_t  rsp;
  logic      acc_valid;
  reg_off_t  acc_off;
  logic      acc_we;
  reg_be_t   acc_be;
  reg_data_t acc_wdata;
  logic      busy;
  logic      held_q;     // req without gnt last cycle
  obi_req_t  req_q;

  mkv_formal_init u_init (.init_o(init));

  mkv_regs_obi u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_obi_req_i     (reg_obi_req_i),
      .reg_obi_rsp_o     (rsp),
      .obi_acc_valid_s1_o(acc_valid),
      .obi_acc_off_s1_o  (acc_off),
      .obi_acc_we_s1_o   (acc_we),
      .obi_acc_be_s1_o   (acc_be),
      .obi_acc_wdata_s1_o(acc_wdata),
      .acc_obi_err_s1_i  (acc_obi_err_s1_i),
      .acc_obi_rdata_s1_i(acc_obi_rdata_s1_i),
      .acc_obi_fwd_s1_i  (acc_obi_fwd_s1_i),
      .dma_regs_rdata_i  (dma_regs_rdata_i),
      .lpm_regs_stop_i   (lpm_regs_stop_i),
      .obi_busy_o        (busy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      req_q  <= '0;
    end else begin
      held_q <= reg_obi_req_i.req & ~rsp.gnt;
      req_q  <= reg_obi_req_i;
    end
  end

  always_comb begin
    assume (rst_ni == !init);
    if (rst_ni && held_q) begin
      assume (reg_obi_req_i == req_q);
    end
    // The decode forwards to dma only an offset that has a register (err is for unmapped
    // offsets, architecture section 7).
    assume (!(acc_obi_fwd_s1_i && acc_obi_err_s1_i));
  end

  // Reachability: a forwarded read answered, a stop right after a request.
  logic fwd_seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_seen_q <= 1'b0;
    end else if (acc_valid && acc_obi_fwd_s1_i && !acc_we) begin
      fwd_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cov_fwd_read : cover (fwd_seen_q && rsp.rvalid);
      cov_stop_held : cover (held_q && lpm_regs_stop_i && !rsp.gnt);
      cov_req_waiting : cover (rsp.rvalid && held_q);
    end
  end

endmodule
