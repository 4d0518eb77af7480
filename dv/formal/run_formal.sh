#!/usr/bin/env bash
# Runs every sby task of dv/formal (JOBS at a time), one line per task with its result and
# time; exits non-zero on any failure, undecided proof, time-out, tool error or missing tool.
# Usage: dv/formal/run_formal.sh <build dir> [task filter regex]; FORMAL_LONG=1 adds the
# long proofs.
set -u -o pipefail
out_dir=${1:?build dir}
filter=${2:-.}
jobs=${JOBS:-2}
cpu_limit=${FORMAL_CPU_LIMIT:-900}  # solver CPU seconds per process: the machine's load
limit=${FORMAL_TIMEOUT:-3600}       # does not count; wall limit against a hang only
here=$(cd "$(dirname "$0")" && pwd)
export TMPDIR=/tmp

missing=0
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "formal: missing tool $tool"
    missing=1
  fi
done
[ "$missing" = 0 ] || exit 2

mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)  # sby runs from dv/formal
# sby file : task : kind, longest first. prove = unbounded proof required; cover = every cover reached;
# xfail-<assertion> = known failure (doc/formal.rst, Findings): must fail on that assertion.
# Not listed (undecided, doc/formal.rst): pbuf_in_occ sys_view_ratio and cover_ratio.
tasks=(
  pbuf_in_occ:prove:prove pbuf_in_occ:sys_view:xfail-occ_sys_view
  pbuf_in_occ:cover:cover
  pbuf_out_occ:free:xfail-occ_out_free pbuf_out_occ:cover:cover
  cdc_hs:prove:prove
  cdc_hs:cover:cover dma_obi:prove:prove dma_obi:cover:cover
  regs_obi:prove:prove regs_obi:cover:cover
)
# Long proofs (about 12 minutes of solver CPU), with FORMAL_LONG=1.
if [ "${FORMAL_LONG:-0}" = 1 ]; then
  tasks=(pbuf_out_occ:prove:prove "${tasks[@]}")
fi

run_one() {
  local sby=$1 task=$2 kind=$3
  local dir="$out_dir/${sby}_${task}" res line t0 t1 secs
  t0=$(date +%s.%N)
  ( cd "$here" && ulimit -t "$cpu_limit" && timeout "$limit" sby -f "$sby.sby" -d "$dir" "$task" ) \
    >"$dir.log" 2>&1
  local rc=$?
  t1=$(date +%s.%N)
  secs=$(awk -v a="$t0" -v b="$t1" 'BEGIN { printf "%.1f", b - a }')
  if [ "$rc" = 124 ] || grep -Eq "Killed|CPU time limit|returncode=-9|returncode=137|returncode=152|returncode=-24" "$dir.log"; then
    res="TIMEOUT"
  elif grep -q "DONE (PASS, rc=0)" "$dir.log"; then
    if [ "$kind" = prove ] && ! grep -Eq "successful proof by k-induction|\(abc pdr\) returned PASS" "$dir.log"; then
      res="UNDECIDED"  # a pass without an unbounded proof
    else
      res="PASS"
    fi
  elif grep -Eq "returned FAIL|DONE \(FAIL" "$dir.log"; then
    res="FAIL"
  elif grep -q "DONE (UNKNOWN" "$dir.log"; then
    res="UNDECIDED"
  else
    res="ERROR"
  fi
  if [ "${kind%%-*}" = xfail ]; then
    if [ "$res" = FAIL ] && grep -q "failed assertion.*${kind#xfail-} " "$dir.log"; then
      res="XFAIL"  # the known counterexample, still there
    elif [ "$res" = PASS ]; then
      res="XPASS"  # fixed: move the task to prove and drop the finding
    fi
  fi
  # solver CPU time as sby reports it; wall time depends on the machine's load
  local cpu
  cpu=$(grep -Eo "Elapsed process time \[H:MM:SS \(secs\)\]: [0-9:]+ \([0-9]+\)" "$dir.log" |
        tail -n 1 | grep -Eo "\([0-9]+\)" | tr -d '()')
  line=$(printf "%-12s %-15s %-9s wall %6ss  cpu %4ss" "$sby" "$task" "$res" "$secs" "${cpu:-?}")
  if [ "$res" != PASS ]; then
    local detail
    detail=$(grep -Eo "(failed assertion|unreached cover statement)[^ ]* [^ ]+" "$dir.log" |
             sed 's/ at$//' | sort -u | tr '\n' ';')
    line="$line  ${detail:-see $dir.log}"
  fi
  echo "$line" > "$dir.result"
  echo "$line"
}
export -f run_one
export out_dir here limit cpu_limit

printf "%s\n" "${tasks[@]}" | grep -E "$filter" | tr ':' ' ' |
  xargs -P "$jobs" -n 3 bash -c 'run_one "$@"' _ >/dev/null
status=0
for t in "${tasks[@]}"; do
  IFS=: read -r sby task kind <<<"$t"
  echo "$t" | grep -Eq "$filter" || continue
  f="$out_dir/${sby}_${task}.result"
  if [ -f "$f" ]; then
    cat "$f"
    grep -Eq " (PASS|XFAIL) " "$f" || status=1
  else
    printf "%-12s %-15s %-9s\n" "$sby" "$task" "NORESULT"
    status=1
  fi
done
echo "formal: $([ $status = 0 ] && echo PASS || echo FAIL)"
exit $status
