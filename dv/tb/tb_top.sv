// Top-level bench of mkv_usbdev: clocks, reset, the configuration wrapper (composite, or
// single-function with MKV_CFG_SINGLE), bus interfaces, OBI checkers and the test run.
`ifdef MKV_CFG_SINGLE
`define MKV_DUT mkv_usbdev_single
`else
`define MKV_DUT mkv_usbdev_composite
`endif
// MKV_GL: the DUT is a flattened netlist; probes of its internals are left out, and the port
// checkers are bound to the netlist's top (dv/gl/tb_gl_bind.sv).
`ifdef MKV_GL
`define MKV_PORT_SCOPE u_dut
`else
`define MKV_PORT_SCOPE u_dut.u_usbdev
`endif

module tb_top;
  timeunit 1ns; timeprecision 1ps;
  import mkv_pkg::*;
  import mkv_tb_util_pkg::*;
  import mkv_env_pkg::*;
  import mkv_tests_pkg::*;

`ifdef MKV_CFG_SINGLE
  localparam int unsigned NumIn = 2;
  localparam int unsigned NumOut = 2;
  localparam int unsigned TxRamWords = 128;
  localparam int unsigned RxRamWords = 128;
  localparam bit Composite = 1'b0;
`else
  localparam int unsigned NumIn = 8;
  localparam int unsigned NumOut = 8;
  localparam int unsigned TxRamWords = 512;
  localparam int unsigned RxRamWords = 512;
  localparam bit Composite = 1'b1;
`endif

  localparam realtime UtmiHalf = 8.3333ns;  // 60 MHz
  // +utmi_ppm=<n>: the PHY's clock off by n ppm against the host's time base.
  realtime utmi_half = UtmiHalf;
  localparam realtime SysHalf = 1.25ns;  // 400 MHz
  localparam realtime AonHalf = 15258.789ns;  // 32.768 kHz

  logic utmi_clk = 1'b0;
  logic cpu_clk = 1'b0;  // free-running CPU clock; sys_clk is it behind the clock controller
  logic sys_clk = 1'b0;
  logic aon_clk = 1'b0;
  logic rst_n = 1'b1;  // falls before the first clock edge: the asynchronous resets see an edge
  logic clk_req;
  logic clk_ack = 1'b0;

  mkv_utmi_if utmi_if (.clk(utmi_clk));
  // The register port's manager (firmware model) runs on the CPU clock, which keeps running
  // while sys_clk is stopped in suspend; the DMA port's memory sits in the sys_clk domain.
  mkv_obi_if reg_if (
      .clk  (cpu_clk),
      .rst_n(rst_n)
  );
  mkv_obi_if dma_if (
      .clk  (sys_clk),
      .rst_n(rst_n)
  );
  mkv_irq_if irq_if (
      .sys_clk (sys_clk),
      .utmi_clk(utmi_clk)
  );

  `MKV_DUT u_dut (
      .utmi_clk_i        (utmi_clk),
      .sys_clk_i         (sys_clk),
      .aon_clk_i         (aon_clk),
      .rst_ni            (rst_n),
      .utmi_data_in_i    (utmi_if.data_in),
      .utmi_rx_valid_i   (utmi_if.rx_valid),
      .utmi_rx_active_i  (utmi_if.rx_active),
      .utmi_rx_error_i   (utmi_if.rx_error),
      .utmi_line_state_i (utmi_if.line_state),
      .utmi_data_out_o   (utmi_if.data_out),
      .utmi_tx_valid_o   (utmi_if.tx_valid),
      .utmi_tx_ready_i   (utmi_if.tx_ready),
      .utmi_xcvr_select_o(utmi_if.xcvr_select),
      .utmi_term_select_o(utmi_if.term_select),
      .utmi_op_mode_o    (utmi_if.op_mode),
      .utmi_suspend_m_o  (utmi_if.suspend_m),
      .reg_req_i         (reg_if.req),
      .reg_gnt_o         (reg_if.gnt),
      .reg_addr_i        (reg_if.addr),
      .reg_we_i          (reg_if.we),
      .reg_be_i          (reg_if.be),
      .reg_wdata_i       (reg_if.wdata),
      .reg_rvalid_o      (reg_if.rvalid),
      .reg_rdata_o       (reg_if.rdata),
      .reg_err_o         (reg_if.err),
      .dma_req_o         (dma_if.req),
      .dma_gnt_i         (dma_if.gnt),
      .dma_addr_o        (dma_if.addr),
      .dma_we_o          (dma_if.we),
      .dma_be_o          (dma_if.be),
      .dma_wdata_o       (dma_if.wdata),
      .dma_rvalid_i      (dma_if.rvalid),
      .dma_rdata_i       (dma_if.rdata),
      .dma_err_i         (dma_if.err),
      .irq_o             (irq_if.irq),
      .wake_irq_o        (irq_if.wake_irq),
      .clk_req_o         (clk_req),
      .clk_ack_i         (clk_ack)
  );

  // Chip clock controller: a clk_req fall stops sys_clk low after a delay, then drops
  // clk_ack; a rise restarts sys_clk, then raises clk_ack. sys_clk is cpu_clk through a
  // glitch-free gate (sys_run taken at cpu_clk's rising edge, in the clock process). The
  // PHY stops utmi_clk low while SuspendM is low and restarts it a few us after SuspendM
  // rises.
  localparam realtime ClkCtrlDelay = 40ns;
  localparam realtime PhyClkStartDelay = 3us;
  bit sys_run = 1'b1;
  bit sys_on = 1'b1;  // this cpu_clk cycle has a sys_clk edge
  bit utmi_run = 1'b1;

  initial begin : clk_ctrl
    forever begin
      wait (clk_req !== clk_ack);
      #(ClkCtrlDelay);
      if (clk_req === 1'b1 && clk_ack !== 1'b1) begin
        sys_run = 1'b1;
        @(posedge sys_clk);
        clk_ack = 1'b1;
      end else if (clk_req === 1'b0 && clk_ack !== 1'b0) begin
        sys_run = 1'b0;
        wait (sys_clk === 1'b0);
        #(SysHalf);
        clk_ack = 1'b0;
      end else if (clk_req !== 1'b0 && clk_req !== 1'b1) begin
        #(ClkCtrlDelay);  // X before reset
      end
    end
  end

  initial begin : phy_clk_ctrl
    forever begin
      @(utmi_if.suspend_m);
      if (utmi_if.suspend_m === 1'b0 && rst_n) utmi_run = 1'b0;
      else if (utmi_if.suspend_m === 1'b1 && !utmi_run) begin
        #(PhyClkStartDelay);
        if (utmi_if.suspend_m === 1'b1) utmi_run = 1'b1;
      end
    end
  end
  assign utmi_if.clk_run  = utmi_run;

  // Power probes for the tests and the suspend clock activity checker on every non-aon
  // clock net: utmi_clk, sys_clk and the outputs of every mkv_clk_gate.
  assign irq_if.aon_clk   = aon_clk;
  assign irq_if.clk_req   = clk_req;
  assign irq_if.clk_ack   = clk_ack;
`ifndef MKV_GL
  assign irq_if.aon_state = u_dut.u_usbdev.u_lpm_aon.state_q;
`endif
  initial irq_if.clk_window = 1'b0;
`ifndef MKV_GL
  assign irq_if.rwake_req = u_dut.u_usbdev.regs_lpm_rwake_req;
`endif

  // Late-resolving synchronizer (test stimulus, no design change): when a test sets
  // line_sync_late together with a LineState change, the wake detector's synchronizer input
  // keeps the value its first flops hold until just after the next aon_clk edge, as a first
  // stage that resolves to the old value at that edge would.
  logic [1:0] line_meta_hold;
  initial begin
    irq_if.line_sync_late = 1'b0;
    irq_if.line_sync_late_done = 1'b0;
  end
`ifndef MKV_GL
  always @(posedge irq_if.line_sync_late) begin
    line_meta_hold = {
      u_dut.u_usbdev.u_lpm_aon.g_line_sync[1].u_sync.meta_q,
      u_dut.u_usbdev.u_lpm_aon.g_line_sync[0].u_sync.meta_q
    };
    force u_dut.u_usbdev.u_lpm_aon.utmi_line_state_i = line_meta_hold;
    @(posedge aon_clk);
    #1ns;
    release u_dut.u_usbdev.u_lpm_aon.utmi_line_state_i;
    irq_if.line_sync_late_done = 1'b1;
  end
`endif

  // SOF idle: sys_clk cycles with every flop enable of the dma and regs units low
  // (mkv_enable_checker per module instance; dma core modules count only with their clock
  // gate open).
`ifndef MKV_GL
  mkv_enable_idle_counter #(
      .NumFree (16),
      .NumGated(8)
  ) u_enable_idle_counter (
      .sys_clk_i(sys_clk),
      .free_en_i({
        u_dut.u_usbdev.u_dma.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_regs.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_regs.u_obi.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_regs.u_in_ring.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_regs.u_out_ring.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_regs.u_irq.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_regs.u_irq.u_int_status.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_regs.u_irq.u_err_status.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_regs.u_irq.u_wake_status.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_regs.u_irq.u_in_done.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_regs.u_irq.u_out_done.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_regs.u_irq.u_in_err.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_regs.u_irq.u_out_err.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_regs.u_irq.u_underrun.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_regs.u_irq.u_cfg_err_in.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_regs.u_irq.u_cfg_err_out.u_enable_checker.any_en_o
      }),
      .gate_on_i(u_dut.u_usbdev.u_dma.u_clk_gate.en_latch),
      .gated_en_i({
        u_dut.u_usbdev.u_dma.u_sched.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_dma.u_ctx.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_dma.u_obi.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_dma.u_obi.u_tag_fifo.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_dma.u_align.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_dma.u_align.u_rx_fifo.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_dma.u_align.u_wdata_fifo.u_enable_checker.any_en_o,
        u_dut.u_usbdev.u_dma.u_regfile.u_enable_checker.any_en_o
      }),
      .window_i(irq_if.idle_window),
      .cycles_o(irq_if.idle_cycles),
      .low_cycles_o(irq_if.idle_low_cycles)
  );
  initial irq_if.idle_window = 1'b0;

  mkv_clk_activity_checker #(
      .NumClocks(11)
  ) u_clk_activity_checker (
      .aon_clk_i(aon_clk),
      .rst_ni(rst_n),
      .clk_i({
        u_dut.u_usbdev.utmi_clk_i,
        u_dut.u_usbdev.sys_clk_i,
        u_dut.u_usbdev.u_dma.u_clk_gate.clk_o,
        u_dut.u_usbdev.u_pbuf.u_tx_array.u_main_wclk_gate.clk_o,
        u_dut.u_usbdev.u_pbuf.u_tx_array.u_ep0_wclk_gate.clk_o,
        u_dut.u_usbdev.u_pbuf.u_tx_array.u_main_rclk_gate.clk_o,
        u_dut.u_usbdev.u_pbuf.u_tx_array.u_ep0_rclk_gate.clk_o,
        u_dut.u_usbdev.u_pbuf.u_rx_array.u_main_wclk_gate.clk_o,
        u_dut.u_usbdev.u_pbuf.u_rx_array.u_ep0_wclk_gate.clk_o,
        u_dut.u_usbdev.u_pbuf.u_rx_array.u_main_rclk_gate.clk_o,
        u_dut.u_usbdev.u_pbuf.u_rx_array.u_ep0_rclk_gate.clk_o
      }),
      .window_i(irq_if.clk_window),
      .edges_o(irq_if.clk_edges)
  );
`endif

  always @(clk_req, irq_if.irq, utmi_if.suspend_m) begin
    if ($test$plusargs("verbose")) begin
      $display("[%0t] tb_top: clk_req %b irq %b SuspendM %b", $realtime, clk_req, irq_if.irq,
               utmi_if.suspend_m);
    end
  end

  // utmi_clk cycle count and the IN commit probe (top-level nets of mkv_usbdev).
  initial irq_if.utmi_cycle = 0;
  always @(posedge utmi_clk) irq_if.utmi_cycle <= irq_if.utmi_cycle + 1;

  initial irq_if.in_commit_count = 0;
`ifndef MKV_GL
  always @(posedge sys_clk) begin
    if (u_dut.u_usbdev.dma_pbuf_in_commit.valid && u_dut.u_usbdev.pbuf_dma_in_commit_ready) begin
      irq_if.in_commit_count <= irq_if.in_commit_count + 1;
      irq_if.in_commit_ring  <= u_dut.u_usbdev.dma_pbuf_in_commit.ring;
      irq_if.in_commit_stamp <= irq_if.utmi_cycle;
    end
  end

  mkv_ctrl_trace u_ctrl_trace ();  // +ctrl_trace=<file>: control outputs for reset_determinism.sh
`endif

  mkv_env  env;
  mkv_test test;

  initial #1ps rst_n = 1'b0;

  initial begin : main
    string test_name;
    int unsigned seed;
    realtime utmi_phase;
    realtime sys_phase;
    realtime aon_phase;
    if (!$value$plusargs("test=%s", test_name)) test_name = "bulk_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    begin
      int utmi_ppm;
      if ($value$plusargs("utmi_ppm=%d", utmi_ppm)) utmi_half = UtmiHalf / (1.0 + utmi_ppm / 1.0e6);
    end
    utmi_phase = 1ns * $urandom_range(16000) / 1000.0;
    sys_phase  = 1ns * $urandom_range(2400) / 1000.0;
    aon_phase  = 1ns * $urandom_range(30000);
    fork
      begin
        #(utmi_phase);
        forever begin
          #(utmi_half);
          if (!rst_n || utmi_run || utmi_clk) utmi_clk = ~utmi_clk;
        end
      end
      begin
        #(sys_phase);
        forever begin
          #(SysHalf);
          // Both edges in one step of one process: sys_clk rises with cpu_clk, no delta apart.
          cpu_clk = ~cpu_clk;
          if (cpu_clk) begin
            sys_on = !rst_n || sys_run;
            if (sys_on) sys_clk = 1'b1;
          end else begin
            sys_clk = 1'b0;
          end
        end
      end
      begin
        #(aon_phase);
        forever #(AonHalf) aon_clk = ~aon_clk;
      end
    join_none

    env = new(utmi_if, reg_if, dma_if, irq_if, NumIn, NumOut, TxRamWords, RxRamWords, Composite);
    // Phase timeout in cpu_clk cycles, which run on in suspend: 1 ms covers an access wake
    // (3 aon_clk cycles plus the clock controller).
    env.drv.timeout_cycles = 400_000;
    test = create_test(test_name, env);
    if (test == null) tb_fail($sformatf("unknown test %s", test_name));
    $display("tb_top: test %s seed %0d, %s configuration", test_name, seed,
             Composite ? "composite" : "single-function");
    env.phy.drive_idle();
    env.drv.idle();
    dma_if.gnt = 1'b0;
    dma_if.rvalid = 1'b0;
    dma_if.err = 1'b0;
    dma_if.rdata = '0;
    repeat ($urandom_range(40, 10)) @(posedge utmi_clk);
    // Held over aon_clk edges too: a flop whose reset net starts low sees no reset edge, so
    // it is reset at a clock edge inside the reset (aon flops would otherwise keep their
    // random start values and send a wake word to a sys side already out of reset).
    repeat (2) @(posedge aon_clk);
    #($urandom_range(1000) * 1ps);
    rst_n = 1'b1;
    repeat (10) @(posedge utmi_clk);
    env.start();

    test.body();

    env.settle();
    env.report();
    foreach (test.measures[i]) $display("%s", test.measures[i]);
    `MKV_PORT_SCOPE.u_resp_time_checker.report();
    if (env.host.worst_rsp != `MKV_PORT_SCOPE.u_resp_time_checker.worst_q) begin
      tb_fail($sformatf(
              "host measured worst response %0d, checker %0d",
              env.host.worst_rsp,
              `MKV_PORT_SCOPE.u_resp_time_checker.worst_q
              ));
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog over simulated time (+timeout_ms, default 60 ms).
  initial begin : watchdog
    int unsigned timeout_ms;
    if (!$value$plusargs("timeout_ms=%d", timeout_ms)) timeout_ms = 60;
    #(1ms * timeout_ms);
    if (env != null) env.dump();
    tb_fail($sformatf("watchdog: test still running after %0d ms", timeout_ms));
  end

  // OBI protocol checkers on both ports of the block, each in its manager's clock.
  // DMA port: also no req while SuspendM is low and clk_req/clk_ack are both low (DR-7).
  bind mkv_usbdev mkv_obi_mgr_checker #(
      .MaxOutstanding(4),
      .CheckStopped  (1'b1)
  ) u_dma_obi_checker (
      .clk_i (sys_clk_i),
      .rst_ni(rst_ni),
      .req   (dma_req_o),
      .gnt   (dma_gnt_i),
      .addr  (dma_addr_o),
      .we    (dma_we_o),
      .be    (dma_be_o),
      .wdata (dma_wdata_o),
      .rvalid(dma_rvalid_i),
      .rdata (dma_rdata_i),
      .err   (dma_err_i),
      .free_clk_i(aon_clk_i),
      .stopped_i(!utmi_suspend_m_o && !clk_req_o && !clk_ack_i)
  );

  mkv_obi_sub_checker #(
      .MaxOutstanding(1)
  ) u_reg_obi_checker (
      .clk_i (cpu_clk),
      .rst_ni(rst_n),
      .req   (reg_if.req),
      .gnt   (reg_if.gnt),
      .addr  (reg_if.addr),
      .we    (reg_if.we),
      .be    (reg_if.be),
      .wdata (reg_if.wdata),
      .rvalid(reg_if.rvalid),
      .rdata (reg_if.rdata),
      .err   (reg_if.err)
  );

  // gnt and rvalid are sys_clk flops held one cycle: in a cpu_clk cycle without a sys_clk
  // edge they must be low, or the manager would take one grant or response twice.
  always @(negedge cpu_clk) begin
    if (rst_n && !sys_on && (reg_if.gnt === 1'b1 || reg_if.rvalid === 1'b1)) begin
      tb_fail($sformatf(
              "register port gnt %b rvalid %b in a cycle with sys_clk stopped",
              reg_if.gnt,
              reg_if.rvalid
              ));
    end
  end

endmodule
