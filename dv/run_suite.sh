#!/usr/bin/env bash
# Runs the tests named in a suite file and prints one line per test and a total.
# Suite lines: NAME STATUS COMMAND...   (STATUS is "gate" or "known"; a known
# failure is listed in the README's known issues and does not fail the run).
set -u
suite=$1
logdir=$2
mkdir -p "$logdir"

passed=0
failed=0
known_failed=0
failed_names=()

while read -r name status command; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  log="$logdir/$name.log"
  start=$(date +%s)
  if bash -c "$command" >"$log" 2>&1; then
    result=pass
  else
    result=fail
  fi
  seconds=$(( $(date +%s) - start ))
  # A test that ends without its own pass line did not finish.
  if [[ $result == pass ]] && ! grep -q "TEST PASSED" "$log"; then
    result=fail
    echo "no TEST PASSED line in $log" >>"$log"
  fi
  grep -h "^MEASURED" "$log" || true
  if [[ $result == pass ]]; then
    passed=$((passed + 1))
    [[ $status == known ]] && echo "note: $name is listed as a known failure but passed"
    printf '%-32s pass  %4ds\n' "$name" "$seconds"
  elif [[ $status == known ]]; then
    known_failed=$((known_failed + 1))
    printf '%-32s known failure  %4ds  (%s)\n' "$name" "$seconds" "$log"
  else
    failed=$((failed + 1))
    failed_names+=("$name")
    printf '%-32s FAIL  %4ds  (%s)\n' "$name" "$seconds" "$log"
    tail -n 20 "$log" | sed 's/^/    /'
  fi
done <"$suite"

echo "unit tests: known failures $known_failed, passed $passed, failed $failed"
[[ $failed -eq 0 ]]
