#!/usr/bin/env bash
# Proves mutants of the table equivalent to the design with eqy.
#   run.sh SCRATCH_DIR ID...
# Each ID needs its script ID.eqy here. The script reads the design from
# gold/ and the mutated copy from gate/, both relative to the proof folder.
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
scratch=${1:?scratch folder}
shift
table=$root/dv/mutants/mutants.tsv
proved=0
failed=0

trim() {
  local text=$1
  text=${text#"${text%%[! ]*}"}
  printf '%s' "${text%"${text##*[! ]}"}"
}

for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  script=$root/dv/mutants/eqy/$id.eqy
  if [[ -z $row || ! -f $script ]]; then
    echo "$id not-proved  no table row or no script"
    failed=$((failed + 1))
    continue
  fi
  IFS=$'\t' read -r _ _ _ file line old new _ <<<"$row"

  work=$scratch/$id
  rm -rf "$work"
  mkdir -p "$work/gold" "$work/gate" "$work/dv/mutants"
  (cd "$root" && tar -cf - rtl) | tar -C "$work/gold" -xf -
  (cd "$root" && tar -cf - rtl) | tar -C "$work/gate" -xf -
  cp -r "$root/dv/mutants/eqy" "$work/dv/mutants/eqy"

  # same line search as run_all.sh: by number, else by its unique text
  current=$(trim "$(sed -n "${line}p" "$work/gate/$file")")
  if [[ $current != "$old" ]]; then
    matches=$(awk -v want="$old" '{ t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t)
                                    if (t == want) print NR }' "$work/gate/$file")
    if [[ $(wc -w <<<"$matches") -ne 1 ]]; then
      echo "$id not-proved  line gone from $file"
      failed=$((failed + 1))
      continue
    fi
    line=$matches
  fi
  indent=$(sed -n "${line}p" "$work/gate/$file" | sed 's/[^ ].*//')
  LINE_TEXT="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["LINE_TEXT"]; next } { print }' \
    "$work/gate/$file" >"$work/gate/$file.mutant" && mv "$work/gate/$file.mutant" "$work/gate/$file"
  if cmp -s "$work/gold/$file" "$work/gate/$file"; then
    echo "$id not-proved  mutation not applied"
    failed=$((failed + 1))
    continue
  fi

  (cd "$work" && eqy -f -d proof "$script") >"$work/eqy.log" 2>&1
  status=$?
  if [[ $status -eq 0 ]] && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
    echo "$id proved-equivalent  $file:$line"
    proved=$((proved + 1))
  else
    echo "$id not-proved  $file:$line (see $work/eqy.log)"
    failed=$((failed + 1))
  fi
done

echo "equivalence: $proved proved, $failed not proved"
[[ $failed -eq 0 ]]
