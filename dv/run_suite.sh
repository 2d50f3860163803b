#!/usr/bin/env bash
# Runs the tests named in a suite file and prints one line per test and a total.
# Suite lines: NAME STATUS COMMAND...   (STATUS is "gate" or "known"; a known
# failure is listed in the README's known issues and does not fail the run).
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
  if bash -c "$command" >"$log" 2>&1; then
    result=pass
  else
    result=fail
  fi
  # A test that ends without its own pass line did not finish.
  if [[ $result == pass ]] && ! grep -q "TEST PASSED" "$log"; then
    result=fail
    echo "no TEST PASSED line in $log" >>"$log"
  fi
  echo "$result $(( $(date +%s) - start ))" >"$logdir/$name.result"
}

# RUN
names=()
statuses=()
while read -r name status command; do
  [[ -z "$name" || "$name" == \#* ]] && continue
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
for i in "${!names[@]}"; do
  name=${names[i]}
  status=${statuses[i]}
  log=$logdir/$name.log
  result=fail
  seconds=0
  [[ -f $logdir/$name.result ]] && read -r result seconds <"$logdir/$name.result"
  grep -h "^MEASURED" "$log" 2>/dev/null || true
  if [[ $result == pass ]]; then
    passed=$((passed + 1))
    [[ $status == known ]] && echo "note: $name is listed as a known failure but passed"
    printf '%-32s pass  %4ds\n' "$name" "$seconds"
  elif [[ $status == known ]]; then
    known_failed=$((known_failed + 1))
    printf '%-32s known failure  %4ds  (%s)\n' "$name" "$seconds" "$log"
  else
    failed=$((failed + 1))
    printf '%-32s FAIL  %4ds  (%s)\n' "$name" "$seconds" "$log"
    tail -n 20 "$log" 2>/dev/null | sed 's/^/    /'
  fi
done

echo "unit tests: known failures $known_failed, passed $passed, failed $failed"
[[ $failed -eq 0 ]]
