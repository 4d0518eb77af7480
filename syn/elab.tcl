# Elaboration check of one shipped configuration (CFG): latches, loops, drivers; every flop
# reset but the waived datapath flops (syn/reset_waivers.txt); every dma and regs flop enabled.
set cfg $::env(CFG)
set top mkv_usbdev_$cfg
yosys read_slang --keep-hierarchy -f rtl/mkv_usbdev_$cfg.f syn/fakeregfile_128x64_bb.sv --top $top
yosys hierarchy -check -top $top
yosys proc
yosys check -assert
# The only intended latch is the one inside the clock-gate wrapper.
yosys select -assert-none {*/t:$dlatch} {*/t:$adlatch} {*/t:$dlatchsr} %u %u {mkv_clk_gate$*/*} %d
yosys log "elab $top: no unintended latch, loop, undriven or multiply driven net"

# Cells of a selection as {module_type flop_name} pairs: the module type without its
# per-instance suffix, the flop named by its driven signal with every index dropped.
proc flop_list {args} {
  set chan [file tempfile path]
  close $chan
  yosys select -write $path {*}$args
  set chan [open $path]
  set lines [split [string trim [read $chan]] "\n"]
  close $chan
  file delete $path
  set result {}
  foreach line $lines {
    if {$line eq ""} continue
    set slash [string first "/" $line]
    set module [lindex [split [string range $line 0 [expr {$slash - 1}]] "\$"] 0]
    set cell [string range $line [expr {$slash + 1}] end]
    regsub {^\$driver\$} $cell "" cell
    regsub -all {\[[^]]*\]} $cell "" cell
    lappend result [list $module $cell]
  }
  return $result
}

# ---------------------------------------------------------------------------
# Reset: after proc, every flop and memory has an asynchronous reset (read_slang gives a
# constant async load, which opt_dff turns into $adff), unless waived by module and name.
# ---------------------------------------------------------------------------
yosys opt_clean
yosys opt_dff -nodffe -nosdff
yosys memory_collect
set all_flops [flop_list {t:$*dff*} {t:$mem_v2} %u]
set unreset [flop_list {t:$dff} {t:$dffe} {t:$aldff} {t:$aldffe} {t:$dffsr} {t:$dffsre} \
                {t:$sdff} {t:$sdffe} {t:$sdffce} {t:$mem_v2} %u %u %u %u %u %u %u %u %u]
if {[llength $all_flops] == 0} {
  error "elab $top: reset check found no flop at all"
}

set waivers {}
set chan [open syn/reset_waivers.txt]
foreach line [split [read $chan] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string index $line 0] eq "#"} continue
  if {[llength $line] < 3} {
    error "syn/reset_waivers.txt: no reason given: $line"
  }
  lappend waivers [list [lindex $line 0] [lindex $line 1]]
}
close $chan

set failed {}
set used {}
set waived 0
foreach flop [lsort -unique $unreset] {
  lassign $flop module name
  set hit 0
  foreach waiver $waivers {
    if {[lindex $waiver 0] eq $module && [string match [lindex $waiver 1] $name]} {
      set hit 1
      lappend used $waiver
    }
  }
  if {$hit} {
    incr waived
  } else {
    lappend failed "$module $name"
  }
}
foreach waiver $waivers {
  if {[lsearch -exact $used $waiver] < 0} {
    lappend failed "[join $waiver] (waiver that matches no flop)"
  }
}
foreach line $failed {
  yosys log "elab $top: flop without asynchronous reset: $line"
}
if {[llength $failed] > 0} {
  error "elab $top: [llength $failed] flop(s) without reset and not waived (see the log)"
}
yosys log "elab $top: [llength $all_flops] flop and memory cells, every one reset but $waived\
  waived datapath group(s)"

# ---------------------------------------------------------------------------
# Enables: after opt_dff, every flop in the dma and register units has an enable. Other
# modules (synchronizer and clock-gate wrappers among them) are outside by module name.
# ---------------------------------------------------------------------------
yosys opt_clean
yosys opt_dff -nosdff
set unit_flops [flop_list {mkv_dma*/t:$*dff*} {mkv_regs*/t:$*dff*} %u]
set no_enable [flop_list {mkv_dma*/t:$*dff*} {mkv_regs*/t:$*dff*} %u \
                   {mkv_dma*/t:$*dffe} {mkv_dma*/t:$dffsre} {mkv_regs*/t:$*dffe} \
                   {mkv_regs*/t:$dffsre} %u %u %u %d]
if {[llength $unit_flops] == 0} {
  error "elab $top: enable check found no dma or regs flop"
}
foreach flop [lsort -unique $no_enable] {
  yosys log "elab $top: dma/regs flop without an enable: [join $flop]"
}
if {[llength $no_enable] > 0} {
  error "elab $top: [llength $no_enable] dma/regs flop cell(s) without an enable (see the log)"
}
yosys log "elab $top: [llength $unit_flops] dma and regs flop cells, every one with an enable"
