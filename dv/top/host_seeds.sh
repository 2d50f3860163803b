#!/usr/bin/env bash
# Seed sweep of the reduced-build tests whose host agents act at random. Outside CI.
set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
BUILD_DIR=${BUILD_DIR:-$ROOT/build/host_seeds}
JOBS=${JOBS:-2}
SEEDS=${SEEDS:-200}
FIRST_SEED=${FIRST_SEED:-1}
TEST_TIMEOUT=${TEST_TIMEOUT:-900}
SWEEP_TESTS=${SWEEP_TESTS:-"host_rand_mix host_rand_bp host_rand_hot host_rand_evict host_rand_mix_counters
  host_rand_bp_counters host_rand_hot_counters host_rand_evict_counters host_reset_mid host_part_map host_victims
  host_victims_tight host_victims_poison maint_host"}
KNOWN=$ROOT/dv/top/known_issues.list

mkdir -p "$BUILD_DIR"

# BUILD
# One reduced build serves every run. PREBUILT names a finished reduced build folder to use instead. STAGE=run
# skips the build, and STAGE=report only reports the logs of an earlier sweep.
STAGE=${STAGE:-all}
bin=${PREBUILT:-$BUILD_DIR/reduced}/tb_top
if [ -z "${PREBUILT:-}" ] && [ "$STAGE" = all ]; then
  printf 'reduced smoke 1\n' > "$BUILD_DIR/build.list"
  BUILD_DIR=$BUILD_DIR JOBS=$JOBS TESTS=$BUILD_DIR/build.list STAGE=build bash "$ROOT/dv/top/run.sh" || exit 1
fi
if [ "$STAGE" != report ] && [ ! -x "$bin" ]; then
  echo "host seeds: no binary at $bin"
  echo "0 passed, 1 failed"
  exit 1
fi

# RUNS
# Seed by seed across the tests, so that a sweep cut short has covered every test alike.
logs=$BUILD_DIR/seed_logs
list=$BUILD_DIR/seeds.list
if [ "$STAGE" != report ]; then
  rm -rf "$logs"
  mkdir -p "$logs"
  : > "$list"
  for ((seed = FIRST_SEED; seed < FIRST_SEED + SEEDS; seed++)); do
    for test in $SWEEP_TESTS; do echo "$test $seed" >> "$list"; done
  done
fi

run_seed() {
  local test=$1 seed=$2
  local log=$logs/$test.$seed.log
  local start end rc
  start=$(date +%s.%N)
  (cd "$logs" && timeout "$TEST_TIMEOUT" "$bin" +test="$test" +seed="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +case_dir="$ROOT/dv/tests/cases") > "$log" 2>&1
  rc=$?
  end=$(date +%s.%N)
  if [ $rc -ne 0 ] && ! grep -q '^TEST .*: FAIL' "$log"; then
    echo "TEST $test seed $seed: FAIL exit code $rc" >> "$log"
  fi
  if [ $rc -eq 0 ] && ! grep -q '^TEST .*: PASS' "$log"; then
    echo "TEST $test seed $seed: FAIL no summary line" >> "$log"
  fi
  echo "$test $seed $(echo "$end - $start" | bc)" > "$logs/$test.$seed.time"
}
export -f run_seed
export logs bin ROOT TEST_TIMEOUT

sweep_start=$(date +%s)
[ "$STAGE" != report ] && xargs -P "$JOBS" -L 1 bash -c 'run_seed "$0" "$1"' < "$list"
sweep_end=$(date +%s)

# REPORT
# A failure's signature is its first failing line with every number and address replaced by N, and the kind of a
# host request or writeback by OP.
first_failure() {
  local log=$1 line
  line=$(grep -m1 -E '^ERROR' "$log" 2>/dev/null)
  [ -z "$line" ] && line=$(grep -m1 -E '^TEST .*: FAIL' "$log" 2>/dev/null)
  [ -z "$line" ] && [ ! -f "$log" ] && line="no log, the run did not take place"
  [ -z "$line" ] && line="no result line"
  echo "$line"
}

passed=0
failed=0
signatures=$BUILD_DIR/signatures.txt
: > "$signatures"
for test in $SWEEP_TESTS; do
  fails=()
  total_time=0
  runs=0
  for ((seed = FIRST_SEED; seed < FIRST_SEED + SEEDS; seed++)); do
    log=$logs/$test.$seed.log
    if [ -f "$logs/$test.$seed.time" ]; then
      total_time=$(echo "$total_time + $(cut -d' ' -f3 "$logs/$test.$seed.time")" | bc)
      runs=$((runs + 1))
    fi
    if grep -q '^TEST .*: PASS' "$log" 2>/dev/null; then
      passed=$((passed + 1))
      continue
    fi
    failed=$((failed + 1))
    first=$(first_failure "$log")
    note=""
    grep -qE "^reduced ($test|$test:$seed) " "$KNOWN" && note=" (listed as a known issue)"
    fails+=("  seed $seed$note: $first")
    signature=$(echo "$first" | sed -E 's/^ERROR @[0-9]+: //; s/0x[0-9a-fA-F]+/N/g; s/\b[0-9a-fA-F]*[0-9][0-9a-fA-F]*\b/N/g; s/\b(RdShared|RdOwn|DirtyEvict|CleanEvict)\b/OP/g')
    printf '%s\t%s %s\n' "$signature" "$test" "$seed" >> "$signatures"
  done
  mean=$(echo "scale=1; $total_time / ($runs + ($runs == 0))" | bc)
  echo "$test: ${#fails[@]} of $SEEDS seeds fail, $mean s per run"
  for f in "${fails[@]+"${fails[@]}"}"; do echo "$f"; done
done

if [ -s "$signatures" ]; then
  echo "failures by signature:"
  sort -t $'\t' -k1,1 -k2V "$signatures" | awk -F'\t' '
    $1 != last { if (NR > 1) printf "\n"; printf "  %s\n    ", $1; last = $1; sep = "" }
    { printf "%s%s", sep, $2; sep = ", " }
    END { printf "\n" }'
fi
[ "$STAGE" != report ] && echo "wall time $((sweep_end - sweep_start)) s with $JOBS jobs"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
