#!/usr/bin/env bash
# Runs the front-end testbench once per seed and prints a pass/fail total.
#
#   run.sh [SEED...]          (seeds 1 2 3 when none are given)
#
# SIM is the simulator of record, a command that compiles and runs in one
# step. It is called as: $SIM -f <file list> --top ia_fe_tb --seed N +seed=N
# With SIM unset or set to "verilator", the testbench is built once with
# Verilator and the binary runs for each seed. BUILD_DIR holds logs and builds.
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
sim=${SIM:-verilator}
build=${BUILD_DIR:-$root/build/fe_port}
files=dv/unit/fe_port/fe_tb.f
seeds=("$@")
if [ ${#seeds[@]} -eq 0 ]; then
  seeds=(1 2 3)
fi

mkdir -p "$build"
cd "$root" || exit 1
passed=0
failed=0

if [ "$sim" = verilator ]; then
  if ! verilator --binary --timing --assert -j "$(nproc)" --top-module ia_fe_tb -f "$files" \
      -Mdir "$build/obj" -o fe_tb >"$build/build.log" 2>&1; then
    echo "build failed, see $build/build.log"
    echo "0 passed, ${#seeds[@]} failed"
    exit 1
  fi
fi

for seed in "${seeds[@]}"; do
  log=$build/seed$seed.log
  if [ "$sim" = verilator ]; then
    "$build/obj/fe_tb" +seed="$seed" >"$log" 2>&1
  else
    $sim -f "$files" --top ia_fe_tb --seed "$seed" +seed="$seed" >"$log" 2>&1
  fi
  rc=$?
  grep -h "^MEASURED" "$log"
  # a run without its own pass line did not finish
  if [ $rc -eq 0 ] && grep -q "^TEST PASSED" "$log"; then
    passed=$((passed + 1))
    echo "seed $seed pass"
  else
    failed=$((failed + 1))
    echo "seed $seed FAIL (exit $rc, see $log)"
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
