#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
seed=intarsia
class=any
pattern=""
while getopts "s:c:p:" option; do
  case $option in
    s) seed=$OPTARG ;;
    c) class=$OPTARG ;;
    p) pattern=$OPTARG ;;
    *) echo "usage: $0 [-s SEED] [-c control|data] [-p FILE_NAME_PART] COUNT UNIT..." >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
if [[ $# -lt 2 ]]; then
  echo "usage: $0 [-s SEED] [-c control|data] [-p FILE_NAME_PART] COUNT UNIT..." >&2
  exit 2
fi
count=$1
shift

# A byte stream fixed by its seed, for shuf.
random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

if [[ ! -f $table ]]; then
  printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\n' >"$table"
fi

# FAULT OPERATORS
# Each operator changes the first match on the line. The list and its order
# are fixed; a later draw may add operators only at the end.
operators='
function trim(text) {
  sub(/^[ \t]+/, "", text)
  sub(/[ \t]+$/, "", text)
  return text
}
function swap(text, from, to,   at) {
  at = index(text, from)
  if (at == 0) return ""
  return substr(text, 1, at - 1) to substr(text, at + length(from))
}
# The condition of the first "if (" wrapped in !( ).
function negate(text,   at, depth, i, c) {
  at = index(text, "if (")
  if (at == 0) return ""
  depth = 0
  for (i = at + 3; i <= length(text); i++) {
    c = substr(text, i, 1)
    if (c == "(") depth++
    if (c == ")" && --depth == 0) {
      return substr(text, 1, at + 3) "!(" substr(text, at + 4, i - at - 4) "))" substr(text, i + 1)
    }
  }
  return ""
}
function apply(op, text,   code) {
  code = text
  sub(/\/\/.*/, "", code)
  if (op == "eq")   return (code ~ /==/ && code !~ /===/) ? swap(text, "==", "!=") : ""
  if (op == "ne")   return (code ~ /!=/ && code !~ /!==/) ? swap(text, "!=", "==") : ""
  if (op == "land") return (code ~ /&&/) ? swap(text, "&&", "||") : ""
  if (op == "lor")  return (code ~ /\|\|/) ? swap(text, "||", "&&") : ""
  if (op == "band") return (code ~ / & /) ? swap(text, " & ", " | ") : ""
  if (op == "bor")  return (code ~ / \| /) ? swap(text, " | ", " & ") : ""
  if (op == "add")  return (code ~ / \+ /) ? swap(text, " + ", " - ") : ""
  if (op == "sub")  return (code ~ / - /) ? swap(text, " - ", " + ") : ""
  if (op == "lt")   return (code ~ / < /) ? swap(text, " < ", " <= ") : ""
  if (op == "gt")   return (code ~ / > /) ? swap(text, " > ", " >= ") : ""
  if (op == "ge")   return (code ~ / >= /) ? swap(text, " >= ", " > ") : ""
  if (op == "le")   return (code ~ /(if \(|assign ).* <= /) ? swap(text, " <= ", " < ") : ""
  if (op == "one")  return (code ~ /1\x27b1/) ? swap(text, "1\x27b1", "1\x27b0") : ""
  if (op == "zero") return (code ~ /1\x27b0/) ? swap(text, "1\x27b0", "1\x27b1") : ""
  if (op == "ones") return (code ~ /[ (]\x271/) ? swap(text, " \x271", " \x270") : ""
  if (op == "zeros") return (code ~ /[ (]\x270/) ? swap(text, " \x270", " \x271") : ""
  if (op == "not")  return (code ~ /if \(/) ? negate(text) : ""
  return ""
}
BEGIN {
  split("eq ne land lor band bor add sub lt gt ge le one zero ones zeros not", op_list, " ")
}
'

# CANDIDATES
# A unit is a folder under rtl/. Comments, blank lines, declarations,
# assertions, resets and simulation-only code are left out. Fields: unit,
# class, file, line, applicable operators, text.
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for unit in "$@"; do
  if [[ ! -d rtl/$unit ]]; then
    echo "draw: no unit rtl/$unit" >&2
    exit 2
  fi
  # -p keeps the files of one part of a unit, for a draw over new logic only
  for file in $(find "rtl/$unit" -name "*${pattern}*.sv" | sort); do
    awk -v unit="$unit" -v file="$file" "$operators"'
      /^[ \t]*`ifndef SYNTHESIS/ { skip_sim = 1 }
      skip_sim && /^[ \t]*`(endif|else)/ { skip_sim = 0; next }
      skip_sim { next }
      /\/\*/ { in_comment = 1 }
      in_comment { if ($0 ~ /\*\//) in_comment = 0; next }
      # assertion macros that run over several lines
      in_macro { depth += gsub(/\(/, "(") - gsub(/\)/, ")"); if (depth <= 0) in_macro = 0; next }
      /`IA_(ASSERT|COVER)/ { depth = gsub(/\(/, "(") - gsub(/\)/, ")"); in_macro = depth > 0; next }
      {
        text = trim($0)
        if (text == "" || text ~ /^\/\//) next
        if (text ~ /^(logic|input|output|inout|wire|reg|bit|int|localparam|parameter|typedef|import|module|function|task|genvar|`|\/\*)/) next
        if (text ~ /IA_ASSERT|IA_COVER|\$(error|fatal|display|warning)/) next
        if (text ~ /rst_ni/) next
        if (index(text, "\t") > 0) next
        found = ""
        for (i = 1; i in op_list; i++) {
          if (apply(op_list[i], text) != "") found = found (found == "" ? "" : ",") op_list[i]
        }
        if (found == "") next
        kind = (text ~ /(if \(|case \(|\?|&&|\|\||valid|ready|grant|state|enable|clear|_ce|we_)/) ? "control" : "data"
        printf "%s\t%s\t%s\t%d\t%s\t%s\n", unit, kind, file, NR, found, text
      }' "$file"
  done
done | awk -F'\t' -v class="$class" 'class == "any" || $2 == class' | sort -t$'\t' -k3,3 -k4,4n >"$candidates"

# lines already in the table are not drawn again
taken=$(awk -F'\t' 'NR > 1 { print $4 "\t" $5 }' "$table")
if [[ -n $taken ]]; then
  awk -F'\t' 'NR == FNR { seen[$0] = 1; next } !(($3 "\t" $4) in seen)' \
    <(printf '%s\n' "$taken") "$candidates" >"$candidates.left"
  mv "$candidates.left" "$candidates"
fi

available=$(wc -l <"$candidates")
if [[ $available -lt $count ]]; then
  echo "draw: only $available candidate lines for $count" >&2
  exit 1
fi

# DRAW
# The same seed on the same tree draws the same lines. Rows are only appended.
next_id=$(awk -F'\t' 'NR > 1 { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")
shuf -n "$count" --random-source=<(random_source "$seed") "$candidates" |
  while IFS=$'\t' read -r unit kind file line ops text; do
    op=$(tr ',' '\n' <<<"$ops" | shuf -n 1 --random-source=<(random_source "$seed:$file:$line"))
    new=$(TEXT="$text" OP="$op" awk "$operators"'BEGIN { print apply(ENVIRON["OP"], ENVIRON["TEXT"]) }')
    printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$next_id" "$unit" "$kind" "$file" "$line" "$text" "$new"
    next_id=$((next_id + 1))
  done >>"$table"

echo "draw: $count rows added to $table from $available candidate lines"
