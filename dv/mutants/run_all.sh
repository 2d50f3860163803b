#!/usr/bin/env bash
# Applies each mutant of the table to its own copy of the tree and runs its catching test.
#   run_all.sh SCRATCH_DIR [ID...]
# SIM_RUN and the other variables the suite commands use come from the Makefile.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
# The scratch path is made absolute, so that the unchanged build below and the
# rows' copies sit at the same depth as make test's build and share its
# compiler cache entries.
scratch=$(mkdir -p "${1:?scratch folder}" && cd "$1" && pwd)
shift
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
proved=$root/dv/mutants/proved.tsv
known=$root/dv/mutants/known_survivors.tsv
suite=$root/dv/suite.txt
time_limit=${MUTANT_TIME_LIMIT:-600}
wanted=" $* "

jobs=${MUTANT_JOBS:-${JOBS:-$(nproc)}}

suite_command() {
  awk -v name="$1" '$1 == name { $1 = ""; $2 = ""; sub(/^  */, ""); print; exit }' "$suite"
}

trim() {
  local text=$1
  text=${text#"${text%%[! ]*}"}
  printf '%s' "${text%"${text##*[! ]}"}"
}

# ONE ROW
# Each row runs in its own copy and writes its verdict line and result word
# to files of its own, so rows can run side by side.
run_row() {
  local id=$1 unit=$2 class=$3 file=$4 line=$5 old=$6 new=$7 test=$8
  local copy=$scratch/$id current matches indent command log status result top_test top_seed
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
      echo "$id line-gone  $file:$line" >"$copy.verdict"
      echo gone >"$copy.result"
      return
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
    command="BUILD_DIR=\$PWD/build/test/top TESTS=mutant.list TEST_TIMEOUT=$time_limit bash dv/top/run.sh | tee top.out; \
      grep -q '^build .* failed' top.out && echo 'mutant.list:1: error: the top level did not build'; \
      grep -qE '^TEST .*: PASS cycles' build/test/top/logs/*.log && echo 'TEST PASSED'; \
      grep -qE '^TEST .*: FAIL cycles' build/test/top/logs/*.log && echo 'TEST FAILED'; true"
  else
    command=$(suite_command "$test")
  fi
  if [[ -z $command ]]; then
    echo "$id undecided  no suite entry named $test" >"$copy.verdict"
    echo undecided >"$copy.result"
    return
  fi
  log=$copy/mutant.log
  (cd "$copy" && timeout "$time_limit" bash -c "$command") >"$log" 2>&1
  status=$?

  if [[ $status -eq 0 ]] && grep -q "TEST PASSED" "$log"; then
    if [[ -f $proved ]] && awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$proved"; then
      result=proved-equal
    elif [[ -f $waivers ]] && awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$waivers"; then
      result=waived
    elif [[ -f $known ]] && awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$known"; then
      result=survived-known
    else
      result=SURVIVED
    fi
  elif [[ $status -eq 124 ]]; then
    result=undecided-timeout
  elif grep -qE '^[^ ]+:[0-9]+(:[0-9]+)?: error:' "$log"; then
    result=not-built
  elif grep -qE 'TEST FAILED|^ERROR: |^FATAL: |[Aa]ssertion|watchdog|mismatch' "$log"; then
    result=killed
  else
    result=undecided
  fi
  printf '%s %-18s %-8s %s:%s by %s\n' "$id" "$result" "$class" "$file" "$line" "$test" >"$copy.verdict"
  echo "$result" >"$copy.result"
}

# UNCHANGED TOP LEVEL
# Rows caught by a top-level test rebuild the whole top in their copies. The unchanged tree is
# built once first, in the same layout, so that those builds find the harness objects in the
# compiler cache and only the design is compiled again.
if awk -F'\t' -v wanted="$wanted" 'NR > 1 && $8 ~ /^top\./ && (wanted == "  " || index(wanted, " " $1 " ")) { found = 1 }
                                   END { exit !found }' "$table"; then
  unchanged=$scratch/unchanged
  rm -rf "$unchanged"
  mkdir -p "$unchanged"
  (cd "$root" && tar -cf - rtl dv sw) | tar -C "$unchanged" -xf -
  printf '# build test seed\nreduced smoke 1\n' >"$unchanged/unchanged.list"
  start=$(date +%s)
  if ! (cd "$unchanged" && BUILD_DIR=$unchanged/build/test/top TESTS=unchanged.list STAGE=build \
        bash dv/top/run.sh) >"$unchanged.log" 2>&1; then
    echo "mutants: the unchanged top level does not build (see $unchanged.log), so no top-level row can be judged"
    exit 1
  fi
  echo "time: unchanged top level built in $(( $(date +%s) - start )) s wall"
fi

# ALL ROWS
# The rows caught by a top-level test take the longest, so they start first,
# and the verdicts are printed in table order.
ids=()
rows=()
top_rows=()
while IFS= read -r row; do
  IFS=$'\t' read -r id _ _ _ _ _ _ test <<<"$row"
  [[ $id == id ]] && continue
  [[ $wanted != "  " && $wanted != *" $id "* ]] && continue
  ids+=("$id")
  rm -f "$scratch/$id.verdict" "$scratch/$id.result"
  if [[ $test == top.* ]]; then top_rows+=("$row"); else rows+=("$row"); fi
done <"$table"
start=$(date +%s)
for row in "${top_rows[@]}" "${rows[@]}"; do
  IFS=$'\t' read -r id unit class file line old new test <<<"$row"
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  run_row "$id" "$unit" "$class" "$file" "$line" "$old" "$new" "$test" &
done
wait
echo "time: mutant rows took $(( $(date +%s) - start )) s wall"

killed=0
survived=0
waived=0
proved_equal=0
known_survived=0
not_built=0
gone=0
undecided=0
for id in "${ids[@]}"; do
  if [[ ! -f $scratch/$id.result ]]; then
    echo "$id undecided  the row left no verdict"
    undecided=$((undecided + 1))
    continue
  fi
  cat "$scratch/$id.verdict"
  case $(cat "$scratch/$id.result") in
    killed) killed=$((killed + 1)) ;;
    proved-equal) proved_equal=$((proved_equal + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    survived-known) known_survived=$((known_survived + 1)) ;;
    SURVIVED) survived=$((survived + 1)) ;;
    not-built) not_built=$((not_built + 1)) ;;
    gone) gone=$((gone + 1)) ;;
    *) undecided=$((undecided + 1)) ;;
  esac
done

echo "mutants: $killed killed, $survived survived, $known_survived known survivors (listed as known issues), $proved_equal proved equivalent, $waived waived, $not_built not built, $gone line gone, $undecided undecided"
[[ $survived -eq 0 && $undecided -eq 0 && $gone -eq 0 ]]
