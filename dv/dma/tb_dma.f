rtl/mkv_pkg.sv
rtl/mkv_dma_pkg.sv
rtl/mkv_clk_gate.sv
rtl/mkv_dma_fifo.sv
rtl/mkv_dma_regfile.sv
rtl/mkv_dma_sched.sv
rtl/mkv_dma_ctx.sv
rtl/mkv_dma_obi.sv
rtl/mkv_dma_align.sv
rtl/mkv_dma.sv
dv/sva/mkv_obi_mgr_checker.sv
dv/sva/mkv_obi_sub_checker.sv
dv/sva/mkv_dma_checker.sv
dv/sva/mkv_dma_tag_checker.sv
+incdir+dv/dma
dv/common/mkv_obi_if.sv
dv/common/mkv_obi_pkg.sv
dv/dma/mkv_dma_tb_if.sv
dv/dma/mkv_dma_tb_pkg.sv
dv/dma/tb_dma.sv
