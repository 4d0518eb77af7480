# dma OBI manager (mkv_dma_obi, mkv_dma_fifo): <= 4 outstanding, responses matched in
# grant order with their err and data, per-slot outstanding counts exact.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL mkv_formal_stubs.sv mkv_pkg.sv mkv_dma_pkg.sv mkv_dma_fifo.sv mkv_dma_obi.sv mkv_dma_tag_checker.sv dma_fifo_view.sv dma_obi_harness.sv --top dma_obi_harness --blackboxed-module mkv_formal_init --blackboxed-module mkv_formal_any --blackboxed-module mkv_formal_clk_ratio
read_verilog -formal -overwrite mkv_formal_prims.v
prep -top dma_obi_harness

[files]
mkv_formal_stubs.sv
mkv_formal_prims.v
dma_obi_harness.sv
dma_fifo_view.sv
../../rtl/mkv_pkg.sv
../../rtl/mkv_dma_pkg.sv
../../rtl/mkv_dma_fifo.sv
../../rtl/mkv_dma_obi.sv
../sva/mkv_dma_tag_checker.sv
