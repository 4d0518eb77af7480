// Port declarations of the formal primitives for read_slang, which imports them as
// black boxes (--blackboxed-module); the bodies are in mkv_formal_prims.v.
module mkv_formal_init (
    output logic init_o
);
endmodule

module mkv_formal_any (
    output logic any_o
);
endmodule

module mkv_formal_clk_ratio (
    input  logic fast_i,
    input  logic slow_i,
    output logic ok_o
);
endmodule
