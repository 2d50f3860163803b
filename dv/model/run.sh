#!/usr/bin/env bash
set -u

here="$(cd "$(dirname "$0")" && pwd)"
build="${MODEL_BUILD:-build/model}"
limit="${MODEL_TIMEOUT:-900}"
threads="${MODEL_THREADS:-0}"
models=()
consts=()

while [ $# -gt 0 ]; do
  case "$1" in
    -o) build="$2"; shift 2 ;;
    -t) limit="$2"; shift 2 ;;
    *=*) consts+=("$1"); shift ;;
    *) models+=("$1"); shift ;;
  esac
done

if ! command -v rumur > /dev/null 2>&1; then
  echo "model: rumur not found (install the rumur package)" >&2
  exit 2
fi
cc="${CC:-cc}"
if ! command -v "$cc" > /dev/null 2>&1; then
  echo "model: C compiler $cc not found" >&2
  exit 2
fi

mkdir -p "$build" || exit 2
status=0

# one model with its constant overrides
check() {
  local m=$1
  shift
  local src="$here/$m.m"
  local tag=$m c name value
  for c in "$@"; do
    tag="$tag.${c//=/-}"
  done
  if [ ! -f "$src" ]; then
    echo "$tag: FAIL (no model $src)"
    status=1
    return
  fi

  # constant overrides go into a copy
  local copy="$build/$tag.m"
  cp "$src" "$copy"
  for c in "$@"; do
    name="${c%%=*}"
    value="${c#*=}"
    if ! grep -q "^  $name: " "$copy"; then
      echo "$tag: FAIL (no constant $name)"
      status=1
      return
    fi
    sed -i "s/^  $name: [^;]*;/  $name: $value;/" "$copy"
  done

  local opts=(--set-capacity 2000000000 --pack-state off)
  [ "$threads" != 0 ] && opts+=(--threads "$threads")
  if ! rumur "${opts[@]}" --output "$build/$tag.c" "$copy" > "$build/$tag.gen.log" 2>&1; then
    echo "$tag: FAIL (rumur could not translate the model, see $build/$tag.gen.log)"
    status=1
    return
  fi
  if ! "$cc" -O2 -mcx16 -o "$build/$tag" "$build/$tag.c" -lpthread > "$build/$tag.cc.log" 2>&1; then
    echo "$tag: FAIL (verifier did not compile, see $build/$tag.cc.log)"
    status=1
    return
  fi

  local start rc secs states what
  start=$(date +%s)
  timeout "$limit" "$build/$tag" > "$build/$tag.log" 2>&1
  rc=$?
  secs=$(( $(date +%s) - start ))

  states=$(grep -Eo '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$build/$tag.log" | tail -1 | awk '{print $1}')
  if [ "$rc" -eq 124 ]; then
    echo "$tag: FAIL (time limit of ${limit} s reached)"
    status=1
  elif [ -z "$states" ]; then
    echo "$tag: FAIL (no state count in $build/$tag.log, exit $rc)"
    status=1
  elif [ "$rc" -eq 0 ] && grep -q 'No error found' "$build/$tag.log"; then
    echo "$tag: PASS, $states states in ${secs} s"
  else
    what=$(awk '/error trace for the error|violated:|deadlock/ {f=1; if ($0 ~ /violated|deadlock/) {sub(/^[ \t]+/, ""); print; exit}; next} f && NF {sub(/^[ \t]+/, ""); print; exit}' "$build/$tag.log")
    echo "$tag: FAIL, $states states in ${secs} s: ${what:-exit $rc} (trace in $build/$tag.log)"
    status=1
  fi
}

if [ ${#models[@]} -eq 0 ]; then
  # DEFAULT RUNS
  # The maintenance and partition-maximum runs are cut down to stay within
  # five minutes each (see README.rst).
  check host "${consts[@]+"${consts[@]}"}"
  for op in 1 2 3; do
    check host MAINT_OP=$op MAX_OUT=1 "${consts[@]+"${consts[@]}"}"
  done
  check host AT_MAX=true MAX_OUT=1 "${consts[@]+"${consts[@]}"}"
  check pipe "${consts[@]+"${consts[@]}"}"
  check pipe AT_MAX=true MAX_OUT=1 "${consts[@]+"${consts[@]}"}"
else
  for m in "${models[@]}"; do
    check "$m" "${consts[@]+"${consts[@]}"}"
  done
fi

exit $status
