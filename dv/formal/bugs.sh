#!/usr/bin/env bash
# Deliberate test bugs: each is applied to a copy of one RTL file, and its proof must fail.
# The RTL in the tree is never changed. Reach runs check that the proofs' covers are reachable.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd)
only=${2:-}  # one job's runs, or all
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
  [ -z "$only" ] || [ "$only" = "$job" ] || return 0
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

# simbug JOB FILE SED_EXPRESSION DESCRIPTION: the props simulation must fail on the copy
simbug() {
  local job=$1 file=$2 expr=$3 text=$4
  count=$((count + 1))
  [ -z "$only" ] || [ "$only" = "$job" ] || return 0
  local name="$job.sim$count"
  local work="$out/$name"
  if [ -z "${SIM_RUN:-}" ]; then
    echo "bugs: $name MISSED (SIM_RUN is not set, so the simulation did not run: $text)"
    missed=$((missed + 1))
    return
  fi
  mkdir -p "$work.src"
  sed "$expr" "$root/$file" >"$work.src/$(basename "$file")"
  sed "s#^$file\$#$work.src/$(basename "$file")#" "$here/props.f" >"$work.src/props.f"
  if cmp -s "$root/$file" "$work.src/$(basename "$file")" || cmp -s "$here/props.f" "$work.src/props.f"; then
    echo "bugs: $name MISSED (the edit did not apply: $text)"
    missed=$((missed + 1))
    return
  fi
  (cd "$root" && timeout "$limit" $SIM_RUN -f "$work.src/props.f" --top ia_props_tb --seed 1 >"$work.log" 2>&1)
  if [ $? -ne 0 ]; then
    echo "bugs: $name caught by the props simulation ($text): $(grep -m1 -E 'ERROR|Error' "$work.log" | cut -c1-160)"
    caught=$((caught + 1))
  else
    echo "bugs: $name MISSED by the props simulation ($text, see $work.log)"
    missed=$((missed + 1))
  fi
}

# reach JOB DEPTH: every cover of the job's harness is reached within DEPTH cycles
reach() {
  local job=$1 depth=$2
  [ -z "$only" ] || [ "$only" = "$job" ] || return 0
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

# HOLDS AND BACK-INVALIDATE SENDER
reach ia_dir_hold 12
bug ia_dir_hold rtl/slice/ia_dir_hold.sv \
  "s/      if (dbi_fire) send_q\[dbi_idx_q\]\[dbi_agent_q\] <= 1'b0;//" \
  "a back-invalidate sent is not struck from the entry"
bug ia_dir_hold rtl/slice/ia_dir_hold.sv \
  "s/    if (dbi_valid_q) send_left\[dbi_idx_q\]\[dbi_agent_q\] = 1'b0;//" \
  "the next pick does not leave out the message on offer"
bug ia_dir_hold rtl/slice/ia_dir_hold.sv \
  "s/assign dbi_o.line  = line_q\[dbi_idx_q\];/assign dbi_o.line  = line_q[pick_idx];/" \
  "the message carries the line of the next pick"
bug ia_dir_hold rtl/slice/ia_dir_hold.sv \
  "s/assign rd_unsent_o = send_q\[rd_idx_i\];/assign rd_unsent_o = '0;/" \
  "the engine is told of no back-invalidate still to send"
bug ia_dir_hold rtl/slice/ia_dir_hold.sv \
  "s/ || ann_q\[e\]) \&\& watch_ways_i\[way_q\[e\]\]/) \&\& watch_ways_i[way_q[e]]/" \
  "the watch lets an ended hold go before its release is announced"

# RETRY QUEUE
reach ia_retry_queue 16
bug ia_retry_queue rtl/slice/ia_retry_queue.sv \
  's/              || (tick \&\& stale_q\[e\])) begin/              ) begin/' \
  "a waiting entry is never woken by the stale timer"
bug ia_retry_queue rtl/slice/ia_retry_queue.sv \
  "s/        ready_q\[head_slot_o\]       <= 1'b0;//" \
  "a replayed entry stays offered while its pass is in flight"
bug ia_retry_queue rtl/slice/ia_retry_queue.sv \
  's/older_ready |= ready_q\[k\] \&\& older_q\[k\]\[e\];/older_ready |= ready_q[k] \&\& older_q[e][k];/' \
  "the youngest woken entry is offered first"
bug ia_retry_queue rtl/slice/ia_retry_queue.sv \
  "s/assign head_vec    = (turn_ready != '0) ? head_turn : head_all;/assign head_vec    = head_all;/" \
  "the head ignores the turn's line"
bug ia_retry_queue rtl/slice/ia_retry_queue.sv \
  's/assign turn_busy_o = ((ready_q | flight_q) \& turn_q) != .0;/assign turn_busy_o = (ready_q \& turn_q) != '"'"'0;/' \
  "the turn is not told of its line's entries in flight"
bug ia_retry_queue rtl/slice/ia_retry_queue.sv \
  's/^\( *\)\&\& (tag_of(req_q\[e\].line, SetBits) == turn_tag_i);/\1;/' \
  "entries of the turn's set are marked whatever their tag"
bug ia_retry_queue rtl/slice/ia_retry_queue.sv \
  's/turn_line\[e\] = valid_q\[e\] \&\& (set_of/turn_line[e] = (set_of/' \
  "free slots are marked by the line they last held"
# not a bug: the stated bound is exact, so one cycle less must fail
bug ia_retry_queue dv/formal/ia_retry_queue_props.sv \
  's/localparam int unsigned WaitBound = 2 << TimerBits;/localparam int unsigned WaitBound = (2 << TimerBits) - 1;/' \
  "bound check: the wait bound one cycle shorter"

# REORDER BUFFER
reach ia_fe_rob 12
bug ia_fe_rob rtl/fe/ia_fe_rob.sv \
  's/assign bank_addr\[bank\] = hold_here  ? hold_slot_q\[SlotBits-1:1\] :/assign bank_addr[bank] = hold_here  ? wr_slot_i[SlotBits-1:1] :/' \
  "a held half is written at the address of the line arriving now"
bug ia_fe_rob rtl/fe/ia_fe_rob.sv \
  's/hold_beat_q <= wr_coded\[wr_blocked\[1\]\];/hold_beat_q <= wr_coded[wr_blocked[0]];/' \
  "the held half keeps the data of the other half"
bug ia_fe_rob rtl/fe/ia_fe_rob.sv \
  's/assign write_here = wr_valid_i \&\& (wr_slot_i\[0\] == Parity\[0\]) \&\& !wr_blocked\[Half\];/assign write_here = wr_valid_i \&\& (wr_slot_i[0] == Parity[0]);/' \
  "a half whose bank is busy is written anyway"

# READ SIDE OF A CLIENT PORT
reach ia_fe_rd 10
bug ia_fe_rd rtl/fe/ia_fe_rd.sv \
  "s/r_last_q  <= (cur.burst_left == burst_beats_t'(1));/r_last_q  <= (cur.burst_left == burst_beats_t'(2));/" \
  "LAST is sent one beat early"
bug ia_fe_rd rtl/fe/ia_fe_rd.sv \
  "s/next.slot      = cursor.slot + 1'b1;/next.slot      = cursor.slot + 2'd2;/" \
  "the R stream skips a line of its burst"
bug ia_fe_rd rtl/fe/ia_fe_rd.sv \
  "s/.rd_half_i       (cur.offset\[LineOffsetBits-1\]),/.rd_half_i       (cur.offset[LineOffsetBits-2]),/" \
  "beats are read from the half that address bit 4 gives"
bug ia_fe_rd rtl/fe/ia_fe_rd.sv \
  "s/assign head_in = bq_pending_q ? bq_rdata : bq_in;/assign head_in = bq_in;/" \
  "a burst read back from the queue macro is replaced by the AR of that cycle"
# A stall is no failure of a bounded safety check, so this one runs in the simulator.
simbug ia_fe_rd rtl/fe/ia_fe_rd.sv \
  "s/assign cur       = starting ? start_cursor(cur_q.slot, head) : cur_q;/assign cur       = starting ? start_cursor('0, head) : cur_q;/" \
  "every burst starts its R stream at slot 0"

echo "bugs: $caught as expected, $missed not"
[ "$missed" -eq 0 ]
