#!/usr/bin/env bash
# Deliberate test bugs: each is applied to a copy of one RTL file, and its proof must fail.
# The RTL in the tree is never changed. Reach runs check that the proofs' covers are reachable.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd)
limit=${FORMAL_TIMEOUT:-900}

command -v sby >/dev/null || { echo "bugs: sby is not installed"; exit 1; }

caught=0
missed=0
count=0

# Writes a copy of a job with absolute paths, the given RTL file replaced by its copy.
copy_job() {
  local job=$1 file=$2 copy=$3 target=$4
  awk -v root="$root" -v here="$here" -v file="$file" -v copy="$copy" '
    /^\[/ { section = $0 }
    section == "[files]" && !/^\[/ && NF > 0 {
      path = ($1 ~ /^\.\.\/\.\.\//) ? root "/" substr($1, 7) : here "/" $1
      if (path == root "/" file) path = copy
      print path
      next
    }
    { print }
  ' "$here/$job.sby" >"$target"
}

run_job() {
  local target=$1 dir=$2
  rm -rf "$dir"
  (cd "$(dirname "$target")" && timeout "$limit" sby -f -d "$dir" "$target" >"$dir.log" 2>&1)
}

# bug JOB FILE SED_EXPRESSION DESCRIPTION
bug() {
  local job=$1 file=$2 expr=$3 text=$4
  count=$((count + 1))
  local name="$job.bug$count"
  local work="$out/$name"
  mkdir -p "$work.src"
  sed "$expr" "$root/$file" >"$work.src/$(basename "$file")"
  if cmp -s "$root/$file" "$work.src/$(basename "$file")"; then
    echo "bugs: $name MISSED (the edit did not apply: $text)"
    missed=$((missed + 1))
    return
  fi
  copy_job "$job" "$file" "$work.src/$(basename "$file")" "$work.src/$job.sby"
  local start took
  start=$(date +%s)
  run_job "$work.src/$job.sby" "$work"
  took=$(( $(date +%s) - start ))
  if grep -q 'DONE (FAIL' "$work.log"; then
    echo "bugs: $name caught in $took s ($text)"
    caught=$((caught + 1))
  else
    verdict=$(grep -oE 'DONE \([A-Z]+, rc=[0-9]+\)' "$work.log" | tail -1)
    echo "bugs: $name MISSED (${verdict:-no verdict}, $text, see $work.log)"
    missed=$((missed + 1))
  fi
}

# reach JOB DEPTH: every cover of the job's harness is reached within DEPTH cycles
reach() {
  local job=$1 depth=$2
  local work="$out/$job.reach"
  mkdir -p "$work.src"
  copy_job "$job" "" "" "$work.src/$job.sby"
  awk -v depth="$depth" '
    $1 == "mode" { print "mode cover"; print "depth " depth; next }
    $1 == "depth" { next }
    /^\[engines\]/ { print; print "smtbmc yices"; skip = 1; next }
    /^\[/ { skip = 0 }
    !skip { print }
  ' "$work.src/$job.sby" >"$work.src/$job.cover.sby"
  run_job "$work.src/$job.cover.sby" "$work"
  if grep -q 'DONE (PASS' "$work.log"; then
    echo "bugs: $job covers reached within $depth cycles"
    caught=$((caught + 1))
  else
    echo "bugs: $job covers NOT all reached (see $work.log)"
    missed=$((missed + 1))
  fi
}

# DIRECTORY ENGINE
reach ia_dir_engine 24
bug ia_dir_engine rtl/slice/ia_dir_engine.sv \
  's/assign req_waits = req_mine \&\& ((in_i.hold.bi_out != .0) || in_i.client_lock);/assign req_waits = req_mine \&\& in_i.client_lock;/' \
  "a snooped request is granted before its answers are taken"
bug ia_dir_engine rtl/slice/ia_dir_engine.sv \
  's/out_o.dbi_agents       = others;/out_o.dbi_agents       = dir_sharers;/' \
  "a RdOwn invalidates every sharer, its requester included"
bug ia_dir_engine rtl/slice/ia_dir_engine.sv \
  '/DirClientWr: begin/,/end else if/s/if (locked) begin/if (in_i.client_lock) begin/' \
  "a client write ignores the host hold of its line"
bug ia_dir_engine rtl/slice/ia_dir_engine.sv \
  's/end else if (is_rdown \&\& (others != .0)) begin/end else if (is_rdown \&\& ((others \& ~owner_vec) != '"'"'0)) begin/' \
  "a RdOwn leaves the owner out of its invalidation"

echo "bugs: $caught as expected, $missed not"
[ "$missed" -eq 0 ]
