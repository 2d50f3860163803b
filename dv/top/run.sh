#!/usr/bin/env bash
set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
VERILATOR=${VERILATOR:-verilator}
SIM_VERILATE=${SIM_VERILATE:-$VERILATOR}
BUILD_DIR=${BUILD_DIR:-$ROOT/build/top}
RTL_ROOT=${RTL_ROOT:-$ROOT}
RTL_LIST=${RTL_LIST:-$RTL_ROOT/rtl/ia_llc.f}
JOBS=${JOBS:-$(nproc)}
COVERAGE=${COVERAGE:-0}
TESTS=${TESTS:-$ROOT/dv/top/tests.list}
KNOWN=$ROOT/dv/top/known_issues.list
STAGE=${STAGE:-all}
# RESUME=1 keeps the logs of an earlier run and runs only the tests that have no result there.
RESUME=${RESUME:-0}
# Wall-clock guard against a hung run. make ci shares the cores between targets, so a run can take twice its
# time alone, and the longest run (host_at_max_excess, 132,712 cycles) passed 900 s in a two-core run.
TEST_TIMEOUT=${TEST_TIMEOUT:-1800}

# The compiler cache, where installed, serves the C++ compiles of the generated makefiles. It hashes
# the flags and the full text of every source and header, so an entry of older sources is never used.
if [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
fi

mkdir -p "$BUILD_DIR"

# The harness does not write the coverage file, so a module bound into the testbench does it from its final block.
if [ "$COVERAGE" = 1 ]; then
  cat > "$BUILD_DIR/ia_coverage_save.sv" <<'EOF'
// verilator coverage_off
module ia_coverage_save;
  import "DPI-C" context function void ia_coverage_save();
  final ia_coverage_save();
endmodule
bind tb_top ia_coverage_save u_coverage_save ();
EOF
  cat > "$BUILD_DIR/ia_coverage_save.cpp" <<'EOF'
#include "verilated.h"
#include "verilated_cov.h"
extern "C" void ia_coverage_save() { Verilated::threadContextp()->coveragep()->write(); }
EOF
fi

build() {
  local name=$1 sets=$2 pa=$3
  local out=$BUILD_DIR/$name
  local extra=()
  # The simulator compiles the model itself, so this level reaches only the harness, which took 1.5 to 3.5% of
  # the run time of four long tests. At -O2 or -O3 their runs were no faster beyond the noise, and each cold
  # build took 47 to 57 s more processor time.
  local optimize=${TB_OPTIMIZE:--O1}
  local make_flags=()
  if [ "$COVERAGE" = 1 ]; then
    # Inlined, every instance of the SECDED encoder carries its own points, which gave 200 MB of
    # constructor code, so modules stay separate and points are counted per module.
    extra+=(--coverage-line --coverage-user -fno-inline "$BUILD_DIR/ia_coverage_save.sv" "$BUILD_DIR/ia_coverage_save.cpp")
    # Verilator joins its 520 output files into one compile unit per job, and the first unit took
    # 35 MB. Compiled one by one, each file paid the compiler's start and the load of a 110 MB
    # precompiled header, over a quarter of the compile, so they are joined into 32 units of each
    # kind, of a few MB each. The construction code runs once, so it is compiled without optimisation.
    extra+=(--output-groups 32)
    make_flags+=(OPT_FAST=-O1 OPT_SLOW=-O0)
    # The runtime library sets up and writes every point, which at its default of -Os took 13 of the 14 s
    # of a short test, so it is compiled at -O2, which took the test to 9 s.
    make_flags+=(OPT_GLOBAL=-O2)
    optimize=
  fi
  # Verilator keeps its model in memory while --build compiles (4.8 GB for the coverage build), so it only
  # writes the C++ and make compiles it once Verilator has exited.
  local steps=(--build)
  if [ "$(basename "${SIM_VERILATE%% *}")" = verilator ]; then
    steps=()
  elif [ ${#make_flags[@]} -gt 0 ]; then
    extra+=(-MAKEFLAGS "${make_flags[*]}")
  fi
  local lists=(-f "$RTL_LIST")
  if [ -f "$RTL_ROOT/rtl/macros/macros.f" ]; then
    lists+=(-f "$RTL_ROOT/rtl/macros/macros.f")
  fi
  mkdir -p "$out"
  # file lists name their files from the repository root
  local env=$ROOT/dv/env
  # every file of the test folder registers its own tests
  local tests=("$env"/tests/*.cpp)
  if [ ! -f "${tests[0]}" ]; then
    echo "build $name failed, no test files in $env/tests"
    return 1
  fi
  (cd "$RTL_ROOT" && $SIM_VERILATE --cc --exe "${steps[@]}" -j "$JOBS" --Mdir "$out" -o tb_top \
    --top-module tb_top -GSetsPerSlice="$sets" -GPaWidth="$pa" \
    --assert --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
    -CFLAGS "$optimize -std=c++17 -DIA_SETS_PER_SLICE=$sets -DIA_PA_WIDTH=$pa -I$ROOT/dv/env -I$ROOT/sw" \
    -Irtl/common "${extra[@]}" "${lists[@]}" "$ROOT/dv/top/tb_top.sv" \
    "$env/ia_main.cpp" "$env/ia_tb.cpp" "$env/ia_golden.cpp" "$env/ia_axi_client.cpp" \
    "$env/ia_mem_model.cpp" "$env/ia_host_model.cpp" "$env/ia_traffic.cpp" "$env/ia_test_util.cpp" "$env/ia_part_model.cpp" \
    "${tests[@]}" &&
    if [ ${#steps[@]} -eq 0 ]; then make -C "$out" -f Vtb_top.mk -j "$JOBS" "${make_flags[@]}"; fi) \
    > "$out/build.log" 2>&1
  local rc=$?
  if [ $rc -ne 0 ]; then
    echo "build $name failed, see $out/build.log"
    tail -20 "$out/build.log"
  fi
  return $rc
}

run_one() {
  local build=$1 test=$2 seed=$3
  local log=$BUILD_DIR/logs/$build.$test.$seed.log
  local bin=$BUILD_DIR/$build/tb_top
  local start=$SECONDS
  if [ "$RESUME" = 1 ] && [ -f "$BUILD_DIR/logs/$build.$test.$seed.seconds" ] && grep -q '^TEST ' "$log" 2>/dev/null &&
    { [ "$COVERAGE" != 1 ] || [ -s "$BUILD_DIR/logs/$build.$test.$seed.dat" ]; }; then
    return
  fi
  if [ ! -x "$bin" ]; then
    echo "TEST $test seed $seed build $build: FAIL no binary" > "$log"
    return
  fi
  (cd "$BUILD_DIR/logs" && timeout "$TEST_TIMEOUT" "$bin" +test="$test" +seed="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" +case_dir="$ROOT/dv/tests/cases" \
    +verilator+coverage+file+"$BUILD_DIR/logs/$build.$test.$seed.dat") > "$log" 2>&1
  local rc=$?
  echo $rc > "$BUILD_DIR/logs/$build.$test.$seed.rc"
  if [ $rc -ne 0 ] && ! grep -q '^TEST .*: FAIL' "$log"; then
    echo "TEST $test seed $seed build $build: FAIL exit code $rc" >> "$log"
  fi
  if [ $rc -eq 0 ] && ! grep -q '^TEST .*: PASS' "$log"; then
    echo "TEST $test seed $seed build $build: FAIL no summary line" >> "$log"
  fi
  echo $((SECONDS - start)) > "$BUILD_DIR/logs/$build.$test.$seed.seconds"
}
export -f run_one
export BUILD_DIR TEST_TIMEOUT ROOT RESUME COVERAGE

timed() {
  local what=$1 start=$SECONDS
  shift
  "$@"
  local rc=$?
  echo "time: $what took $((SECONDS - start)) s wall"
  return $rc
}

status=0
if [ "$STAGE" = build ] || [ "$STAGE" = all ]; then
  need_full=0
  grep -qE '^full ' "$TESTS" && need_full=1
  timed "build reduced" build reduced 256 37 || status=1
  if [ $need_full = 1 ]; then
    timed "build full" build full 2048 40 || status=1
  fi
fi

# KNOWN ISSUES
# A failing run is a known issue only when the harness ended it by itself (exit code 1 after its closing TEST line),
# printed every error it counted, and each error line is waived by a row for that run. The RTL's assertions, the
# watchdogs and any message of the simulator are never waived.
known_rows='
function parse_row(line,    rest, c, i, n, pattern) {
  if (!match(line, /^[^ \t]+[ \t]+[^ \t]+[ \t]+/)) return 0
  row_build = line
  sub(/[ \t].*/, "", row_build)
  row_name = substr(line, 1, RLENGTH)
  sub(/^[^ \t]+[ \t]+/, "", row_name)
  sub(/[ \t]+$/, "", row_name)
  rest = substr(line, RLENGTH + 1)
  c = substr(rest, 1, 1)
  if (c == "\"") {
    i = index(substr(rest, 2), "\"")
    if (i < 2) return 0
    row_kind = "text"
    row_pattern = substr(rest, 2, i - 1)
    rest = substr(rest, i + 2)
  } else if (c == "/") {
    pattern = ""
    n = length(rest)
    for (i = 2; i <= n; i++) {
      c = substr(rest, i, 1)
      if (c == "\\" && substr(rest, i + 1, 1) == "/") {
        pattern = pattern "/"
        i++
      } else if (c == "\\") {
        pattern = pattern c substr(rest, i + 1, 1)
        i++
      } else if (c == "/") {
        break
      } else {
        pattern = pattern c
      }
    }
    if (i > n || pattern == "") return 0
    row_kind = "regex"
    row_pattern = pattern
    rest = substr(rest, i + 1)
  } else {
    return 0
  }
  return rest ~ /^[ \t]+[^ \t]/
}
'

# Rows that do not parse fail the run, each as one failure.
check_known() {
  awk "$known_rows"'
    /^[ \t]*(#|$)/ { next }
    !parse_row($0) { print "known issues: line " FNR " does not parse: " $0 }' "$KNOWN"
}

# judge BUILD TEST SEED: prints pass, known or fail, then the notes that go under the TEST line
judge() {
  local build=$1 test=$2 seed=$3
  local log=$BUILD_DIR/logs/$build.$test.$seed.log
  local rc
  rc=$(cat "$BUILD_DIR/logs/$build.$test.$seed.rc" 2>/dev/null)
  [ -f "$log" ] || log=/dev/null
  awk -v build="$build" -v test="$test" -v seed="$seed" -v rc="$rc" "$known_rows"'
    FNR == NR {
      if ($0 ~ /^[ \t]*(#|$)/ || !parse_row($0)) next
      if (row_build != build || (row_name != test && row_name != test ":" seed)) next
      rows++
      kind[rows] = row_kind
      pattern[rows] = row_pattern
      label[rows] = build " " row_name " (known_issues.list line " FNR ")"
      next
    }
    /^TEST / { summary = $0 }
    /^ERROR @[0-9]+: / {
      errors++
      line[errors] = $0
      message[errors] = $0
      sub(/^ERROR @[0-9]+: /, "", message[errors])
      next
    }
    /%Error|%Fatal|Assertion failed|^(ERROR|FATAL): / { if (!simulator++) simulator_line = $0 }
    END {
      if (summary ~ /: PASS( |$)/) {
        print "pass"
        for (r = 1; r <= rows; r++) print "  note: " label[r] " is listed as a known issue but the run passes"
        exit
      }
      if (rows == 0) {
        print "fail"
        exit
      }

      # the run ended by itself and printed every error it counted
      split(summary, word, " ")
      if (rc == "") {
        why = "no exit code was recorded"
      } else if (rc != 1) {
        why = "exit code " rc
      } else if (summary !~ /^TEST [^ ]+ seed [0-9]+ build [0-9]+\/[0-9]+: FAIL cycles [0-9]+ errors [0-9]+/ ||
                 word[2] != test || word[4] != seed) {
        why = "no closing TEST line of the harness"
      } else if (word[11] + 0 != errors) {
        why = word[11] " errors counted, " errors + 0 " printed"
      } else if (errors == 0) {
        why = "no error line"
      } else if (simulator) {
        why = "the simulator reported " simulator_line
      }

      # every error line waived by a row
      for (e = 1; e <= errors; e++) {
        waived = 0
        if (message[e] !~ /^(RTL |cycle watchdog|watchdog:|drain:|run stopped by)/) {
          for (r = 1; r <= rows; r++) {
            if ((kind[r] == "text" && message[e] == pattern[r]) || (kind[r] == "regex" && message[e] ~ pattern[r])) {
              hits[r]++
              waived = 1
            }
          }
        }
        if (!waived) unwaived[++open] = line[e]
      }
      verdict = (why == "" && open == 0) ? "known" : "fail"
      print verdict
      for (r = 1; r <= rows; r++) print "  known issue " label[r] ": waives " hits[r] + 0 " of " errors + 0 " error lines"
      if (why != "") print "  not waived: " why
      for (e = 1; e <= open && e <= 5; e++) print "  not waived: " unwaived[e]
      if (open > 5) print "  not waived: " open - 5 " more error lines"
    }' "$KNOWN" "$log" 2>&1
}

# RUN ORDER
# The runs start longest first, by the simulated cycles of an earlier run in run_cycles.tsv, so that the last
# runs to end are short ones. A row without a count there may be long and starts ahead of them all.
run_order() {
  awk -v counts="$ROOT/dv/top/run_cycles.tsv" '
    BEGIN { while ((getline row < counts) > 0) if (row !~ /^#/) { split(row, f, "\t"); cycles[f[1] " " f[2] " " f[3]] = f[4] } }
    /^[ \t]*(#|$)/ { next }
    { split($0, f, " "); key = f[1] " " f[2] " " f[3]; print ((key in cycles) ? cycles[key] : 1e12) "\t" NR "\t" key }' "$TESTS" |
    sort -t$'\t' -k1,1gr -k2,2n | cut -f3
}

if [ "$STAGE" = run ] || [ "$STAGE" = all ]; then
  mkdir -p "$BUILD_DIR/logs"
  if [ "$RESUME" != 1 ]; then
    rm -f "$BUILD_DIR"/logs/*.log "$BUILD_DIR"/logs/*.dat "$BUILD_DIR"/logs/*.seconds "$BUILD_DIR"/logs/*.rc
  fi
  run_start=$SECONDS
  run_order | xargs -P "$JOBS" -L 1 bash -c 'run_one "$0" "$1" "$2"'
  echo "time: $(grep -cvE '^\s*(#|$)' "$TESTS") runs took $((SECONDS - run_start)) s wall"
  # cycles and seconds of each run, the first four columns in the form of run_cycles.tsv
  grep -vE '^\s*(#|$)' "$TESTS" | while read -r build test seed; do
    cycles=$(sed -n 's/^TEST .*: \(PASS\|FAIL\) cycles \([0-9]*\).*/\2/p' "$BUILD_DIR/logs/$build.$test.$seed.log" 2>/dev/null | tail -1)
    seconds=$(cat "$BUILD_DIR/logs/$build.$test.$seed.seconds" 2>/dev/null)
    printf '%s\t%s\t%s\t%s\t%s\n' "$build" "$test" "$seed" "${cycles:-}" "${seconds:-}"
  done > "$BUILD_DIR/run_cycles.tsv"

  passed=0
  failed=0
  known=0
  while read -r row; do
    echo "$row"
    failed=$((failed + 1))
  done < <(check_known)
  while read -r build test seed; do
    log=$BUILD_DIR/logs/$build.$test.$seed.log
    line=$(grep -E '^TEST ' "$log" 2>/dev/null | tail -1)
    [ -z "$line" ] && line="TEST $test seed $seed build $build: FAIL no result"
    grep -E '^(hit_latency|throughput|reset_mid|mem_err):|^MEASURED ' "$log" 2>/dev/null
    verdict=$(judge "$build" "$test" "$seed")
    notes=$(echo "$verdict" | sed 1d)
    case $(echo "$verdict" | head -1) in
      pass)
        passed=$((passed + 1))
        echo "$line"
        ;;
      known)
        known=$((known + 1))
        echo "$line (known issue)"
        ;;
      fail)
        failed=$((failed + 1))
        echo "$line"
        ;;
      *)
        failed=$((failed + 1))
        echo "$line"
        notes=$verdict
        ;;
    esac
    [ -n "$notes" ] && echo "$notes"
  done < <(grep -vE '^\s*(#|$)' "$TESTS")
  # cover points are collected, not gating
  points=$ROOT/dv/top/cover_points.list
  cat "$BUILD_DIR"/logs/*.log 2>/dev/null | awk '$1 == "cover" { n[$3] += $4 } END { for (k in n) print k, n[k] }' \
    | sort > "$BUILD_DIR/cover.txt"
  total=0
  hit=0
  missed=""
  while read -r point; do
    total=$((total + 1))
    if grep -qE "^$point [1-9]" "$BUILD_DIR/cover.txt"; then
      hit=$((hit + 1))
    else
      missed="$missed $point"
    fi
  done < <(grep -vE '^\s*(#|$)' "$points")
  echo "cover points hit: $hit of $total"
  [ -n "$missed" ] && echo "cover points not hit:$missed"
  echo "known issues failing: $known"
  echo "$passed passed, $failed failed"
  [ $failed -eq 0 ] || status=1
fi
exit $status
