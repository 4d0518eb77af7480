# regs OBI subordinate (mkv_regs_obi): one rvalid per grant, in order, bounded, matching
# its decode; busy from grant to response; no gnt while the port is closed.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL mkv_formal_stubs.sv mkv_pkg.sv mkv_regs_pkg.sv mkv_regs_obi.sv mkv_obi_sub_formal_checker.sv regs_obi_harness.sv --top regs_obi_harness --blackboxed-module mkv_formal_init --blackboxed-module mkv_formal_any --blackboxed-module mkv_formal_clk_ratio
read_verilog -formal -overwrite mkv_formal_prims.v
prep -top regs_obi_harness

[files]
mkv_formal_stubs.sv
mkv_formal_prims.v
regs_obi_harness.sv
../../rtl/mkv_pkg.sv
../../rtl/mkv_regs_pkg.sv
../../rtl/mkv_regs_obi.sv
../sva/mkv_obi_sub_formal_checker.sv
