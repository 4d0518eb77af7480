-f rtl/mkv_usbdev_composite.f
rtl/mkv_usbdev_single.sv
dv/models/fakeregfile_128x64.sv
dv/sva/mkv_obi_mgr_checker.sv
dv/sva/mkv_obi_sub_checker.sv
dv/sva/mkv_pbuf_checker.sv
dv/sva/mkv_regs_checker.sv
dv/sva/mkv_dma_checker.sv
dv/sva/mkv_prot_checker.sv
dv/sva/mkv_lpm_checker.sv
dv/sva/mkv_utmi_checker.sv
dv/sva/mkv_resp_time_checker.sv
dv/sva/mkv_clk_activity_checker.sv
dv/sva/mkv_enable_checker.sv
dv/sva/mkv_cdc_hs_checker.sv
dv/sva/mkv_ring_occ_checker.sv
dv/sva/mkv_ring_occ_out_checker.sv
dv/sva/mkv_dma_tag_checker.sv
dv/sva/mkv_obi_sub_formal_checker.sv
dv/sva/mkv_cover_checker.sv
dv/common/mkv_obi_if.sv
dv/common/mkv_obi_pkg.sv
dv/tb/mkv_utmi_if.sv
dv/tb/mkv_irq_if.sv
dv/tb/mkv_tb_util_pkg.sv
dv/tb/mkv_reg_map_pkg.sv
dv/tb/mkv_usb_host_pkg.sv
dv/tb/mkv_fw_pkg.sv
dv/tb/mkv_tlm_pkg.sv
dv/tb/mkv_env_pkg.sv
+incdir+dv/tb
dv/tb/mkv_tests_pkg.sv
dv/tb/mkv_ctrl_trace.sv
dv/tb/tb_top.sv
dv/tb/mkv_regs_dpi.c
