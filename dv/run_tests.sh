#!/usr/bin/env bash
# Runs the unit suite and the top-level tests and prints the combined total last.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd)
mkdir -p "$build"

start=$SECONDS
bash "$root/dv/run_suite.sh" "$root/dv/suite.txt" "$build/tests" | tee "$build/unit.out"
unit_seconds=$((SECONDS - start))
start=$SECONDS
BUILD_DIR="$build/top" bash "$root/dv/top/run.sh" | tee "$build/top.out"
echo "time: unit suite took $unit_seconds s wall, top level $((SECONDS - start)) s wall"

read -r unit_known unit_passed unit_failed < <(sed -n \
  's/^unit tests: known failures \([0-9]*\), passed \([0-9]*\), failed \([0-9]*\)$/\1 \2 \3/p' "$build/unit.out")
read -r top_passed top_failed < <(sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$/\1 \2/p' "$build/top.out" | tail -1)
top_known=$(sed -n 's/^known issues failing: \([0-9]*\)$/\1/p' "$build/top.out" | tail -1)

# A summary that is missing means that part did not run to its end.
if [[ -z ${unit_passed:-} || -z ${top_passed:-} || -z ${top_known:-} ]]; then
  echo "test: a summary line is missing, so the run is not complete"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "known issues failing (listed in the README, not counted below): $((unit_known + top_known))"
passed=$((unit_passed + top_passed))
failed=$((unit_failed + top_failed))
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
