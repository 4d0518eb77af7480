// Interrupt lines, the utmi_clk cycle count, the clock request pair and the probes that test
// classes watch.
interface mkv_irq_if (
    input logic sys_clk,
    input logic utmi_clk
);
  logic irq;
  logic wake_irq;
  // utmi_clk cycle count, the time base of every cycle stamp in the bench.
  longint unsigned utmi_cycle;
  // Top-level IN commit handshake (dma to pbuf): count, ring and utmi cycle of the latest.
  int unsigned in_commit_count;
  logic [3:0] in_commit_ring;
  longint unsigned in_commit_stamp;
  // Power: aon_clk, the clock request/acknowledge pair, the always-on state and the
  // non-aon clock edge count over a window the test opens (mkv_clk_activity_checker).
  logic aon_clk;
  logic clk_req;
  logic clk_ack;
  logic [1:0] aon_state;
  logic clk_window;
  longint unsigned clk_edges;
  // Remote-wakeup request level (regs to lpm_aon), and the SOF-idle enable count: sys_clk
  // cycles in the window, and those with the dma core clock gate enable low while the regs
  // OBI front end is idle and no regs status/event input pulses.
  logic rwake_req;
  logic idle_window;
  longint unsigned idle_cycles;
  longint unsigned idle_low_cycles;
  // Bench fault injection: hold the LineState synchronizer's first flops one extra aon_clk
  // edge at the next line change (tb_top); done is set once it has been applied.
  logic line_sync_late;
  logic line_sync_late_done;
endinterface
