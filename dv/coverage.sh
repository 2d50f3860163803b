#!/usr/bin/env bash
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd)
verilate=${COVERAGE_VERILATE:-verilator}
list=${TESTS:-$root/dv/top/tests.list}
builds=${COVERAGE_BUILDS:-reduced}
exclusions=$root/dv/coverage_exclusions.tsv
selection=${COVERAGE_SELECT:-$root/dv/coverage_tests.tsv}
points=$root/dv/top/cover_points.list
units="rtl/fe rtl/slice rtl/cfg rtl/common rtl/top rtl/pkg"

# Targets of the requirements, in percent of the points left after exclusions
min_line=90
min_branch=90

fail() {
  echo "coverage: $*, so no figures"
  exit 1
}

for tool in ${verilate%% *} verilator_coverage awk; do
  command -v "$tool" >/dev/null || fail "$tool is not installed"
done
# COVERAGE_SELECT=none runs every test of the builds, as make coverage-select needs.
every_test=0
if [ "$selection" = none ]; then
  every_test=1
  selection=$out/no_selection.tsv
  : > "$selection"
fi
for file in "$list" "$exclusions" "$points"; do
  [ -s "$file" ] || fail "$file is missing or empty"
done
[ -f "$selection" ] || fail "$selection is missing"

# TEST SET
# The selection has a row for each test it has judged, marked run or skip with a reason. A test of the list
# without a row is newer than the selection and runs, so it counts until make coverage-select judges it. The
# list is copied so that the builds, the runs and the merge read the same tests.
tests=$out/tests.list
rm -f "$out/joined.list"
awk -F'\t' -v builds=" $builds " -v list="$list" -v joined="$out/joined.list" '
  FILENAME == ARGV[1] {
    if (/^#/ || /^[ \t]*$/) next
    if (NF != 5 || ($4 != "run" && $4 != "skip") || $5 == "") {
      print "coverage: selection line " FNR " needs build, test, seed, run or skip, and reason" > "/dev/stderr"; bad = 1; exit 1
    }
    choice[$1 " " $2 " " $3] = $4
    row[$1 " " $2 " " $3] = FNR
    next
  }
  /^[ \t]*(#|$)/ { next }
  {
    split($0, field, " ")
    key = field[1] " " field[2] " " field[3]
    listed[key] = 1
    if (!index(builds, " " field[1] " ")) next
    if (!(key in choice)) print key > joined
    else if (choice[key] == "skip") next
    print
  }
  END {
    if (bad) exit 1
    for (key in row) if (!(key in listed)) { print "coverage: selection line " row[key] " names " key ", which is not in " list > "/dev/stderr"; exit 1 }
  }' "$selection" "$list" > "$tests" || fail "the selection could not be applied"
[ -s "$tests" ] || fail "no test of the builds '$builds' in $list"
echo "coverage: $(wc -l < "$tests") tests of the builds '$builds' from $list," \
  "$(awk -F'\t' '$4 == "skip"' "$selection" | wc -l) left out by the selection"
if [ $every_test = 0 ] && [ -s "$out/joined.list" ]; then
  echo "coverage: $(wc -l < "$out/joined.list") tests have no row in the selection and run:" $(cut -d' ' -f2,3 --output-delimiter=: "$out/joined.list")
fi

# BUILD AND RUN
# Each phase reports its wall and processor time, which the CI time estimate is based on. The run's total is
# reworded on the console, so that the total of make test stays the closing count of make ci.
run_phase() {
  local phase=$1
  TIMEFORMAT="coverage: $phase took %0R s wall, %0U s user and %0S s system processor time"
  { time COVERAGE=1 STAGE=$phase RESUME=$resume SIM_VERILATE="$verilate" BUILD_DIR="$out/top" TESTS="$tests" \
      bash "$root/dv/top/run.sh" 2>&1 | tee "$out/$phase.out" |
      sed 's/^\([0-9]*\) passed, \([0-9]*\) failed$/tests under coverage: \1 passed and \2 failed/'; } 2>&1
}
# COVERAGE_STAGE=report reads the runs of the last call again, after a change to the exclusions.
# COVERAGE_STAGE=resume keeps the builds and the finished runs of the last call and runs only the rest.
stage=${COVERAGE_STAGE:-all}
case $stage in all|report|resume) ;; *) fail "COVERAGE_STAGE must be all, resume or report, not $stage" ;; esac
resume=0
[ "$stage" = resume ] && resume=1
start=$(date +%s)
if [ "$stage" = all ]; then
  run_phase build
  grep -q '^build .* failed' "$out/build.out" && fail "a build failed"
fi
if [ "$stage" != report ]; then
  run_phase run
fi
grep -qE '^[0-9]+ passed, [0-9]+ failed$' "$out/run.out" || fail "the test run did not close with its summary"
run_failed=$(sed -n 's/^[0-9]* passed, \([0-9]*\) failed$/\1/p' "$out/run.out" | tail -1)

# MERGE
dats=()
while read -r build test seed; do
  dat=$out/top/logs/$build.$test.$seed.dat
  [ -s "$dat" ] || fail "$build $test seed $seed wrote no coverage file"
  dats+=("$dat")
done < "$tests"
verilator_coverage --write "$out/merged.dat" "${dats[@]}" || fail "the merge failed"

# EXCLUSIONS
# Rows are file, lines and reason. The lines are a number, a range N-M, /regex/ for every source line that matches,
# or /first/../last/ for each block from a line matching first to the next line matching last. Every line a row
# names loses all its points. A row without a reason, or one that names no point, fails the run, so the
# list cannot go stale unnoticed when the RTL moves.
awk -F'\t' -v root="$root" '
  /^#/ || /^[ \t]*$/ { next }
  NF != 3 || $3 == "" { print "coverage: exclusion line " NR " needs file, line and reason" > "/dev/stderr"; bad = 1; exit 1 }
  {
    file = $1; where = $2; n = 0
    if ((getline probe < (root "/" file)) < 0) { print "coverage: exclusion line " NR " names a missing file " file > "/dev/stderr"; bad = 1; exit 1 }
    close(root "/" file)
    if (where ~ /^\/.*\/\.\.\/.*\/$/) {
      split(substr(where, 2, length(where) - 2), ends, "/\\.\\./")
      line = 0; inside = 0
      while ((getline text < (root "/" file)) > 0) {
        line++
        if (!inside && text ~ ends[1]) inside = 1
        if (inside) { print NR "\t" file "\t" line; n++; if (text ~ ends[2]) inside = 0 }
      }
      close(root "/" file)
    } else if (where ~ /^\/.*\/$/) {
      pattern = substr(where, 2, length(where) - 2)
      line = 0
      while ((getline text < (root "/" file)) > 0) { line++; if (text ~ pattern) { print NR "\t" file "\t" line; n++ } }
      close(root "/" file)
    } else if (where ~ /^[0-9]+(-[0-9]+)?$/) {
      split(where, range, "-")
      last = range[2] == "" ? range[1] : range[2]
      for (line = range[1]; line <= last; line++) { print NR "\t" file "\t" line; n++ }
    } else { print "coverage: exclusion line " NR " has an unparsed line field " where > "/dev/stderr"; bad = 1; exit 1 }
    if (n == 0) { print "coverage: exclusion line " NR " (" file " " where ") matches no source line" > "/dev/stderr"; bad = 1; exit 1 }
  }
  END { if (bad) exit 1 }' "$exclusions" > "$out/excluded_lines.tsv" || fail "the exclusion list could not be applied"

# REPORT
# Only the design counts, so the testbench points are left out of the report and the annotation. A point is
# identified by its source position and kind, so parameter variants of a module and the two builds share it,
# and it is hit when any of them hit it.
: > "$out/uncovered.txt"
: > "$out/excluded.txt"
awk -v units="$units" -v uncovered="$out/uncovered.txt" -v excluded="$out/excluded.txt" -v design="$out/rtl.dat" \
    -v min_line="$min_line" -v min_branch="$min_branch" '
  FILENAME == ARGV[1] { rows[$2 SUBSEP $3] = $1; row_used[$1] = 0; row_text[$1] = $2 " " $3; next }
  FNR == 1 && /^# SystemC::Coverage-3$/ { print > design; next }
  !/^C \047.*\047 [0-9]+$/ { print "coverage: unparsed line " FNR > "/dev/stderr"; bad = 1; exit 1 }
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
    if (point["f"] == "" || point["l"] == "" || point["t"] == "") { print "coverage: point without file, line or type at line " FNR > "/dev/stderr"; bad = 1; exit 1 }
    if (point["f"] !~ /^rtl\//) next
    print > design
    if (point["t"] != "line" && point["t"] != "branch" && point["t"] != "user") { print "coverage: unexpected point type " point["t"] > "/dev/stderr"; bad = 1; exit 1 }
    id = point["f"] SUBSEP point["l"] SUBSEP point["n"] SUBSEP point["t"] SUBSEP point["o"]
    if (!(id in hits)) {
      split(point["f"], parts, "/")
      unit_of[id] = parts[1] "/" parts[2]
      hits[id] = 0
      where = point["f"] SUBSEP point["l"]
      if (where in rows) { excluded_by[id] = rows[where]; row_used[rows[where]] = 1 }
    }
    hits[id] += count
  }
  END {
    if (bad) exit 1
    for (r in row_used) if (!row_used[r]) { print "coverage: exclusion line " r " (" row_text[r] ") names no coverage point" > "/dev/stderr"; exit 1 }
    for (id in hits) {
      split(id, p, SUBSEP)
      u = unit_of[id]
      seen[u] = 1
      if (id in excluded_by) {
        dropped[p[4]]++
        printf "%s:%d %s %s %s (exclusion line %d)\n", p[1], p[2], p[4], p[5], (hits[id] > 0 ? "hit" : "not hit"), excluded_by[id] > excluded
        continue
      }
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
      if (!(u in seen) && u != "rtl (all)") continue
      if (total[u, "line"] == 0 && total[u, "branch"] == 0) { print "coverage: no line or branch points in " u > "/dev/stderr"; exit 1 }
      printf "%-12s", u
      for (k = 1; k <= 3; k++) {
        t = k == 1 ? "line" : k == 2 ? "branch" : "user"
        if (total[u, t] == 0) printf " %22s", "none"
        else printf " %6d / %6d %5.1f%%", hit[u, t], total[u, t], 100 * hit[u, t] / total[u, t]
      }
      printf "\n"
    }
    printf "excluded points: %d line, %d branch, %d cover properties\n", dropped["line"], dropped["branch"], dropped["user"]
    line_pct = 100 * hit["rtl (all)", "line"] / total["rtl (all)", "line"]
    branch_pct = 100 * hit["rtl (all)", "branch"] / total["rtl (all)", "branch"]
    printf "result %.1f %.1f\n", line_pct, branch_pct
  }' "$out/excluded_lines.tsv" "$out/merged.dat" > "$out/report.txt" || fail "the report could not be made"
read -r _ line_pct branch_pct < <(grep '^result ' "$out/report.txt")
sed -i '/^result /d' "$out/report.txt"
rm -rf "$out/annotated"
(cd "$root" && verilator_coverage --annotate "$out/annotated" --annotate-all --annotate-points "$out/rtl.dat") \
  > "$out/annotate.log" 2>&1 || fail "the annotation failed"
sort -t: -k1,1 -k2,2n -o "$out/uncovered.txt" "$out/uncovered.txt"
sort -t: -k1,1 -k2,2n -o "$out/excluded.txt" "$out/excluded.txt"
cat "$out/report.txt"
echo "exclusion rows: $(grep -cvE '^(#|\s*$)' "$exclusions") in dv/coverage_exclusions.tsv"

# The tool counts each parameter variant of a module apart, so its totals are larger and are shown as a cross-check.
summary=$(grep -E '^ *(line|branch|user) *:' "$out/annotate.log")
[ "$(echo "$summary" | wc -l)" -eq 3 ] || fail "the annotation summary is missing"
echo "per module variant, as verilator_coverage counts, before exclusions:"
echo "$summary"
echo "annotated sources in $out/annotated, points not hit in $out/uncovered.txt, excluded points in $out/excluded.txt"

# COVER POINTS OF THE TEST PLAN
[ -s "$out/top/cover.txt" ] || fail "the run wrote no cover point counts"
missed=$(grep -vE '^\s*(#|$)' "$points" | while read -r name; do
  awk -v name="$name" '$1 == name && $2 > 0 { found = 1 } END { exit !found }' "$out/top/cover.txt" || echo "$name"
done)
planned=$(grep -cvE '^\s*(#|$)' "$points")
echo "test plan cover points hit: $((planned - $(echo -n "$missed" | grep -c .))) of $planned"
echo "coverage run took $(( ($(date +%s) - start) / 60 )) min"

# VERDICT
status=0
if [ "$run_failed" -ne 0 ]; then
  echo "coverage: $run_failed tests failed (see $out/run.out)"
  status=1
fi
if awk -v a="$line_pct" -v b="$min_line" 'BEGIN { exit !(a < b) }'; then
  echo "coverage: lines at $line_pct% are below $min_line%"
  status=1
fi
if awk -v a="$branch_pct" -v b="$min_branch" 'BEGIN { exit !(a < b) }'; then
  echo "coverage: branches at $branch_pct% are below $min_branch%"
  status=1
fi
if [ -n "$missed" ]; then
  echo "coverage: test plan cover points not hit:" $missed
  status=1
fi
[ $status -eq 0 ] && echo "coverage: passed with $line_pct% of lines and $branch_pct% of branches"
exit $status
