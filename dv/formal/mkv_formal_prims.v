// Formal-only primitives read by Yosys's own Verilog front end (it has $initstate,
// $anyseq and the global clock, which read_slang lacks); stubs in mkv_formal_stubs.sv.
module mkv_formal_init (
    output init_o
);
  assign init_o = $initstate;
endmodule

module mkv_formal_any (
    output any_o
);
  assign any_o = $anyseq;
endmodule

// Clock relation: ok_o is low at a rising edge of slow_i that follows the previous one
// by fewer than MinFast rising edges of fast_i (counted on the solver clock).
module mkv_formal_clk_ratio (
    input  fast_i,
    input  slow_i,
    output ok_o
);
  localparam integer MinFast = 2;
  reg       fast_prev = 1'b0;
  reg       slow_prev = 1'b0;
  reg [1:0] fast_edges = 2'd0;  // since the last slow edge, saturating
  wire      fast_rise = fast_i & ~fast_prev;
  wire      slow_rise = slow_i & ~slow_prev;
  always @($global_clock) begin
    fast_prev <= fast_i;
    slow_prev <= slow_i;
    if (slow_rise) fast_edges <= 2'd0;
    else if (fast_rise && fast_edges != 2'd3) fast_edges <= fast_edges + 2'd1;
  end
  assign ok_o = ~slow_rise | (fast_edges >= MinFast);
endmodule
