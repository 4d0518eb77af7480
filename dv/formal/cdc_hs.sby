# mkv_cdc_hs: exactly once, in order, word held while crossing; two free clocks.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 40
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL mkv_formal_stubs.sv mkv_sync_meta.sv mkv_cdc_hs.sv mkv_cdc_hs_checker.sv cdc_hs_harness.sv --top cdc_hs_harness --blackboxed-module mkv_formal_init --blackboxed-module mkv_formal_any --blackboxed-module mkv_formal_clk_ratio
read_verilog -formal -overwrite mkv_formal_prims.v
prep -top cdc_hs_harness
# free inputs inside generate blocks get witness names without brackets
flatten
rename -hide w:*take_old w:*.any_o

[files]
mkv_formal_stubs.sv
mkv_formal_prims.v
mkv_sync_meta.sv
cdc_hs_harness.sv
../../rtl/mkv_cdc_hs.sv
../sva/mkv_cdc_hs_checker.sv
