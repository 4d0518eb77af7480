# pbuf OUT ring occupancy (mkv_pbuf_out_chan, two rings): W - R bounds, safe free view,
# release at R = W, flush jump only while the producer ignores R; two free clocks.
# Task free: prot's free count against the true free buffers (known failure).
[tasks]
prove
free
cover

[options]
prove: mode prove
free: mode prove
cover: mode cover
cover: depth 36
multiclock on

[engines]
prove: abc pdr
free: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D MKV_OCC_SKIP_SYS_VIEW -D MKV_OCC_SKIP_FREE mkv_formal_stubs.sv mkv_sync_meta.sv mkv_pkg.sv mkv_cdc_hs.sv mkv_pbuf_out_chan.sv mkv_cdc_hs_checker.sv mkv_ring_occ_out_checker.sv pbuf_out_env.sv pbuf_out_harness.sv --top pbuf_out_harness --blackboxed-module mkv_formal_init --blackboxed-module mkv_formal_any --blackboxed-module mkv_formal_clk_ratio
free: read_slang -D FORMAL -D MKV_OCC_SKIP_SYS_VIEW mkv_formal_stubs.sv mkv_sync_meta.sv mkv_pkg.sv mkv_cdc_hs.sv mkv_pbuf_out_chan.sv mkv_cdc_hs_checker.sv mkv_ring_occ_out_checker.sv pbuf_out_env.sv pbuf_out_harness.sv --top pbuf_out_harness --blackboxed-module mkv_formal_init --blackboxed-module mkv_formal_any --blackboxed-module mkv_formal_clk_ratio
cover: read_slang -D FORMAL mkv_formal_stubs.sv mkv_sync_meta.sv mkv_pkg.sv mkv_cdc_hs.sv mkv_pbuf_out_chan.sv mkv_cdc_hs_checker.sv mkv_ring_occ_out_checker.sv pbuf_out_env.sv pbuf_out_harness.sv --top pbuf_out_harness --blackboxed-module mkv_formal_init --blackboxed-module mkv_formal_any --blackboxed-module mkv_formal_clk_ratio
read_verilog -formal -overwrite mkv_formal_prims.v
prep -top pbuf_out_harness
# free inputs inside generate blocks get witness names without brackets
flatten
rename -hide w:*take_old w:*.any_o

[files]
mkv_formal_stubs.sv
mkv_formal_prims.v
mkv_sync_meta.sv
pbuf_out_env.sv
pbuf_out_harness.sv
../../rtl/mkv_pkg.sv
../../rtl/mkv_cdc_hs.sv
../../rtl/mkv_pbuf_out_chan.sv
../sva/mkv_cdc_hs_checker.sv
../sva/mkv_ring_occ_out_checker.sv
