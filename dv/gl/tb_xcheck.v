// Reset X-check of the mkv_usbdev_single netlist in Icarus: every flop starts unknown, rst_ni
// is held low over several cycles of each clock, and after each domain's reset synchronizer
// has released, every control output must stay 0 or 1 (+line_j: LineState J, else SE0).
`timescale 1ns / 1ps
module tb_xcheck;
  localparam real UtmiHalf = 8.3333;  // 60 MHz
  localparam real SysHalf = 1.25;  // 400 MHz
  // aon_clk at 1 MHz instead of 32.768 kHz keeps the run short: what reaches the outputs
  // depends on the order of clock edges, not on their spacing.
  localparam real AonHalf = 500.0;
  localparam integer ResetAonCycles = 4;  // also over 200 utmi_clk and 1500 sys_clk cycles
  localparam integer SyncStages = 2;  // mkv_rst_sync: two-flop deassert
  localparam integer CheckAonCycles = 6;  // window after the aon release

  reg utmi_clk;
  reg sys_clk;
  reg aon_clk;
  reg rst_n;
  reg clk_ack;
  reg [1:0] line_state;

  wire [7:0] utmi_data_out;
  wire utmi_tx_valid;
  wire [1:0] utmi_xcvr_select;
  wire utmi_term_select;
  wire [1:0] utmi_op_mode;
  wire utmi_suspend_m;
  wire reg_gnt;
  wire reg_rvalid;
  wire [31:0] reg_rdata;
  wire reg_err;
  wire dma_req;
  wire [31:0] dma_addr;
  wire dma_we;
  wire [3:0] dma_be;
  wire [31:0] dma_wdata;
  wire irq;
  wire wake_irq;
  wire clk_req;

  mkv_usbdev_single u_dut (
      .utmi_clk_i        (utmi_clk),
      .sys_clk_i         (sys_clk),
      .aon_clk_i         (aon_clk),
      .rst_ni            (rst_n),
      .utmi_data_in_i    (8'h00),
      .utmi_rx_valid_i   (1'b0),
      .utmi_rx_active_i  (1'b0),
      .utmi_rx_error_i   (1'b0),
      .utmi_line_state_i (line_state),
      .utmi_data_out_o   (utmi_data_out),
      .utmi_tx_valid_o   (utmi_tx_valid),
      .utmi_tx_ready_i   (1'b0),
      .utmi_xcvr_select_o(utmi_xcvr_select),
      .utmi_term_select_o(utmi_term_select),
      .utmi_op_mode_o    (utmi_op_mode),
      .utmi_suspend_m_o  (utmi_suspend_m),
      .reg_req_i         (1'b0),
      .reg_gnt_o         (reg_gnt),
      .reg_addr_i        (32'h0),
      .reg_we_i          (1'b0),
      .reg_be_i          (4'h0),
      .reg_wdata_i       (32'h0),
      .reg_rvalid_o      (reg_rvalid),
      .reg_rdata_o       (reg_rdata),
      .reg_err_o         (reg_err),
      .dma_req_o         (dma_req),
      .dma_gnt_i         (1'b0),
      .dma_addr_o        (dma_addr),
      .dma_we_o          (dma_we),
      .dma_be_o          (dma_be),
      .dma_wdata_o       (dma_wdata),
      .dma_rvalid_i      (1'b0),
      .dma_rdata_i       (32'h0),
      .dma_err_i         (1'b0),
      .irq_o             (irq),
      .wake_irq_o        (wake_irq),
      .clk_req_o         (clk_req),
      .clk_ack_i         (clk_ack)
  );

  // Control outputs per clock domain.
  wire [5:0] utmi_ctrl = {utmi_tx_valid, utmi_op_mode, utmi_xcvr_select, utmi_term_select};
  wire [3:0] sys_ctrl = {irq, reg_gnt, reg_rvalid, dma_req};
  wire [2:0] aon_ctrl = {utmi_suspend_m, clk_req, wake_irq};

  // Clocks with unrelated phases; they run through reset.
  initial begin
    utmi_clk = 1'b0;
    #3.1;
    forever #(UtmiHalf) utmi_clk = ~utmi_clk;
  end
  initial begin
    sys_clk = 1'b0;
    #0.7;
    forever #(SysHalf) sys_clk = ~sys_clk;
  end
  initial begin
    aon_clk = 1'b0;
    #123.4;
    forever #(AonHalf) aon_clk = ~aon_clk;
  end

  // Clock controller: clk_ack follows a known clk_req 40 ns later (sys_clk is never stopped).
  initial clk_ack = 1'b0;
  always @(clk_req) begin
    #40;
    if (clk_req === 1'b1 || clk_req === 1'b0) clk_ack = clk_req;
  end

  integer errors;
  reg utmi_armed;
  reg sys_armed;
  reg aon_armed;

  // Once a domain is armed, its outputs are checked at every change and every rising edge of
  // its clock (0.01 ns after, so that the edge's flop updates have settled).
  task check_known(input [8*4-1:0] domain, input armed, input [5:0] value);
    begin
      if (armed && ^value === 1'bx) begin
        errors = errors + 1;
        if (errors <= 20) $display("[%0.2f ns] xcheck: %0s outputs %b", $realtime, domain, value);
      end
    end
  endtask

  always @(utmi_ctrl or posedge utmi_clk) #0.01 check_known("utmi", utmi_armed, utmi_ctrl);
  always @(sys_ctrl or posedge sys_clk) #0.01 check_known("sys", sys_armed, {2'b00, sys_ctrl});
  always @(aon_ctrl or posedge aon_clk) #0.01 check_known("aon", aon_armed, {3'b000, aon_ctrl});

  // Arms a domain at the first edge after its synchronizer has released.
  initial begin
    utmi_armed = 1'b0;
    @(posedge rst_n);
    repeat (SyncStages + 1) @(posedge utmi_clk);
    utmi_armed = 1'b1;
  end
  initial begin
    sys_armed = 1'b0;
    @(posedge rst_n);
    repeat (SyncStages + 1) @(posedge sys_clk);
    sys_armed = 1'b1;
  end
  initial begin
    aon_armed = 1'b0;
    @(posedge rst_n);
    repeat (SyncStages + 1) @(posedge aon_clk);
    aon_armed = 1'b1;
  end

  initial begin
    errors = 0;
    line_state = $test$plusargs("line_j") ? 2'b01 : 2'b00;
    rst_n = 1'b0;
    $display("xcheck: LineState %b, reset held for %0d aon_clk cycles", line_state, ResetAonCycles);
    $display("xcheck: outputs utmi {tx_valid, op_mode, xcvr_select, term_select}, sys {irq,",
             " reg_gnt, reg_rvalid, dma_req}, aon {suspend_m, clk_req, wake_irq}");
    repeat (ResetAonCycles) @(posedge aon_clk);
    #100;
    $display("xcheck: in reset utmi %b sys %b aon %b (not checked)", utmi_ctrl, sys_ctrl, aon_ctrl);
    rst_n = 1'b1;
    wait (aon_armed);
    repeat (CheckAonCycles) @(posedge aon_clk);
    #1000;
    $display("xcheck: end utmi %b sys %b aon %b", utmi_ctrl, sys_ctrl, aon_ctrl);
    if (!utmi_armed || !sys_armed) errors = errors + 1;
    if (errors == 0) $display("XCHECK PASSED");
    else $display("XCHECK FAILED: %0d unknown output samples", errors);
    $finish;
  end

endmodule
