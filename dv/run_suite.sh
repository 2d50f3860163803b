#!/usr/bin/env bash
# Runs the tests named in a suite file and prints one line per test and a total.
# Suite lines: NAME STATUS COMMAND...   (STATUS is "gate" or "known"; a known
# failure is listed in the README's known issues and does not fail the run).
# A known test waives only the errors named by its waive lines:
#   waive NAME "text" reason     (the whole message of an ERROR line, after its file:line)
#   waive NAME /regex/ reason    (an extended regular expression searched in it, \/ for a slash)
# Its failure is known only when the simulator exited with 1 after the test's
# closing "TEST FAILED" line, that line counts exactly the ERROR lines printed
# before it, and each of them is waived. RTL assertions and FATAL lines never are.
set -u
suite=$1
logdir=$2
jobs=${JOBS:-$(nproc)}
mkdir -p "$logdir"

# ONE TEST
# Each test writes its log and a result file of its own, so tests can run side by side.
run_test() {
  local name=$1 command=$2 log=$logdir/$1.log start result
  start=$(date +%s)
  bash -c "$command" >"$log" 2>&1
  local rc=$?
  if [[ $rc -eq 0 ]]; then
    result=pass
  else
    result=fail
  fi
  # A test that ends without its own pass line did not finish.
  if [[ $result == pass ]] && ! grep -q "TEST PASSED" "$log"; then
    result=fail
    echo "no TEST PASSED line in $log" >>"$log"
  fi
  echo "$result $(( $(date +%s) - start )) $rc" >"$logdir/$name.result"
}

# WAIVE LINES
waive_rows='
function parse_row(line,    rest, c, i, n, pattern) {
  if (!match(line, /^waive[ \t]+[^ \t]+[ \t]+/)) return 0
  row_name = substr(line, 1, RLENGTH)
  sub(/^waive[ \t]+/, "", row_name)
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

# judge NAME RC: prints known or fail for a failed known test, then its notes
judge() {
  local name=$1 rc=$2 log=$logdir/$1.log
  [[ -f $log ]] || log=/dev/null
  awk -v name="$name" -v rc="$rc" "$waive_rows"'
    FNR == NR {
      if ($1 != "waive" || !parse_row($0) || row_name != name) next
      rows++
      kind[rows] = row_kind
      pattern[rows] = row_pattern
      label[rows] = "line " FNR
      next
    }
    /^FATAL: / { if (!fatal++) fatal_line = $0 }
    /^ERROR: / {
      text = $0
      sub(/^ERROR: [^ :]+:[0-9]+: /, "", text)
      if (text ~ /TEST FAILED/) {
        closing = text
        next
      }
      errors++
      line[errors] = $0
      message[errors] = text
      next
    }
    /TEST FAILED/ { closing = $0 }
    END {
      counted = ""
      if (match(closing, /[0-9]+ errors/)) counted = substr(closing, RSTART, RLENGTH) + 0
      if (rc != 1) {
        why = "exit code " (rc == "" ? "not recorded" : rc)
      } else if (fatal) {
        why = fatal_line
      } else if (closing == "") {
        why = "no TEST FAILED line"
      } else if (counted == "") {
        why = "the TEST FAILED line gives no error count"
      } else if (counted != errors) {
        why = counted " errors counted, " errors + 0 " printed"
      } else if (errors == 0) {
        why = "no ERROR line"
      }
      for (e = 1; e <= errors; e++) {
        waived = 0
        if (message[e] !~ /: assertion .* failed$|: .* is unknown$|: handshake .* dropped or changed$|ProcAssertFail/) {
          for (r = 1; r <= rows; r++) {
            if ((kind[r] == "text" && message[e] == pattern[r]) || (kind[r] == "regex" && message[e] ~ pattern[r])) {
              hits[r]++
              waived = 1
            }
          }
        }
        if (!waived) unwaived[++open] = line[e]
      }
      if (rows == 0) why = "no waive line names this test"
      print (why == "" && open == 0) ? "known" : "fail"
      for (r = 1; r <= rows; r++) print "    waive " name " (" label[r] "): waives " hits[r] + 0 " of " errors + 0 " error lines"
      if (why != "") print "    not waived: " why
      for (e = 1; e <= open && e <= 5; e++) print "    not waived: " unwaived[e]
      if (open > 5) print "    not waived: " open - 5 " more error lines"
    }' "$suite" "$log" 2>&1
}

# Lines that do not parse fail the run, each as one failure.
check_suite() {
  awk "$waive_rows"'
    /^[ \t]*(#|$)/ { next }
    $1 == "waive" {
      if (!parse_row($0)) print "suite: line " FNR " does not parse: " $0
      else waived[row_name] = FNR
      next
    }
    $2 != "gate" && $2 != "known" { print "suite: line " FNR " has status " $2 ", not gate or known" }
    { status[$1] = $2 }
    END {
      for (name in waived) {
        if (status[name] != "known") print "suite: line " waived[name] " waives errors of " name ", which is not a known test"
      }
    }' "$suite"
}

# RUN
names=()
statuses=()
while read -r name status command; do
  [[ -z "$name" || "$name" == \#* || "$name" == waive ]] && continue
  names+=("$name")
  statuses+=("$status")
  rm -f "$logdir/$name.result"
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  run_test "$name" "$command" &
done <"$suite"
wait

# SUMMARY
# The lines come in suite order, whatever order the tests finished in.
passed=0
failed=0
known_failed=0
while read -r problem; do
  echo "$problem"
  failed=$((failed + 1))
done < <(check_suite)
for i in "${!names[@]}"; do
  name=${names[i]}
  status=${statuses[i]}
  log=$logdir/$name.log
  result=fail
  seconds=0
  rc=
  [[ -f $logdir/$name.result ]] && read -r result seconds rc <"$logdir/$name.result"
  grep -h "^MEASURED" "$log" 2>/dev/null || true
  if [[ $result == pass ]]; then
    passed=$((passed + 1))
    [[ $status == known ]] && echo "note: $name is listed as a known failure but passed"
    printf '%-32s pass  %4ds\n' "$name" "$seconds"
    continue
  fi
  verdict=
  [[ $status == known ]] && verdict=$(judge "$name" "$rc")
  if [[ $(echo "$verdict" | head -1) == known ]]; then
    known_failed=$((known_failed + 1))
    printf '%-32s known failure  %4ds  (%s)\n' "$name" "$seconds" "$log"
    echo "$verdict" | sed 1d
  else
    failed=$((failed + 1))
    printf '%-32s FAIL  %4ds  (%s)\n' "$name" "$seconds" "$log"
    [[ -n $verdict ]] && echo "$verdict" | sed 1d
    tail -n 20 "$log" 2>/dev/null | sed 's/^/    /'
  fi
done

echo "unit tests: known failures $known_failed, passed $passed, failed $failed"
[[ $failed -eq 0 ]]
