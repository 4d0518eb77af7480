#!/usr/bin/env bash
# Reset determinism: runs one top-level test line with the same +seed and different random
# initial state (+verilator+seed) and compares the control-output traces; any difference fails.
# Args: <sim binary> <test plusargs...>; INIT_SEEDS (two or more, default "11 22"), LOGDIR.
set -u
bin=$1
shift
args=("$@")
read -r -a inits <<<"${INIT_SEEDS:-11 22}"
test=$(sed -n 's/.*+test=\([^ ]*\).*/\1/p' <<<"${args[*]}")
dir=${LOGDIR:-build/logs/reset_determinism}
mkdir -p "$dir"
if [[ -z $test || ${#inits[@]} -lt 2 ]]; then
  echo "TEST FAILED: need a +test= argument and at least two initial-state seeds"
  exit 1
fi

for init in "${inits[@]}"; do
  "$bin" "${args[@]}" +verilator+rand+reset+2 +verilator+seed+"$init" \
    +ctrl_trace="$dir/$test.$init.trace" >"$dir/$test.$init.log" 2>&1
  rc=$?
  if [[ $rc -ne 0 ]] || ! grep -q '^TEST PASSED' "$dir/$test.$init.log"; then
    echo "TEST FAILED: $test with initial-state seed $init did not pass (rc=$rc, $dir/$test.$init.log)"
    exit 1
  fi
  if [[ ! -s $dir/$test.$init.trace ]]; then
    echo "TEST FAILED: $test with initial-state seed $init wrote no trace"
    exit 1
  fi
  # Each run against the first: a one-bit unreset flop matches by chance one time in two.
  if ! cmp -s "$dir/$test.${inits[0]}.trace" "$dir/$test.$init.trace"; then
    echo "first differences (initial-state seeds ${inits[0]} and $init):"
    diff "$dir/$test.${inits[0]}.trace" "$dir/$test.$init.trace" | head -n 20
    echo "TEST FAILED: $test control outputs depend on the initial state"
    exit 1
  fi
done
echo "$test: $(wc -l <"$dir/$test.${inits[0]}.trace") trace lines equal for initial-state seeds ${inits[*]}"
echo "TEST PASSED"
