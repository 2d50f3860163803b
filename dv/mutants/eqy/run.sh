#!/usr/bin/env bash
# Proves mutants of the table equivalent to the design with eqy, SymbiYosys
# or a Yosys equivalence script.
#   run.sh SCRATCH_DIR ID...
# Each ID needs its script here, ID.eqy, ID.sby or ID.ys. The script reads the
# design from gold/ and the mutated copy from gate/, both relative to the
# proof folder.
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
scratch=${1:?scratch folder}
shift
table=$root/dv/mutants/mutants.tsv
limit=${PROOF_TIMEOUT:-2100}
proved=0
failed=0

shells=$root/dv/mutants/eqy/cut_modules.sv

# module headers without comments or blank lines
header() {
  sed -n "/^module $1\\b/,/^);/p" "$2" | sed 's#//.*##; s/[ \t]*$//' | grep -v '^$'
}

shells_match() {
  local design=$1 module source
  for module in $(sed -n 's/^module \([a-z_0-9]*\).*/\1/p' "$shells"); do
    source=$(grep -rl "^module $module\b" "$design/rtl")
    [[ -n $source ]] && diff -q <(header "$module" "$source") <(header "$module" "$shells") >/dev/null ||
      return 1
  done
}

trim() {
  local text=$1
  text=${text#"${text%%[! ]*}"}
  printf '%s' "${text%"${text##*[! ]}"}"
}

for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  script=
  for kind in eqy sby ys; do
    [[ -f $root/dv/mutants/eqy/$id.$kind ]] && script=$root/dv/mutants/eqy/$id.$kind
  done
  if [[ -z $row || -z $script ]]; then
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

  # the port shells of the cut modules must still match the design
  if [[ $script != *.eqy ]] && ! shells_match "$work/gold"; then
    echo "$id not-proved  a cut module's ports differ from $(basename "$shells")"
    failed=$((failed + 1))
    continue
  fi

  start=$SECONDS
  if [[ $script == *.sby ]]; then
    (cd "$work" && timeout "$limit" sby -f -d proof "$script") >"$work/proof.log" 2>&1
    status=$?
    verdict="DONE (PASS, rc=0)"
  elif [[ $script == *.ys ]]; then
    (cd "$work" && timeout "$limit" yosys -q -l proof.log "$script") >/dev/null 2>&1
    status=$?
    verdict="Equivalence successfully proven!"
  else
    (cd "$work" && timeout "$limit" eqy -f -d proof "$script") >"$work/proof.log" 2>&1
    status=$?
    verdict="Successfully proved designs equivalent"
  fi
  took=$((SECONDS - start))
  if [[ $status -eq 0 ]] && grep -qF "$verdict" "$work/proof.log"; then
    echo "$id proved-equivalent  $file:$line  ${took}s"
    proved=$((proved + 1))
  elif [[ $status -eq 124 ]]; then
    echo "$id not-proved  $file:$line  time limit of ${limit}s reached (see $work/proof.log)"
    failed=$((failed + 1))
  else
    echo "$id not-proved  $file:$line  ${took}s (see $work/proof.log)"
    failed=$((failed + 1))
  fi
done

echo "equivalence: $proved proved, $failed not proved"
[[ $failed -eq 0 ]]
