#!/usr/bin/env bash
# Runs test lists on their Verilator binaries, JOBS simulations at a time over all lists,
# longest first, and checks each verdict. Argument per list: <binary>:<test list>:<log dir>.
# Each test leaves <name>.log, .result and .dat (coverage data) in its log dir.
# List line: <name> <plusargs...>; "xfail:<reason>|<line>" is a listed known failure.
set -u
jobs=${JOBS:-$(nproc)}
times_file=dv/test_times.txt # CPU seconds per test from an earlier run, for the order only

run_one() {
  local bin=$1 logdir=$2 name=$3 xfail=$4 args=$5
  local seed log rc verdict status
  seed=$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<<"$args")
  log="$logdir/$name.log"
  # shellcheck disable=SC2086
  "$bin" $args +verilator+rand+reset+2 +verilator+seed+"${seed:-1}" \
    +verilator+coverage+file+"$logdir/$name.dat" >"$log" 2>&1
  rc=$?
  verdict=$(grep -E '^(TEST PASSED|TEST FAILED)' "$log" | tail -n 1)
  if [[ $rc -eq 0 && $verdict == "TEST PASSED" ]]; then
    status=PASS
  elif [[ -n $xfail ]]; then
    status="KNOWN-FAIL ($xfail)"
  else
    status="FAIL (rc=$rc ${verdict:-no verdict})"
  fi
  {
    printf '%-40s %s\n' "$name" "$status"
    grep -E '^MEASURE ' "$log" | sed "s/^/  $name: /"
  } >"$logdir/$name.result"
}

# Queue: <expected seconds> <list index> <name> <xfail> <plusargs>, separated by the ASCII
# unit separator (not a tab: read would merge the empty xfail field into the next); the
# expected time is the CPU time of the test's last log here, else from the times file.
# A test with neither goes first.
sep=$'\x1f'
queue=$(mktemp)
trap 'rm -f "$queue"' EXIT
specs=("$@")
[[ $# -eq 3 && $1 != *:* ]] && specs=("$1:$2:$3") # older form: <binary> <test list> <log dir>
for idx in "${!specs[@]}"; do
  IFS=: read -r bin list logdir <<<"${specs[$idx]}"
  [[ -x $bin && -f $list ]] || { echo "run_tests: missing $bin or $list" >&2; exit 1; }
  mkdir -p "$logdir"
  rm -f "$logdir"/*.result "$logdir"/*.dat
  run=$(basename "$logdir")
  while IFS= read -r line || [[ -n $line ]]; do
    [[ -z ${line// /} || $line == \#* ]] && continue
    xfail=""
    if [[ $line == xfail:* ]]; then
      xfail=${line%%|*}
      xfail=${xfail#xfail:}
      line=${line#*|}
    fi
    read -r name args <<<"$line"
    secs=$(sed -n 's/^- Verilator: cpu \([0-9.]*\) s.*/\1/p' "$logdir/$name.log" 2>/dev/null)
    [[ -n $secs ]] || secs=$(awk -v key="$run/$name" '$1 == key { print $2 }' "$times_file" 2>/dev/null)
    printf '%s\x1f%s\x1f%s\x1f%s\x1f%s\n' "${secs:-999999}" "$idx" "$name" "$xfail" "$args" >>"$queue"
  done <"$list"
done

while IFS=$sep read -r _ idx name xfail args; do
  IFS=: read -r bin _ logdir <<<"${specs[$idx]}"
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  run_one "$bin" "$logdir" "$name" "$xfail" "$args" &
done < <(sort -t "$sep" -k1,1 -g -r "$queue")
wait

status=0
for idx in "${!specs[@]}"; do
  IFS=: read -r bin list logdir <<<"${specs[$idx]}"
  pass=0 fail=0 known=0
  while IFS=$sep read -r _ _ name _; do
    if [[ ! -f $logdir/$name.result ]]; then
      printf '%-40s %s\n' "$name" "FAIL (no result)"
      fail=$((fail + 1))
      continue
    fi
    cat "$logdir/$name.result"
    case $(head -n 1 "$logdir/$name.result") in
      *" PASS") pass=$((pass + 1)) ;;
      *KNOWN-FAIL*) known=$((known + 1)) ;;
      *) fail=$((fail + 1)) ;;
    esac
  done < <(awk -F "$sep" -v idx="$idx" '$2 == idx' "$queue")
  printf 'summary %s: %d passed, %d failed, %d known failures\n' "$list" "$pass" "$fail" "$known" \
    | tee "$logdir/summary"
  [[ $fail -eq 0 && $pass -gt 0 ]] || status=1
done
exit $status
