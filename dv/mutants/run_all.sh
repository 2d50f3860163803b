#!/usr/bin/env bash
# Applies each mutant of the table to its own copy of the tree and runs its catching test.
#   run_all.sh SCRATCH_DIR [ID...]
# SIM_RUN and the other variables the suite commands use come from the Makefile.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
scratch=${1:?scratch folder}
shift
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
proved=$root/dv/mutants/proved.tsv
known=$root/dv/mutants/known_survivors.tsv
suite=$root/dv/suite.txt
time_limit=${MUTANT_TIME_LIMIT:-600}
wanted=" $* "

mkdir -p "$scratch"
killed=0
survived=0
waived=0
proved_equal=0
known_survived=0
not_built=0
gone=0
undecided=0

suite_command() {
  awk -v name="$1" '$1 == name { $1 = ""; $2 = ""; sub(/^  */, ""); print; exit }' "$suite"
}

trim() {
  local text=$1
  text=${text#"${text%%[! ]*}"}
  printf '%s' "${text%"${text##*[! ]}"}"
}

while IFS=$'\t' read -r id unit class file line old new test; do
  [[ $id == id ]] && continue
  [[ $wanted != "  " && $wanted != *" $id "* ]] && continue
  copy=$scratch/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar -cf - rtl dv sw) | tar -C "$copy" -xf -

  # A line that moved is found again by its text; a line that is gone or
  # now appears twice leaves the row undecided until the table is revised.
  current=$(trim "$(sed -n "${line}p" "$copy/$file")")
  if [[ $current != "$old" ]]; then
    matches=$(awk -v want="$old" '{ t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t)
                                    if (t == want) print NR }' "$copy/$file")
    if [[ $(wc -w <<<"$matches") -ne 1 ]]; then
      echo "$id line-gone  $file:$line"
      gone=$((gone + 1))
      continue
    fi
    line=$matches
  fi
  indent=$(sed -n "${line}p" "$copy/$file" | sed 's/[^ ].*//')
  LINE_TEXT="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["LINE_TEXT"]; next } { print }' \
    "$copy/$file" >"$copy/$file.mutant" && mv "$copy/$file.mutant" "$copy/$file"

  # A test named top.NAME.SEED is a top-level test of the reduced build.
  if [[ $test == top.* ]]; then
    IFS=. read -r _ top_test top_seed <<<"$test"
    printf '# build test seed\nreduced %s %s\n' "$top_test" "$top_seed" >"$copy/mutant.list"
    # The harness's own verdict decides; a build failure or a run that the
    # wall clock ended is reported in the compiler's error form, not as a kill.
    command="BUILD_DIR=\$PWD/build/top TESTS=mutant.list TEST_TIMEOUT=$time_limit bash dv/top/run.sh | tee top.out; \
      grep -q '^build .* failed' top.out && echo 'mutant.list:1: error: the top level did not build'; \
      grep -qE '^TEST .*: PASS cycles' build/top/logs/*.log && echo 'TEST PASSED'; \
      grep -qE '^TEST .*: FAIL cycles' build/top/logs/*.log && echo 'TEST FAILED'; true"
  else
    command=$(suite_command "$test")
  fi
  if [[ -z $command ]]; then
    echo "$id undecided  no suite entry named $test"
    undecided=$((undecided + 1))
    continue
  fi
  log=$copy/mutant.log
  (cd "$copy" && timeout "$time_limit" bash -c "$command") >"$log" 2>&1
  status=$?

  if [[ $status -eq 0 ]] && grep -q "TEST PASSED" "$log"; then
    if [[ -f $proved ]] && awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$proved"; then
      result=proved-equal
      proved_equal=$((proved_equal + 1))
    elif [[ -f $waivers ]] && awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$waivers"; then
      result=waived
      waived=$((waived + 1))
    elif [[ -f $known ]] && awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$known"; then
      result=survived-known
      known_survived=$((known_survived + 1))
    else
      result=SURVIVED
      survived=$((survived + 1))
    fi
  elif [[ $status -eq 124 ]]; then
    result=undecided-timeout
    undecided=$((undecided + 1))
  elif grep -qE '^[^ ]+:[0-9]+(:[0-9]+)?: error:' "$log"; then
    result=not-built
    not_built=$((not_built + 1))
  elif grep -qE 'TEST FAILED|^ERROR: |^FATAL: |[Aa]ssertion|watchdog|mismatch' "$log"; then
    result=killed
    killed=$((killed + 1))
  else
    result=undecided
    undecided=$((undecided + 1))
  fi
  printf '%s %-18s %-8s %s:%s by %s\n' "$id" "$result" "$class" "$file" "$line" "$test"
done <"$table"

echo "mutants: $killed killed, $survived survived, $known_survived known survivors (listed as known issues), $proved_equal proved equivalent, $waived waived, $not_built not built, $gone line gone, $undecided undecided"
[[ $survived -eq 0 && $undecided -eq 0 && $gone -eq 0 ]]
