# pbuf IN ring occupancy (mkv_pbuf_in_chan, two rings): W - R bounds, safe space view,
# release at R = W, flush jump only while the producer ignores R; two free clocks.
[tasks]
prove
sys_view
sys_view_ratio
cover
cover_ratio

[options]
prove: mode prove
sys_view: mode prove
sys_view_ratio: mode prove
cover: mode cover
cover_ratio: mode cover
cover: depth 50
cover_ratio: depth 44
multiclock on

[engines]
prove: abc pdr
sys_view: abc pdr
sys_view_ratio: abc pdr
cover: smtbmc yices
cover_ratio: smtbmc yices

[script]
prove: read_slang -D FORMAL -D MKV_OCC_SKIP_SYS_VIEW mkv_formal_stubs.sv mkv_sync_meta.sv mkv_pkg.sv mkv_cdc_hs.sv mkv_pbuf_in_chan.sv mkv_cdc_hs_checker.sv mkv_ring_occ_checker.sv pbuf_in_env.sv pbuf_in_harness.sv --top pbuf_in_harness --blackboxed-module mkv_formal_init --blackboxed-module mkv_formal_any --blackboxed-module mkv_formal_clk_ratio
sys_view_ratio: read_slang -D FORMAL -D MKV_FORMAL_CLK_RATIO mkv_formal_stubs.sv mkv_sync_meta.sv mkv_pkg.sv mkv_cdc_hs.sv mkv_pbuf_in_chan.sv mkv_cdc_hs_checker.sv mkv_ring_occ_checker.sv pbuf_in_env.sv pbuf_in_harness.sv --top pbuf_in_harness --blackboxed-module mkv_formal_init --blackboxed-module mkv_formal_any --blackboxed-module mkv_formal_clk_ratio
cover_ratio: read_slang -D FORMAL -D MKV_FORMAL_CLK_RATIO mkv_formal_stubs.sv mkv_sync_meta.sv mkv_pkg.sv mkv_cdc_hs.sv mkv_pbuf_in_chan.sv mkv_cdc_hs_checker.sv mkv_ring_occ_checker.sv pbuf_in_env.sv pbuf_in_harness.sv --top pbuf_in_harness --blackboxed-module mkv_formal_init --blackboxed-module mkv_formal_any --blackboxed-module mkv_formal_clk_ratio
sys_view: read_slang -D FORMAL mkv_formal_stubs.sv mkv_sync_meta.sv mkv_pkg.sv mkv_cdc_hs.sv mkv_pbuf_in_chan.sv mkv_cdc_hs_checker.sv mkv_ring_occ_checker.sv pbuf_in_env.sv pbuf_in_harness.sv --top pbuf_in_harness --blackboxed-module mkv_formal_init --blackboxed-module mkv_formal_any --blackboxed-module mkv_formal_clk_ratio
cover: read_slang -D FORMAL mkv_formal_stubs.sv mkv_sync_meta.sv mkv_pkg.sv mkv_cdc_hs.sv mkv_pbuf_in_chan.sv mkv_cdc_hs_checker.sv mkv_ring_occ_checker.sv pbuf_in_env.sv pbuf_in_harness.sv --top pbuf_in_harness --blackboxed-module mkv_formal_init --blackboxed-module mkv_formal_any --blackboxed-module mkv_formal_clk_ratio
read_verilog -formal -overwrite mkv_formal_prims.v
prep -top pbuf_in_harness
# free inputs inside generate blocks get witness names without brackets
flatten
rename -hide w:*take_old w:*.any_o

[files]
mkv_formal_stubs.sv
mkv_formal_prims.v
mkv_sync_meta.sv
pbuf_in_env.sv
pbuf_in_harness.sv
../../rtl/mkv_pkg.sv
../../rtl/mkv_cdc_hs.sv
../../rtl/mkv_pbuf_in_chan.sv
../sva/mkv_cdc_hs_checker.sv
../sva/mkv_ring_occ_checker.sv
