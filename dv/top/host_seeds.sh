#!/usr/bin/env bash
# Seed sweep of the reduced-build tests whose host agents act at random. Outside CI.
set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
BUILD_DIR=${BUILD_DIR:-$ROOT/build/host_seeds}
JOBS=${JOBS:-$(nproc)}
SEEDS=${SEEDS:-200}
FIRST_SEED=${FIRST_SEED:-1}
# The harness starts seed n + 1 one draw after seed n, so neighbouring seeds give related and sometimes equal
# runs. SEED_STRIDE spaces the seeds of a sweep apart (for example by 10000019), so that their streams of draws
# overlap only if a run draws more numbers than that.
SEED_STRIDE=${SEED_STRIDE:-1}
TEST_TIMEOUT=${TEST_TIMEOUT:-900}
SWEEP_TESTS=${SWEEP_TESTS:-"host_rand_mix host_rand_bp host_rand_hot host_rand_evict host_rand_mix_counters
  host_rand_bp_counters host_rand_hot_counters host_rand_evict_counters host_reset_mid host_part_map host_victims
  host_victims_tight host_victims_poison maint_host"}
KNOWN=$ROOT/dv/top/known_issues.list
# No run starts after DEADLINE (any time that date reads, such as 13:00), so a sweep can be fitted to the time there is.
DEADLINE=${DEADLINE:-}
deadline=0
if [ -n "$DEADLINE" ]; then
  deadline=$(date -d "$DEADLINE" +%s) || exit 1
fi

mkdir -p "$BUILD_DIR"

# BUILD
# One reduced build serves every run. PREBUILT names a finished reduced build folder to use instead. STAGE=run
# skips the build, and STAGE=report only reports the logs of an earlier sweep. A build call translates the whole
# design again and took over 20 minutes on a loaded machine, so it is made only when the design or the testbench
# changed. When only harness files changed, the generated makefile compiles them again and links the binary.
STAGE=${STAGE:-all}
bin=${PREBUILT:-$BUILD_DIR/reduced}/tb_top
newer() { find "$@" -type f -newer "$bin" -print -quit 2>/dev/null; }
# A binary that another simulator built is built again. make host-seeds gives the simulator of record, and the
# script run alone takes plain Verilator as run.sh does.
SIM_VERILATE=${SIM_VERILATE:-verilator}
export SIM_VERILATE
rebuild=full
if [ -x "$bin" ] && [ -z "$(newer "$ROOT/rtl" "$ROOT/dv/top/tb_top.sv")" ] &&
  [ "$(cat "$BUILD_DIR/simulator" 2>/dev/null)" = "$SIM_VERILATE" ]; then
  rebuild=none
  [ -n "$(newer "$ROOT/dv/env" "$ROOT/sw")" ] && rebuild=harness
  for file in "$ROOT"/dv/env/tests/*.cpp; do
    grep -q "^$(basename "$file" .cpp)\.o:" "$BUILD_DIR/reduced/Vtb_top.mk" 2>/dev/null || rebuild=full
  done
fi
if [ -z "${PREBUILT:-}" ] && [ "$STAGE" = all ]; then
  if [ $rebuild = full ]; then
    printf 'reduced smoke 1\n' > "$BUILD_DIR/build.list"
    BUILD_DIR=$BUILD_DIR JOBS=$JOBS TESTS=$BUILD_DIR/build.list STAGE=build bash "$ROOT/dv/top/run.sh" || exit 1
    echo "$SIM_VERILATE" > "$BUILD_DIR/simulator"
  elif [ $rebuild = harness ]; then
    command -v ccache >/dev/null && export OBJCACHE=${OBJCACHE-ccache}
    make -C "$BUILD_DIR/reduced" -f Vtb_top.mk -j "$JOBS" > "$BUILD_DIR/reduced/relink.log" 2>&1 || {
      echo "host seeds: the harness did not compile, see $BUILD_DIR/reduced/relink.log"
      exit 1
    }
  fi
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
  for ((seed = FIRST_SEED; seed < FIRST_SEED + SEEDS * SEED_STRIDE; seed += SEED_STRIDE)); do
    for test in $SWEEP_TESTS; do echo "$test $seed" >> "$list"; done
  done
fi

run_seed() {
  local test=$1 seed=$2
  local log=$logs/$test.$seed.log
  local start end rc
  [ "$deadline" -gt 0 ] && [ "$(date +%s)" -ge "$deadline" ] && return
  start=$(date +%s.%N)
  # The run stays in the sweep's process group, so that stopping the sweep stops its runs too.
  (cd "$logs" && timeout --foreground "$TEST_TIMEOUT" "$bin" +test="$test" +seed="$seed" +verilator+rand+reset+2 \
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
export logs bin ROOT TEST_TIMEOUT deadline

sweep_start=$(date +%s)
[ "$STAGE" != report ] && xargs -P "$JOBS" -L 1 bash -c 'run_seed "$0" "$1"' < "$list"
sweep_end=$(date +%s)

# REPORT
# A run that did not take place (after DEADLINE, or an interrupted sweep) is counted apart and fails the sweep too.
# A failure's signature is its first failing line with every number and address replaced by N, and the kind of a
# host request or writeback by OP.
first_failure() {
  local log=$1 line
  line=$(grep -m1 -E '^ERROR' "$log" 2>/dev/null)
  [ -z "$line" ] && line=$(grep -m1 -E '^TEST .*: FAIL' "$log" 2>/dev/null)
  [ -z "$line" ] && line="no result line"
  echo "$line"
}

passed=0
failed=0
not_run=0
signatures=$BUILD_DIR/signatures.txt
: > "$signatures"
for test in $SWEEP_TESTS; do
  fails=()
  total_time=0
  longest=0
  runs=0
  missing=0
  for ((seed = FIRST_SEED; seed < FIRST_SEED + SEEDS * SEED_STRIDE; seed += SEED_STRIDE)); do
    log=$logs/$test.$seed.log
    if [ ! -f "$log" ]; then
      missing=$((missing + 1))
      continue
    fi
    if [ -f "$logs/$test.$seed.time" ]; then
      took=$(cut -d' ' -f3 "$logs/$test.$seed.time")
      total_time=$(echo "$total_time + $took" | bc)
      longest=$(echo "if ($took > $longest) $took else $longest" | bc)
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
  not_run=$((not_run + missing))
  mean=$(echo "scale=1; $total_time / ($runs + ($runs == 0))" | bc)
  printf '%s: %d of %d seeds fail, %d not run, %s s per run, longest %.1f s\n' "$test" "${#fails[@]}" \
    $((SEEDS - missing)) "$missing" "$mean" "$longest"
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
[ $not_run -gt 0 ] && echo "$not_run runs did not take place"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $not_run -eq 0 ]
