#!/usr/bin/env bash
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd)
verilate=${COVERAGE_VERILATE:-verilator}
list=${TESTS:-$root/dv/top/tests.list}
units="rtl/fe rtl/slice rtl/cfg rtl/common rtl/top"

fail() {
  echo "coverage: $*, so no figures"
  exit 1
}

for tool in ${verilate%% *} verilator_coverage; do
  command -v "$tool" >/dev/null || fail "$tool is not installed"
done

# RUN
# The list is copied so that the builds, the runs and the merge read the same tests.
start=$(date +%s)
tests=$out/tests.list
cp "$list" "$tests" || fail "the test list $list is missing"
COVERAGE=1 SIM_VERILATE="$verilate" BUILD_DIR="$out/top" TESTS="$tests" bash "$root/dv/top/run.sh" | tee "$out/top.out"
run_status=${PIPESTATUS[0]}
grep -q '^build .* failed' "$out/top.out" && fail "a build failed"

# MERGE
dats=()
while read -r build test seed; do
  dat=$out/top/logs/$build.$test.$seed.dat
  [ -s "$dat" ] || fail "$build $test seed $seed wrote no coverage file"
  dats+=("$dat")
done < <(grep -vE '^\s*(#|$)' "$tests")
verilator_coverage --write "$out/merged.dat" "${dats[@]}" || fail "the merge failed"

# REPORT
# Only the design counts, so the testbench points are left out of the report and the annotation. A point is
# identified by its source position and kind, so parameter variants of a module and the two builds share it,
# and it is hit when any of them hit it.
: > "$out/uncovered.txt"
awk -v units="$units" -v uncovered="$out/uncovered.txt" -v design="$out/rtl.dat" '
  NR == 1 && /^# SystemC::Coverage-3$/ { print > design; next }
  !/^C \047.*\047 [0-9]+$/ { print "coverage: unparsed line " NR > "/dev/stderr"; bad = 1; exit 1 }
  {
    count = $NF
    key = $0
    sub(/^C \047\001/, "", key)
    sub(/\047 [0-9]+$/, "", key)
    n = split(key, fields, "\001")
    delete point
    for (i = 1; i <= n; i++) {
      split(fields[i], pair, "\002")
      point[pair[1]] = pair[2]
    }
    if (point["f"] == "" || point["l"] == "" || point["t"] == "") { print "coverage: point without file, line or type at line " NR > "/dev/stderr"; bad = 1; exit 1 }
    if (point["f"] !~ /^rtl\//) next
    print > design
    if (point["t"] != "line" && point["t"] != "branch" && point["t"] != "user") { print "coverage: unexpected point type " point["t"] > "/dev/stderr"; bad = 1; exit 1 }
    id = point["f"] SUBSEP point["l"] SUBSEP point["n"] SUBSEP point["t"] SUBSEP point["o"]
    if (!(id in hits)) {
      split(point["f"], parts, "/")
      unit_of[id] = parts[1] "/" parts[2]
      hits[id] = 0
    }
    hits[id] += count
  }
  END {
    if (bad) exit 1
    for (id in hits) {
      split(id, p, SUBSEP)
      u = unit_of[id]
      seen[u] = 1
      total[u, p[4]]++
      total["rtl (all)", p[4]]++
      if (hits[id] > 0) { hit[u, p[4]]++; hit["rtl (all)", p[4]]++ }
      else printf "%s:%d %s %s\n", p[1], p[2], p[4], p[5] > uncovered
    }
    nunits = split(units, list, " ")
    for (u in seen) {
      known = 0
      for (i = 1; i <= nunits; i++) if (list[i] == u) known = 1
      if (!known) list[++nunits] = u
    }
    list[++nunits] = "rtl (all)"
    printf "%-12s %22s %22s %22s\n", "unit", "line points", "branch points", "cover properties"
    for (i = 1; i <= nunits; i++) {
      u = list[i]
      if (total[u, "line"] == 0 || total[u, "branch"] == 0) { print "coverage: no line or branch points in " u > "/dev/stderr"; exit 1 }
      printf "%-12s", u
      for (k = 1; k <= 3; k++) {
        t = k == 1 ? "line" : k == 2 ? "branch" : "user"
        if (total[u, t] == 0) printf " %22s", "none"
        else printf " %6d / %6d %5.1f%%", hit[u, t], total[u, t], 100 * hit[u, t] / total[u, t]
      }
      printf "\n"
    }
  }' "$out/merged.dat" > "$out/report.txt" || fail "the report could not be made"
rm -rf "$out/annotated"
(cd "$root" && verilator_coverage --annotate "$out/annotated" --annotate-all --annotate-points "$out/rtl.dat") \
  > "$out/annotate.log" 2>&1 || fail "the annotation failed"
sort -t: -k1,1 -k2,2n -o "$out/uncovered.txt" "$out/uncovered.txt"
cat "$out/report.txt"

# The tool counts each parameter variant of a module apart, so its totals are larger and are shown as a cross-check.
summary=$(grep -E '^ *(line|branch|user) *:' "$out/annotate.log")
[ "$(echo "$summary" | wc -l)" -eq 3 ] || fail "the annotation summary is missing"
echo "per module variant, as verilator_coverage counts:"
echo "$summary"
echo "annotated sources in $out/annotated, points not hit in $out/uncovered.txt"
echo "coverage run took $(( ($(date +%s) - start) / 60 )) min"
if [ "$run_status" -ne 0 ]; then
  echo "coverage: some tests failed (see $out/top.out), the figures include their runs up to the failure"
  exit 1
fi
