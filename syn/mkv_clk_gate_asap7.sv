// Synthesis-only mkv_clk_gate for ASAP7: the platform's integrated clock gate
// replaces the behavioural latch + AND of rtl/mkv_clk_gate.sv; x4 drives a RAM macro clock pin
// within the slew limit (x1 did not).
module mkv_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  ICGx4_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );

endmodule
