#!/usr/bin/env bash
# Synthesis of mkv_usbdev_composite with the OpenROAD flow (ASAP7), then OpenSTA at the slow corner.
# Reports land in $1 (default build/synth); exits non-zero if a step or a summary line is missing.
set -euo pipefail
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
root=$(cd "$(dirname "$0")/.." && pwd)
work=$(mkdir -p "${1:-$root/build/synth}" && cd "${1:-$root/build/synth}" && pwd)
export TMPDIR=/tmp
orfs=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
      WORK_HOME="$work" NUM_CORES="$(nproc)")
results=$work/results/asap7/mkv_usbdev_composite/base
start=$SECONDS

rm -rf "$work"/{results,logs,reports,objects}
"${orfs[@]}" synth >"$work/synth.log" 2>&1 || { tail -n 40 "$work/synth.log"; exit 1; }
wc_libs=$("${orfs[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
[[ -n $wc_libs ]]

cat >"$work/sta.tcl" <<TCL
foreach lib {$wc_libs} { read_liberty \$lib }
read_verilog $results/1_2_yosys.v
link_design mkv_usbdev_composite
read_sdc $root/syn/constraints.sdc
# Before placement the synchronized resets are unbuffered nets: their recovery and removal are
# timed by make pnr after the reset tree is built, not here.
set_false_path -to [all_registers -async_pins]
check_setup -verbose > $work/check_setup.rpt
report_checks -path_delay max -group_path_count 5 -fields {fanout} -digits 1 > $work/timing.rpt
report_checks -path_delay max -group_path_count 5 -from [all_registers -clock_pins] -digits 1 > $work/timing_reg2reg.rpt
report_checks -path_delay max -group_path_count 3 -through [get_pins -of [get_cells -filter "ref_name == fakeregfile_128x64" *]] -digits 1 > $work/timing_macro.rpt
report_checks -path_delay min -group_path_count 3 -digits 1 > $work/timing_hold.rpt
# Per clock: worst setup slack, its end points and logic depth (cells on the data path).
foreach clk {sys_clk utmi_clk aon_clk} {
  set path_end [lindex [find_timing_paths -path_group \$clk -path_delay max -group_path_count 1] 0]
  set depth 0
  foreach point [get_property \$path_end points] {
    set pin [get_property \$point pin]
    if {[get_property \$pin direction] == "output" && ![get_property \$pin is_port]} { incr depth }
  }
  puts [format "wns %-8s %10.1f ps  depth %2d  %s -> %s" \$clk [get_property \$path_end slack] \
          [expr {\$depth - ![get_property [get_property \$path_end startpoint] is_port]}] [get_full_name [get_property \$path_end startpoint]] \
          [get_full_name [get_property \$path_end endpoint]]]
}
puts [format "tns %.1f ps" [sta::total_negative_slack_cmd max]]
set macros [llength [get_cells -filter "ref_name == fakeregfile_128x64" *]]
set cells [llength [get_cells *]]
puts "cells [expr {\$cells - \$macros}] stdcells, \$macros macros"
TCL
sta -no_splash -exit "$work/sta.tcl" >"$work/sta.log" 2>&1 || { tail -n 40 "$work/sta.log"; exit 1; }

grep -E '^(wns|tns|cells) ' "$work/sta.log" | tee "$work/summary.txt"
for key in 'wns sys_clk' 'wns utmi_clk' 'wns aon_clk' 'tns' 'cells'; do
  grep -q "^$key " "$work/summary.txt" || { echo "synth: missing '$key' in $work/sta.log"; exit 1; }
done
echo "synth: $((SECONDS - start)) s; reports in $work (timing*.rpt, check_setup.rpt, reports/)"
