#!/usr/bin/env bash
# Layout of mkv_usbdev_single with the OpenROAD flow (ASAP7), then a sign-off read of the routed
# block at the WC and BC corners. Work lands in $1 (default build/pnr); exits non-zero on any miss.
set -euo pipefail
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
root=$(cd "$(dirname "$0")/.." && pwd)
work=$(mkdir -p "${1:-$root/build/pnr}" && cd "${1:-$root/build/pnr}" && pwd)
design=mkv_usbdev_single
export TMPDIR=/tmp
orfs=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
      MKV_CFG=single WORK_HOME="$work" NUM_CORES="$(nproc)")
results=$work/results/asap7/$design/base
start=$SECONDS

if [[ ${PNR_REUSE:-0} != 1 ]]; then
  rm -rf "$work"/{results,logs,reports,objects}
  "${orfs[@]}" finish >"$work/flow.log" 2>&1 || { tail -n 40 "$work/flow.log"; exit 1; }
fi
echo "pnr: flow $((SECONDS - start)) s"
for corner in WC BC; do
  libs=$("${orfs[@]}" print-${corner}_LIB_FILES | sed -n "s/^${corner}_LIB_FILES: //p")
  [[ -n $libs ]] || { echo "pnr: no $corner libraries"; exit 1; }
  printf 'set libs_%s {%s}\n' "$corner" "$libs"
done >"$work/libs.tcl"
drc_rpt=$work/reports/asap7/$design/base/5_route_drc.rpt
[[ -f $results/6_final.odb && -f $results/6_final.spef && -f $drc_rpt ]] ||
  { echo "pnr: missing 6_final.odb, 6_final.spef or 5_route_drc.rpt"; exit 1; }

cat >"$work/signoff.tcl" <<TCL
source $work/libs.tcl
define_corners WC BC
foreach lib \$libs_WC { read_liberty -corner WC \$lib }
foreach lib \$libs_BC { read_liberty -corner BC \$lib }
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]
check_setup -verbose > $work/check_setup.rpt
foreach corner {WC BC} {
  foreach clk {sys_clk utmi_clk aon_clk} {
    foreach {kind delay} {setup max hold min} {
      set paths [find_timing_paths -path_group \$clk -path_delay \$delay -corner \$corner -group_path_count 1]
      set slack [expr {[llength \$paths] ? [get_property [lindex \$paths 0] slack] : "none"}]
      puts "slack \$corner \$clk \$kind \$slack"
    }
  }
  foreach {kind delay} {recovery max removal min} {
    set paths [find_timing_paths -path_group asynchronous -path_delay \$delay -corner \$corner -group_path_count 1]
    set slack [expr {[llength \$paths] ? [get_property [lindex \$paths 0] slack] : "none"}]
    puts "slack \$corner async \$kind \$slack"
  }
  report_checks -path_delay max -corner \$corner -group_path_count 3 -digits 1 > $work/setup_\$corner.rpt
  report_checks -path_delay min -corner \$corner -group_path_count 3 -digits 1 > $work/hold_\$corner.rpt
}
# Crossing paths between clocks, with their max-delay bound.
report_checks -path_delay max -from [get_clocks sys_clk] -to [get_clocks {utmi_clk aon_clk}] -group_path_count 1000 -endpoint_path_count 1 -format end > $work/crossings.rpt
report_checks -path_delay max -from [get_clocks {utmi_clk aon_clk}] -to [get_clocks sys_clk] -group_path_count 1000 -endpoint_path_count 1 -format end >> $work/crossings.rpt
report_checks -path_delay max -from [get_clocks utmi_clk] -to [get_clocks aon_clk] -group_path_count 1000 -endpoint_path_count 1 -format end >> $work/crossings.rpt
report_checks -path_delay max -from [get_clocks aon_clk] -to [get_clocks utmi_clk] -group_path_count 1000 -endpoint_path_count 1 -format end >> $work/crossings.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $work/drv.rpt
puts "drv slew [sta::max_slew_violation_count] cap [sta::max_capacitance_violation_count] fanout [sta::max_fanout_violation_count]"
set block [ord::get_db_block]
set unrouted 0
foreach net [\$block getNets] {
  if {[\$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [\$net getITerms]] + [llength [\$net getBTerms]] < 2} { continue }
  if {[\$net getWire] eq "NULL"} { incr unrouted }
}
puts "unrouted \$unrouted"
set die [\$block getDieArea]
set core [\$block getCoreArea]
set dbu [\$block getDbUnitsPerMicron]
proc um2 {box dbu} { expr {double([\$box dx]) * [\$box dy] / \$dbu / \$dbu} }
set std_area 0.0
set std_count 0
set macro_count 0
foreach inst [\$block getInsts] {
  set master [\$inst getMaster]
  if {[\$master isBlock]} { incr macro_count; continue }
  if {[\$master getType] ne "CORE"} { continue }
  incr std_count
  set std_area [expr {\$std_area + double([\$master getWidth]) * [\$master getHeight] / \$dbu / \$dbu}]
}
puts [format "area die %.1f core %.1f stdcell %.1f um2 stdcells %d macros %d" [um2 \$die \$dbu] [um2 \$core \$dbu] \$std_area \$std_count \$macro_count]
TCL
openroad -no_init -no_splash -exit "$work/signoff.tcl" >"$work/signoff.log" 2>&1 ||
  { tail -n 40 "$work/signoff.log"; exit 1; }
grep -E '^(slack|drv|unrouted|area) ' "$work/signoff.log" | tee "$work/summary.txt"
drc=$(grep -c 'violation type' "$drc_rpt" || true)
echo "drc $drc" | tee -a "$work/summary.txt"

fail=0
[[ $(grep -c '^slack ' "$work/summary.txt") -eq 16 ]] || { echo "pnr: slack lines missing"; fail=1; }
while read -r _ corner clk kind slack; do
  [[ $slack =~ ^-?[0-9.e+-]+$ ]] || { echo "pnr: no $kind path for $clk at $corner"; fail=1; continue; }
  awk -v s="$slack" 'BEGIN { exit !(s < 0) }' && { echo "pnr: $corner $clk $kind slack $slack"; fail=1; }
done < <(grep '^slack ' "$work/summary.txt")
grep -q '^drv slew 0 cap 0 fanout 0$' "$work/summary.txt" || { echo "pnr: max slew/cap/fanout violations"; fail=1; }
grep -q '^unrouted 0$' "$work/summary.txt" || { echo "pnr: unrouted nets"; fail=1; }
[[ $drc -eq 0 ]] || { echo "pnr: $drc router DRC violations"; fail=1; }
echo "pnr: $((SECONDS - start)) s; reports in $work"
exit $fail
