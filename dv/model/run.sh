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
[ ${#models[@]} -eq 0 ] && models=(host pipe)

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

for m in "${models[@]}"; do
  src="$here/$m.m"
  if [ ! -f "$src" ]; then
    echo "$m: FAIL (no model $src)"
    status=1
    continue
  fi

  # constant overrides go into a copy
  copy="$build/$m.m"
  cp "$src" "$copy"
  for c in "${consts[@]+"${consts[@]}"}"; do
    name="${c%%=*}"
    value="${c#*=}"
    if ! grep -q "^  $name: " "$copy"; then
      echo "$m: FAIL (no constant $name)"
      status=1
      continue 2
    fi
    sed -i "s/^  $name: [^;]*;/  $name: $value;/" "$copy"
  done

  opts=(--set-capacity 2000000000 --pack-state off)
  [ "$threads" != 0 ] && opts+=(--threads "$threads")
  if ! rumur "${opts[@]}" --output "$build/$m.c" "$copy" > "$build/$m.gen.log" 2>&1; then
    echo "$m: FAIL (rumur could not translate the model, see $build/$m.gen.log)"
    status=1
    continue
  fi
  if ! "$cc" -O2 -mcx16 -o "$build/$m" "$build/$m.c" -lpthread > "$build/$m.cc.log" 2>&1; then
    echo "$m: FAIL (verifier did not compile, see $build/$m.cc.log)"
    status=1
    continue
  fi

  start=$(date +%s)
  timeout "$limit" "$build/$m" > "$build/$m.log" 2>&1
  rc=$?
  secs=$(( $(date +%s) - start ))

  states=$(grep -Eo '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$build/$m.log" | tail -1 | awk '{print $1}')
  if [ "$rc" -eq 124 ]; then
    echo "$m: FAIL (time limit of ${limit} s reached)"
    status=1
  elif [ -z "$states" ]; then
    echo "$m: FAIL (no state count in $build/$m.log, exit $rc)"
    status=1
  elif [ "$rc" -eq 0 ] && grep -q 'No error found' "$build/$m.log"; then
    echo "$m: PASS, $states states in ${secs} s"
  else
    what=$(awk '/error trace for the error|violated:|deadlock/ {f=1; if ($0 ~ /violated|deadlock/) {sub(/^[ \t]+/, ""); print; exit}; next} f && NF {sub(/^[ \t]+/, ""); print; exit}' "$build/$m.log")
    echo "$m: FAIL, $states states in ${secs} s: ${what:-exit $rc} (trace in $build/$m.log)"
    status=1
  fi
done

exit $status
