# Timing constraints for mkv_usbdev (both configurations; ASAP7, ps): three asynchronous clocks.
set sys_period 2500
set utmi_period 16667
set aon_period 30517578
set io_pct 0.2

create_clock -name sys_clk -period $sys_period [get_ports sys_clk_i]
create_clock -name utmi_clk -period $utmi_period [get_ports utmi_clk_i]
create_clock -name aon_clk -period $aon_period [get_ports aon_clk_i]

# Every crossing goes through mkv_sync (one level or one Gray bit) or mkv_cdc_hs (a word held
# until ack). Each crossing path is bounded, data path only, to one period of the faster clock
# of the pair: the bits of a Gray count or of a held word reach their first destination flop
# within one destination sample, and the handshake's word is stable well before its request
# toggle is seen. Hold has no meaning between unrelated clocks: false path for hold only.
foreach {from_clk to_clk bound} [list \
    sys_clk utmi_clk $sys_period  utmi_clk sys_clk $sys_period \
    sys_clk aon_clk $sys_period   aon_clk sys_clk $sys_period \
    utmi_clk aon_clk $utmi_period aon_clk utmi_clk $utmi_period] {
  set_max_delay $bound -ignore_clock_latency -from [get_clocks $from_clk] -to [get_clocks $to_clk]
  set_false_path -hold -from [get_clocks $from_clk] -to [get_clocks $to_clk]
}

# UTMI+ Level 0 ports are synchronous to the PHY's 60 MHz CLK.
set utmi_in [get_ports {utmi_data_in_i* utmi_rx_valid_i utmi_rx_active_i utmi_rx_error_i
                        utmi_line_state_i* utmi_tx_ready_i}]
set utmi_out [get_ports {utmi_data_out_o* utmi_tx_valid_o utmi_xcvr_select_o* utmi_term_select_o
                         utmi_op_mode_o*}]
set_input_delay [expr {$utmi_period * $io_pct}] -clock utmi_clk $utmi_in
set_output_delay [expr {$utmi_period * $io_pct}] -clock utmi_clk $utmi_out

# OBI subordinate and manager, irq_o: sys_clk.
set sys_in [get_ports {reg_req_i reg_addr_i* reg_we_i reg_be_i* reg_wdata_i* dma_gnt_i dma_rvalid_i
                       dma_rdata_i* dma_err_i}]
set sys_out [get_ports {reg_gnt_o reg_rvalid_o reg_rdata_o* reg_err_o dma_req_o dma_addr_o* dma_we_o
                        dma_be_o* dma_wdata_o* irq_o}]
set_input_delay [expr {$sys_period * $io_pct}] -clock sys_clk $sys_in
set_output_delay [expr {$sys_period * $io_pct}] -clock sys_clk $sys_out

# lpm_aon drives SuspendM, clk_req_o and wake_irq_o from aon_clk logic and synchronizes
# clk_ack_i on aon_clk: only aon_clk runs in suspend, so these belong to it. LineState also
# reaches the aon wake detector's synchronizer: that path is the aon-side crossing of an
# asynchronous input, bounded like the internal ones.
set aon_in [get_ports clk_ack_i]
set aon_out [get_ports {utmi_suspend_m_o clk_req_o wake_irq_o}]
set_input_delay [expr {$aon_period * $io_pct}] -clock aon_clk $aon_in
set_output_delay [expr {$aon_period * $io_pct}] -clock aon_clk $aon_out

# rst_ni is asynchronous and reaches only the three mkv_rst_sync: false path from the port.
# The synchronized resets are timed (recovery and removal) once the reset tree is built.
set_input_delay 0 -clock sys_clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
