#!/usr/bin/env bash
# Runs every proof of this folder; only a PASS counts.
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd)
limit=${FORMAL_TIMEOUT:-900}
jobs=${JOBS:-$(nproc)}

command -v sby >/dev/null || { echo "formal: sby is not installed"; exit 1; }

# ONE PROOF
# sby resolves [files] against the job file's folder, so the job runs from there into the build folder.
prove() {
  local job=$1 name start status
  name=$(basename "$job" .sby)
  rm -rf "$out/$name" "$out/$name.status"
  start=$(date +%s)
  (cd "$here" && timeout "$limit" sby -f -d "$out/$name" "$job" >"$out/$name.log" 2>&1)
  status=$?
  echo "$status $(( $(date +%s) - start ))" >"$out/$name.status"
}

jobs_list=("$here"/*.sby)
for job in "${jobs_list[@]}"; do
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  prove "$job" &
done
wait

# VERDICTS
passed=0
failed=0
for job in "${jobs_list[@]}"; do
  name=$(basename "$job" .sby)
  mode=$(awk '$1 == "mode" { print $2 }' "$job")
  depth=$(awk '$1 == "depth" { print $2 }' "$job")
  status=1
  took=0
  [ -f "$out/$name.status" ] && read -r status took <"$out/$name.status"
  if [ "$status" -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$out/$name.log"; then
    if [ "$mode" = bmc ]; then scope="bounded, depth $depth"; else scope="unbounded"; fi
    echo "formal: $name passed ($scope, $took s)"
    passed=$((passed + 1))
  else
    reason=$(grep -oE 'DONE \([A-Z]+, rc=[0-9]+\)' "$out/$name.log" 2>/dev/null | tail -1)
    [ "$status" -eq 124 ] && reason="time-out after $limit s"
    echo "formal: $name FAILED (${reason:-no verdict}, see $out/$name.log)"
    failed=$((failed + 1))
  fi
done
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
