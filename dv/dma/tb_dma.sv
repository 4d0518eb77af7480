// Unit bench top for mkv_dma: OBI memory model, behavioural sys-side packet buffer,
// register driver. +test=<name> +seed=<n>; MKV_CFG_SINGLE builds the 2 + 2 ring version.
module tb_dma;
  import mkv_pkg::*;
  import mkv_obi_pkg::*;
  import mkv_dma_tb_pkg::*;

`ifdef MKV_CFG_SINGLE
  localparam int unsigned NumIn = 2;
  localparam int unsigned NumOut = 2;
  localparam int unsigned TxRamWords = 128;
  localparam int unsigned RxRamWords = 128;
`else
  localparam int unsigned NumIn = 8;
  localparam int unsigned NumOut = 8;
  localparam int unsigned TxRamWords = 512;
  localparam int unsigned RxRamWords = 512;
`endif

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;  // sys_clk, 400 MHz

  mkv_dma_tb_if dif (
      .clk  (clk),
      .rst_n(rst_n)
  );

  mkv_obi_if obi_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  obi_req_t            dma_obi_req;
  obi_rsp_t            dma_obi_rsp;
  logic     [ NumIn:0] dma_in_done;
  logic     [NumOut:0] dma_out_done;
  logic     [ NumIn:0] dma_in_err;
  logic     [NumOut:0] dma_out_err;
  logic     [ NumIn:0] dma_in_flush;
  logic     [NumOut:0] dma_out_busy;

  assign obi_if.req         = dma_obi_req.req;
  assign obi_if.addr        = dma_obi_req.addr;
  assign obi_if.we          = dma_obi_req.we;
  assign obi_if.be          = dma_obi_req.be;
  assign obi_if.wdata       = dma_obi_req.wdata;
  assign dma_obi_rsp.gnt    = obi_if.gnt;
  assign dma_obi_rsp.rvalid = obi_if.rvalid;
  assign dma_obi_rsp.rdata  = obi_if.rdata;
  assign dma_obi_rsp.err    = obi_if.err;

  assign dif.in_done        = MaxRings'(dma_in_done);
  assign dif.out_done       = MaxRings'(dma_out_done);
  assign dif.in_err         = MaxRings'(dma_in_err);
  assign dif.out_err        = MaxRings'(dma_out_err);
  assign dif.in_flush       = MaxRings'(dma_in_flush);
  assign dif.out_busy       = MaxRings'(dma_out_busy);

  mkv_dma #(
      .NumIn (NumIn),
      .NumOut(NumOut)
  ) u_dma (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .dma_obi_req_o             (dma_obi_req),
      .dma_obi_rsp_i             (dma_obi_rsp),
      .regs_dma_reg_i            (dif.reg_req),
      .dma_regs_rdata_o          (dif.reg_rdata),
      .regs_dma_in_cfg_i         (dif.in_cfg[NumIn:0]),
      .regs_dma_out_cfg_i        (dif.out_cfg[NumOut:0]),
      .dma_regs_in_done_o        (dma_in_done),
      .dma_regs_out_done_o       (dma_out_done),
      .dma_regs_in_err_o         (dma_in_err),
      .dma_regs_out_err_o        (dma_out_err),
      .pbuf_dma_evt_i            (dif.evt),
      .pbuf_dma_ep0_abort_i      (dif.ep0_abort),
      .dma_pbuf_tx_wr_o          (dif.tx_wr),
      .dma_pbuf_rx_rd_o          (dif.rx_rd),
      .pbuf_dma_rx_rdata_i       (dif.rx_rdata),
      .pbuf_dma_in_space_i       (dif.in_space[NumIn:0]),
      .dma_pbuf_in_commit_o      (dif.in_commit),
      .pbuf_dma_in_commit_ready_i(dif.in_commit_ready),
      .dma_pbuf_in_flush_o       (dma_in_flush),
      .pbuf_dma_out_head_i       (dif.out_head[NumOut:0]),
      .dma_pbuf_out_release_o    (dif.out_release),
      .dma_pbuf_out_busy_o       (dma_out_busy)
  );

  // The OBI protocol checkers see only the responses the memory owes: an injected stray
  // response (stray_rsp test) breaks the subordinate's rules on purpose.
  logic obi_stray;
  assign obi_stray = obi_if.stray === 1'b1;

  bind mkv_dma mkv_obi_mgr_checker #(
      .MaxOutstanding(4)
  ) u_obi_mgr_checker (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req   (dma_obi_req_o.req),
      .gnt   (dma_obi_rsp_i.gnt),
      .addr  (dma_obi_req_o.addr),
      .we    (dma_obi_req_o.we),
      .be    (dma_obi_req_o.be),
      .wdata (dma_obi_req_o.wdata),
      .rvalid(dma_obi_rsp_i.rvalid && !tb_dma.obi_stray),
      .rdata (dma_obi_rsp_i.rdata),
      .err   (dma_obi_rsp_i.err && !tb_dma.obi_stray)
  );

  // The OBI memory model as a subordinate: responses owed, in-order, err with rvalid.
  mkv_obi_sub_checker #(
      .MaxOutstanding(8)
  ) u_obi_mem_checker (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req   (obi_if.req),
      .gnt   (obi_if.gnt),
      .addr  (obi_if.addr),
      .we    (obi_if.we),
      .be    (obi_if.be),
      .wdata (obi_if.wdata),
      .rvalid(obi_if.rvalid && !obi_stray),
      .rdata (obi_if.rdata),
      .err   (obi_if.err && !obi_stray)
  );

  initial begin
    dma_env   env;
    dma_tests tests;
    string    test_name;
    int unsigned seed;
    longint unsigned watchdog;
    if (!$value$plusargs("test=%s", test_name)) test_name = "in_lengths";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    void'($urandom(seed));
    rst_n = 1'b0;
    env   = new(dif, obi_if, NumIn, NumOut, TxRamWords, RxRamWords);
    env.drive_idle();
    tests = new(env);
    fork
      begin
        repeat (watchdog) @(posedge clk);
        $display("TEST FAILED: watchdog, %0d cycles in test %s", watchdog, test_name);
        $fatal(1, "watchdog");
      end
    join_none
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    env.run();
    tests.run(test_name);
    $display("TEST PASSED");
    $finish;
  end
endmodule
