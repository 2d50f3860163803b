#!/usr/bin/env bash
set -u

here="$(cd "$(dirname "$0")" && pwd)"
build="${MODEL_BUILD:-build/model}"
limit="${MODEL_TIMEOUT:-300}"
threads="${MODEL_THREADS:-1}"
models=()
consts=()
only=()

while [ $# -gt 0 ]; do
  case "$1" in
    -o) build="$2"; shift 2 ;;
    -t) limit="$2"; shift 2 ;;
    -d) only+=("$2"); shift 2 ;;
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

# Processor time of the finished children of this shell, in seconds. The
# builtin must run in this shell, since in a command substitution it would
# count the children of the subshell.
cpu_now() {
  times > "$build/times.txt"
  awk 'NR == 2 {
    total = 0
    for (i = 1; i <= 2; i++) {
      split($i, part, "m")
      sub(/s$/, "", part[2])
      total += part[1] * 60 + part[2]
    }
    printf "%.1f\n", total
  }' "$build/times.txt"
}

# One model with its constant overrides. With -e the run passes only when
# the checker stops on the named property, which shows that the property
# can fail. With -k the same stop is a known issue and leaves the status
# alone.
check() {
  local expect="" known=0
  if [ "$1" = "-e" ] || [ "$1" = "-k" ]; then
    [ "$1" = "-k" ] && known=1
    expect=$2
    shift 2
  fi
  local m=$1
  shift
  # -d keeps the default runs of the named models only
  if [ ${#only[@]} -gt 0 ] && [ ${#models[@]} -eq 0 ] && ! printf '%s\n' "${only[@]}" | grep -qx "$m"; then
    return
  fi
  local cpu_start
  cpu_now > "$build/cpu_start.txt"
  cpu_start=$(cat "$build/cpu_start.txt")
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

  local start rc secs cpu count states rules what
  start=$(date +%s)
  timeout "$limit" "$build/$tag" > "$build/$tag.log" 2>&1
  rc=$?
  secs=$(( $(date +%s) - start ))
  cpu_now > "$build/cpu_end.txt"
  cpu=$(awk -v a="$cpu_start" -v b="$(cat "$build/cpu_end.txt")" 'BEGIN { printf "%.0f", b - a }')

  count=$(grep -Eo '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$build/$tag.log" | tail -1)
  states=$(echo "$count" | awk '{print $1}')
  rules=$(echo "$count" | awk '{print $3}')
  what=$(awk '/error trace for the error|violated:|deadlock/ {f=1; if ($0 ~ /violated|deadlock/) {sub(/^[ \t]+/, ""); print; exit}; next} f && NF {sub(/^[ \t]+/, ""); print; exit}' "$build/$tag.log")
  if [ "$rc" -eq 124 ]; then
    echo "$tag: FAIL (time limit of ${limit} s reached)"
    status=1
  elif [ -z "$states" ]; then
    echo "$tag: FAIL (no state count in $build/$tag.log, exit $rc)"
    status=1
  elif [ -z "$expect" ] && [ "$rc" -eq 0 ] && grep -q 'No error found' "$build/$tag.log"; then
    echo "$tag: PASS, $states states, $rules rules fired in ${secs} s (${cpu} s processor)"
  elif [ -n "$expect" ] && [ "$rc" -ne 0 ] && echo "$what" | grep -qF "$expect"; then
    if [ "$known" -eq 1 ]; then
      echo "$tag: KNOWN ISSUE, $states states, $rules rules fired in ${secs} s (${cpu} s processor): $what"
    else
      echo "$tag: PASS, stopped as expected after $states states, $rules rules fired in ${secs} s (${cpu} s processor): $what"
    fi
  elif [ -n "$expect" ] && [ "$rc" -eq 0 ]; then
    echo "$tag: FAIL, $states states, $rules rules fired in ${secs} s (${cpu} s processor): no error, expected $expect"
    status=1
  else
    echo "$tag: FAIL, $states states, $rules rules fired in ${secs} s (${cpu} s processor): ${what:-exit $rc} (trace in $build/$tag.log)"
    status=1
  fi
}

if [ ${#models[@]} -eq 0 ]; then
  # DEFAULT RUNS
  # Each run is cut down to stay within five minutes (see README.rst). The
  # runs with -e switch a rule off and must find the wait it prevents.
  c=("${consts[@]+"${consts[@]}"}")
  check host "${c[@]+"${c[@]}"}"
  check -e "host request waits" host HOST_CLAIM=false "${c[@]+"${c[@]}"}"
  check host HIT_WAIT=true "${c[@]+"${c[@]}"}"
  check -e "host request that hits waits" host HIT_WAIT=true HIT_CLAIM=false "${c[@]+"${c[@]}"}"
  for op in 1 2 3; do
    check host MAINT_OP=$op MAX_OUT=1 "${c[@]+"${c[@]}"}"
  done
  check host MAINT_OP=1 NIC_OPS=false "${c[@]+"${c[@]}"}"
  check -e "walker waits" host MAINT_OP=1 MAX_OUT=1 WALK_LOCK=false "${c[@]+"${c[@]}"}"
  check host AT_MAX=true "${c[@]+"${c[@]}"}"
  check pipe "${c[@]+"${c[@]}"}"
  check pipe AT_MAX=true MAX_OUT=1 "${c[@]+"${c[@]}"}"
  check trk "${c[@]+"${c[@]}"}"
  check -e "walker and host passes wait" trk TRK_OWED=false "${c[@]+"${c[@]}"}"
  check -e "deadlock" trk OWED_WITHHOLD=true "${c[@]+"${c[@]}"}"
else
  for m in "${models[@]}"; do
    check "$m" "${consts[@]+"${consts[@]}"}"
  done
fi

exit $status
