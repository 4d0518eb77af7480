// Top-level bench on the mkv_usbdev_single netlist (+define+MKV_CFG_SINGLE+MKV_GL); the netlist
// and the ASAP7 cell models come on the command line (syn/gl.sh). Checkers of internal nets left out.
rtl/mkv_pkg.sv
rtl/mkv_crc_pkg.sv
rtl/mkv_dma_pkg.sv
rtl/mkv_lpm_pkg.sv
rtl/mkv_regs_pkg.sv
dv/models/fakeregfile_128x64.sv
dv/sva/mkv_obi_mgr_checker.sv
dv/sva/mkv_obi_sub_checker.sv
dv/sva/mkv_utmi_checker.sv
dv/sva/mkv_resp_time_checker.sv
dv/gl/tb_gl_bind.sv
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
dv/tb/tb_top.sv
dv/tb/mkv_regs_dpi.c
