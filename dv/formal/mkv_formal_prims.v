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

// Value of d at the previous step of the global (solver) clock.
module mkv_formal_past (
    input  d_i,
    output q_o
);
  reg q = 1'b0;
  always @($global_clock) q <= d_i;
  assign q_o = q;
endmodule
