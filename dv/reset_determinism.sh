#!/usr/bin/env bash
# Reset determinism: runs one top-level test line twice, same +seed, different random initial
# state (+verilator+seed), and compares the control-output traces; any difference fails.
# Args: <sim binary> <test plusargs...>; INIT_SEEDS (two, default "11 22"), LOGDIR.
set -u
bin=$1
shift
args=("$@")
read -r init_a init_b <<<"${INIT_SEEDS:-11 22}"
test=$(sed -n 's/.*+test=\([^ ]*\).*/\1/p' <<<"${args[*]}")
dir=${LOGDIR:-build/logs/reset_determinism}
mkdir -p "$dir"
if [[ -z $test || -z $init_b ]]; then
  echo "TEST FAILED: need a +test= argument and two initial-state seeds"
  exit 1
fi

for init in "$init_a" "$init_b"; do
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
done

if ! cmp -s "$dir/$test.$init_a.trace" "$dir/$test.$init_b.trace"; then
  echo "first differences (initial-state seeds $init_a and $init_b):"
  diff "$dir/$test.$init_a.trace" "$dir/$test.$init_b.trace" | head -n 20
  echo "TEST FAILED: $test control outputs depend on the initial state"
  exit 1
fi
echo "$test: $(wc -l <"$dir/$test.$init_a.trace") trace lines equal for initial-state seeds $init_a and $init_b"
echo "TEST PASSED"
