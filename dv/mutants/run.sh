#!/usr/bin/env bash
set -uo pipefail

usage="usage: $0 ID MAKE_TARGET [SCRATCH_DIR]"
if [[ $# -lt 2 ]]; then
  echo "$usage" >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/../.." && pwd)
id=$1
target=$2
scratch=${3:-$root/build/mutants/$id}
table=$root/dv/mutants/mutants.tsv
time_limit=${MUTANT_TIME_LIMIT:-3600}

row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
if [[ -z $row ]]; then
  echo "$id: not in $table" >&2
  exit 2
fi
IFS=$'\t' read -r _ unit class file line old new _ <<<"$row"

# SCRATCH COPY
rm -rf "$scratch"
mkdir -p "$scratch"
(cd "$root" && tar --exclude=./build --exclude=./.git -cf - .) | tar -C "$scratch" -xf -
log=$scratch/mutant.log

# Reduced-build lint with style warnings off tells a build error from a kill.
build_check() {
  (cd "$1" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -Irtl/common \
    -f rtl/ia_llc.f -f rtl/macros/macros.f --top-module ia_llc_top \
    -GSetsPerSlice=256 -GPaWidth=37)
}

if ! build_check "$scratch" >"$scratch/baseline.log" 2>&1; then
  echo "$id no-baseline (the unchanged tree does not build, see $scratch/baseline.log)"
  exit 1
fi

# APPLY
# The line must still hold the drawn text, else the row's line is gone.
current=$(sed -n "${line}p" "$scratch/$file")
trimmed=${current#"${current%%[! ]*}"}
trimmed=${trimmed%"${trimmed##*[! ]}"}
if [[ $trimmed != "$old" ]]; then
  echo "$id line-gone ($file:$line now reads: $trimmed)"
  exit 0
fi
indent=${current%%[! ]*}
LINE_TEXT="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["LINE_TEXT"]; next } { print }' \
  "$scratch/$file" >"$scratch/$file.mutant" && mv "$scratch/$file.mutant" "$scratch/$file"

if ! build_check "$scratch" >"$scratch/build.log" 2>&1; then
  echo "$id build-error (see $scratch/build.log)"
  exit 0
fi

# RUN
# Only a failure reported by a test counts as a kill. A wall-clock time-out
# and a failure with no test message are not kills; a testbench watchdog is.
timeout "$time_limit" make -C "$scratch" --no-print-directory "$target" >"$log" 2>&1
status=$?
if [[ $status -eq 0 ]]; then
  result=survived
elif [[ $status -eq 124 ]]; then
  result=timeout
elif grep -rqE 'TEST FAILED|[Aa]ssertion .*failed|^ERROR: |%Error: .*Assertion|watchdog' \
  --include='*.log' "$log" "$scratch/build" 2>/dev/null; then
  result=killed
else
  result=build-error
fi
echo "$id $result ($unit $class $file:$line, log $log)"
