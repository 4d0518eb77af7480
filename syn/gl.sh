#!/usr/bin/env bash
# Gate-level checks of mkv_usbdev_single: OpenROAD-flow synthesis on ASAP7, bulk_smoke on the netlist
# (Verilator, top-level bench) and the reset X-check (Icarus). Work in $1 (default build/gl); one line per check.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work=$(mkdir -p "${1:-$root/build/gl}" && cd "${1:-$root/build/gl}" && pwd)
nproc=${NPROC:-2}
export TMPDIR=/tmp
export CCACHE_DIR=${CCACHE_DIR:-$work/ccache}
start=$SECONDS
status=0
# result PASS|FAIL <check and figures>
result() { echo "gl: $2 $1${3:+: $3}"; [[ $1 == PASS ]] || status=1; }

for tool in make verilator iverilog vvp; do
  command -v $tool >/dev/null || { echo "gl: FAIL missing tool $tool"; exit 1; }
done
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || { echo "gl: FAIL FLOW_HOME is not an OpenROAD flow"; exit 1; }
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
cells=("$cell_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v "$cell_dir"/asap7sc7p5t_SEQ_RVT_TT_220101.v
       "$cell_dir"/empty.v)
for f in "${cells[@]}"; do [[ -f $f ]] || { echo "gl: FAIL missing cell model $f"; exit 1; }; done
# Flops must start unknown: no initial value in the cell models or the RAM model.
if grep -n -w initial "${cells[@]}" "$root/dv/models/fakeregfile_128x64.sv"; then
  echo "gl: FAIL initial statement in a simulation model"; exit 1
fi

# Synthesis of the current RTL.
grep -q 'mkv_usbdev_$(MKV_CFG)' "$root/syn/config.mk" ||
  { result FAIL synth "syn/config.mk does not select the configuration by MKV_CFG"; exit 1; }
netlist=$work/syn/results/asap7/mkv_usbdev_single/base/1_2_yosys.v
rm -rf "$work"/syn/{results,logs,reports,objects}
mkdir -p "$work/syn"
if make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" MKV_CFG=single \
     WORK_HOME="$work/syn" NUM_CORES="$nproc" synth >"$work/synth.log" 2>&1 \
   && grep -q '^module mkv_usbdev_single(' "$netlist"; then
  result PASS synth "$(grep -c '_ASAP7_75t_R ' "$netlist") cells, $(grep -c '^ *fakeregfile_128x64 ' "$netlist") RAM macros, $netlist"
else
  tail -n 20 "$work/synth.log"
  result FAIL synth "no mkv_usbdev_single netlist (syn/config.mk must take MKV_CFG; see $work/synth.log)"
  exit 1
fi
if grep -n -w initial "$netlist"; then result FAIL synth "initial statement in the netlist"; exit 1; fi

rm -f "$work"/xcheck_*.log "$work/bulk_smoke.log"
# Reset X-check in Icarus from unknown flops, in the background while the bench builds:
# LineState SE0 (detached, as after reset) and J.
(
  cd "$root"
  iverilog -g2012 -o "$work/xcheck.vvp" -s tb_xcheck dv/gl/tb_xcheck.v "$netlist" \
    dv/models/fakeregfile_128x64.sv "${cells[@]}" >"$work/xcheck_build.log" 2>&1 || exit 1
  vvp -n "$work/xcheck.vvp" >"$work/xcheck_se0.log" 2>&1 || exit 1
  vvp -n "$work/xcheck.vvp" +line_j >"$work/xcheck_j.log" 2>&1 || exit 1
) &
xcheck_pid=$!

# Top-level bench on the netlist, with the port checkers bound to its top module.
tb=$work/tb_top_gl
rm -f "$tb/sim"
(
  cd "$root"
  verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
    --timescale 1ns/1ps --x-assign unique --x-initial unique --output-groups 8 -j "$nproc" \
    +define+MKV_CFG_SINGLE +define+MKV_GL -f dv/gl/tb_top_gl.f "$netlist" "${cells[@]}" \
    --top-module tb_top -o sim -Mdir "$tb" >"$work/tb_build.log" 2>&1 &&
  make -s -j"$nproc" -C "$tb" -f Vtb_top.mk $(command -v ccache >/dev/null && echo OBJCACHE=ccache) \
    >>"$work/tb_build.log" 2>&1
) || { tail -n 20 "$work/tb_build.log"; result FAIL bulk_smoke "the netlist bench did not build (see $work/tb_build.log)"; }
for checker in u_utmi_checker u_resp_time_checker u_dma_obi_checker u_reg_obi_checker; do
  [[ ! -x $tb/sim ]] || grep -q "$checker" "$tb"/Vtb_top*.h ||
    { rm -f "$tb/sim"; result FAIL bulk_smoke "$checker not in the netlist bench"; }
done
if [[ -x $tb/sim ]]; then
  t0=$SECONDS
  # Line-buffered (stdbuf), so that the log of this long run can be read while it runs.
  $(command -v stdbuf >/dev/null && echo stdbuf -oL) "$tb/sim" +test=bulk_smoke +seed=1001 \
    +verilator+rand+reset+2 +verilator+seed+1001 >"$work/bulk_smoke.log" 2>&1
  rc=$?
  if ((rc == 0)) && grep -q '^TEST PASSED' "$work/bulk_smoke.log" && ! grep -q 'TEST FAILED' "$work/bulk_smoke.log" &&
     grep -q '^response-time checker: [1-9]' "$work/bulk_smoke.log"; then
    result PASS bulk_smoke "netlist, $((SECONDS - t0)) s, $(grep -m1 '^MEASURE worst_response' "$work/bulk_smoke.log")"
  else
    grep -m5 'TEST FAILED\|Error\|Assertion' "$work/bulk_smoke.log"
    result FAIL bulk_smoke "netlist, exit $rc (see $work/bulk_smoke.log)"
  fi
fi

wait $xcheck_pid
xcheck_rc=$?
for line in se0 j; do
  log=$work/xcheck_$line.log
  if ((xcheck_rc == 0)) && grep -q '^XCHECK PASSED' "$log" && ! grep -q 'XCHECK FAILED' "$log"; then
    result PASS "xcheck_${line}" "every control output known after reset, LineState ${line^^}"
  else
    [[ -f $log ]] && grep -m12 'unknown\|FAILED\|error' "$log"
    result FAIL "xcheck_${line}" "LineState ${line^^} (see $work/xcheck_build.log, $log)"
  fi
done

echo "gl: $((SECONDS - start)) s, logs in $work"
exit $status
