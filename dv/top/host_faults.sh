#!/usr/bin/env bash
# Deliberate test bugs in copies of the tree, to show that the host checks and bounds fail. Each fault is applied
# to a copy of the tracked tree under BUILD_DIR and run against the tests that fault_tests gives it, all of which
# must fail. The bugs live only in these copies and never in the product. Outside CI.
set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
BUILD_DIR=${BUILD_DIR:-$ROOT/build/host_faults}
JOBS=${JOBS:-2}
mkdir -p "$BUILD_DIR"

apply_fault() {
  local fault=$1 src=$2
  python3 - "$fault" "$src" <<'PY'
import sys
fault, src = sys.argv[1], sys.argv[2]
edits = {
    # one bit of the twentieth DDAT beat is flipped on its way from the block
    'ddat_byte': ('dv/env/ia_tb.cpp', '  hin_.ddat.agent = static_cast<int>(get(d.ddat_o, 292, 3));\n',
                  '  hin_.ddat.agent = static_cast<int>(get(d.ddat_o, 292, 3));\n'
                  '  static int planted = 0;\n'
                  '  if (hin_.ddat_valid && ++planted == 20) hin_.ddat.data[5] ^= 1;\n'),
    # the tenth GO_S arrives as GO_E
    'go_op': ('dv/env/ia_tb.cpp', '  hin_.drsp.agent = static_cast<int>(get(d.drsp_o, 36, 3));\n',
              '  hin_.drsp.agent = static_cast<int>(get(d.drsp_o, 36, 3));\n'
              '  static int planted = 0;\n'
              '  if (hin_.drsp_valid && hin_.drsp.op == 0 && ++planted == 10) hin_.drsp.op = 1;\n'),
    # every fourth BISnpInv to an S copy is answered RspI while the copy is kept, as if the block had missed a sharer
    'keep_copy': ('dv/env/ia_host_model.cpp', '  OutMsg msg{{agent, op, snoop.line}, {}, true};\n  msg.answers_bi = true;\n',
                  '  OutMsg msg{{agent, op, snoop.line}, {}, true};\n  msg.answers_bi = true;\n'
                  '  static int planted = 0;\n'
                  '  if (snoop.op == kSnpInv && l.state == HostState::kS && ++planted % 4 == 0) {\n'
                  '    l.bi_answer_queued = true;\n'
                  '    hrsp_q_.push_back(msg);\n'
                  '    return;\n'
                  '  }\n'),
    # the twentieth GO_S also gives the agent a copy of a far line that the block never granted or recorded
    'phantom_copy': ('dv/env/ia_host_model.cpp', '  golden_.host_hold(line << 6, agent, exclusive, cycle);\n',
                     '  golden_.host_hold(line << 6, agent, exclusive, cycle);\n'
                     '  static int planted = 0;\n'
                     '  if (!exclusive && ++planted == 20) {\n'
                     '    Line& ghost = entry(agent, line ^ (1ULL << 29));\n'
                     '    ghost.state = HostState::kS;\n'
                     '    ghost.data = l.data;\n'
                     '  }\n'),
    # a design fault: RspS to BISnpData clears the agent's sharer bit, although the agent keeps its shared copy
    'lost_sharer': ('rtl/slice/ia_dir_engine.sv',
                    "  assign rsp_keeps   = (hrsp_op_e'(in_i.op) inside {HrspRspS, HrspRspSFwdM});\n",
                    "  assign rsp_keeps   = (hrsp_op_e'(in_i.op) inside {HrspRspSFwdM});\n"),
    # a design fault: a host request that finds no usable way claims none, so client passes keep starting on the
    # ways it waits for
    'no_claim': ('rtl/slice/ia_slice_pipe_dec.sv',
                 '      claim_q      <= claim_line ? !host_done_i : !victim_valid;\n',
                 "      claim_q      <= claim_line ? !host_done_i : 1'b0;\n"),
    # a design fault: a host request whose line is resident or pending claims nothing, so client writes that follow
    # one another keep taking the line ahead of it
    'no_hit_claim': ('rtl/slice/ia_slice_pipe_dec.sv',
                     '      claim_q      <= claim_line ? !host_done_i : !victim_valid;\n',
                     "      claim_q      <= claim_line ? 1'b0 : !victim_valid;\n"),
    # a design fault: a grant that made client accesses wait begins no turn, so agents that ask for a line one
    # after another keep its client writes out
    'no_turn': ('rtl/slice/ia_slice_pipe_dec.sv',
                '    .waits_i     (p2_waits_i),\n',
                "    .waits_i     (1'b0),\n"),
    # a design fault: a turn holds off only the requests of its own line, so a grant of another line whose client
    # accesses wait comes during the turn and begins none (two edits in one file)
    'one_turn': ('rtl/slice/ia_slice_pipe_turn.sv',
                 '  assign turn_pass_o = hreq_i && turn_q && line_i && (on_line || waits_i);\n',
                 '  assign turn_pass_o = hreq_i && turn_q && on_line;\n',
                 '  assign other_pass  = hreq_i && turn_q && line_i && waits_i && !on_line;\n',
                 "  assign other_pass  = 1'b0;\n"),
    # a design fault: once a held-off request of another line has passed, the turn's count runs under the line's
    # host hold, so a late GOAck of the grant that began the turn outlasts it (four edits in one file: the turn's
    # assertion of a count held while an access sleeps goes too, so that the test's check meets the fault)
    'count_in_hold': ('rtl/slice/ia_slice_pipe_turn.sv',
                      '  logic other_pass;\n',
                      '  logic other_pass;\n'
                      '  logic other_seen_q;\n'
                      '\n'
                      '  always_ff @(posedge clk_i or negedge rst_ni) begin\n'
                      "    if (!rst_ni) other_seen_q <= 1'b0;\n"
                      "    else if (begin_turn) other_seen_q <= 1'b0;\n"
                      "    else if (other_pass) other_seen_q <= 1'b1;\n"
                      '  end\n',
                      "  assign end_count   = !held && (count_q == '0);\n",
                      "  assign end_count   = (!held || other_seen_q) && (count_q == '0);\n",
                      '        if (held) begin\n',
                      '        if (held && !other_seen_q) begin\n',
                      "  `IA_ASSERT(NoCountWhileAsleep, turn_q && line_asleep_i && !end_turn |=> count_q == CountBits'(CountLoad))\n",
                      ''),
    # a design fault: the retry queue replays its woken entries in age order only, so entries that keep being woken
    # and failing take the replay slots ahead of the woken accesses of a turn's line (two edits in one file: the
    # queue's own assertion of the order goes too, so that the tests' checks are the ones that meet the fault)
    'turn_age_order': ('rtl/slice/ia_retry_queue.sv',
                       "  assign head_vec    = (turn_ready != '0) ? head_turn : head_all;\n",
                       '  assign head_vec    = head_all;\n',
                       "  `IA_ASSERT(TurnLineFirst, (turn_ready != '0) |-> turn_q[head_slot_o])\n",
                       ''),
    # a design fault: a client pass of the turn's line that finds the line locked, its fill pending or an older access
    # ahead starts the turn's count, and a slot of the line that sleeps on a lock no longer holds it, so the count can
    # end the turn before the woken access has its pass (two edits in one file)
    'turn_lock_count': ('rtl/slice/ia_slice_pipe_dec.sv',
                        '    .pass_free_i (!host_held_i && !walk_locked && !p2_lock_i && !p2_pend_i && !p2_order_i),\n',
                        '    .pass_free_i (!host_held_i && !walk_locked),\n',
                        '    .line_asleep_i(turn_asleep_i),\n',
                        "    .line_asleep_i(1'b0),\n"),
}
path, *pairs = edits[fault]
text = open(f'{src}/{path}').read()
for old, new in zip(pairs[0::2], pairs[1::2]):
    if text.count(old) != 1:
        sys.exit(f'{fault}: the text to change is not found once in {path}')
    text = text.replace(old, new)
open(f'{src}/{path}', 'w').write(text)
PY
}

# Tests of each fault. host_set_all_bi sends no BISnpData, so lost_sharer is not reached there and the test of its
# own takes its place. no_claim only shows in the wait of a host request at its maximum while client writes keep its ways busy,
# and no_hit_claim in the wait of a host request that hits a line client writes keep busy.
fault_tests() {
  case $1 in
    lost_sharer) printf 'host_rand_mix 41\nhost_rand_hot 43\nhost_victims 92\nchecks_sharer_kept 12\n' ;;
    no_claim) printf 'cov_claim_wait 115\n' ;;
    no_hit_claim) printf 'host_case_hit_wait 122\nhost_hit_claim_eight 125\n' ;;
    no_turn) printf 'host_claim_turn 241\nhost_turn_lines 611\n' ;;
    one_turn) printf 'host_turn_two_lines 621\nhost_turn_two_lines_set 622\n' ;;
    count_in_hold) printf 'host_turn_go_lock 701\n' ;;
    turn_age_order) printf 'host_turn_slow_fill 711\nhost_turn_hold_churn 721\n' ;;
    turn_lock_count) printf 'host_turn_snoop_lock 731\nhost_turn_wb_lock 741\n' ;;
    *) printf 'host_rand_mix 41\nhost_rand_hot 43\nhost_set_all_bi 52\nhost_victims 92\n' ;;
  esac
}

# the check that must fire first in a fault's own test (test, then the text of its first error)
first_check() {
  case $1 in
    lost_sharer) echo "checks_sharer_kept|host checks: .* is resident without the agent's sharer bit" ;;
    no_claim) echo "cov_claim_wait|cov_claim_wait: round [0-9]+: the RdShared at the maximum was not granted" ;;
    no_hit_claim) echo "host_hit_claim_eight|host_hit_claim_eight: shift -?[0-9]+, ([0-9]+ client transactions started|agent [0-9] Rd[A-Za-z]+ of line A not granted)" ;;
    no_turn) echo "host_claim_turn|host_claim_turn: grant [0-9]+ of the line came with no client access started" ;;
    one_turn) echo "host_turn_two_lines|host_turn_two_lines: grants [0-9]+ and [0-9]+ of [LM] " ;;
    count_in_hold) echo "host_turn_go_lock|host_turn_go_lock: grants [0-9]+ and [0-9]+ of L " ;;
    turn_age_order) echo "host_turn_slow_fill|host_turn_slow_fill: round [0-9]+: the read of L \\(AR " ;;
    turn_lock_count) echo "host_turn_snoop_lock|host_turn_snoop_lock: round [0-9]+: port 1's read of L \\(AR [0-9]+, first R [0-9]+\\) returned [^,]+, expected agent 1's store" ;;
  esac
}

FAULTS=${FAULTS:-ddat_byte go_op keep_copy phantom_copy lost_sharer no_claim no_hit_claim no_turn one_turn count_in_hold turn_age_order turn_lock_count}
status=0
for fault in $FAULTS; do
  list=$BUILD_DIR/$fault.list
  fault_tests "$fault" | sed 's/^/reduced /' > "$list"
  count=$(wc -l < "$list")
  src=$BUILD_DIR/$fault/src
  rm -rf "$src"
  mkdir -p "$src"
  (cd "$ROOT" && git ls-files -z | xargs -0 cp --parents -t "$src")
  if ! apply_fault "$fault" "$src"; then
    echo "fault $fault: NOT APPLIED"
    status=1
    continue
  fi
  stage=all
  path=$(python3 -c "import re,sys; t=open(sys.argv[1]).read(); print(re.search(r\"'$fault': \\('([^']+)'\", t).group(1))" "$0")
  # a fault in the design needs a build of its own
  if [ -n "${PREBUILT:-}" ] && [ "${path#rtl/}" = "$path" ]; then
    # The faults change harness files only, so a reduced build of the unchanged tree is copied and just the changed
    # file is compiled again, with the command of the copied makefile, and linked.
    out=$BUILD_DIR/$fault/build/reduced
    rm -rf "$out"
    mkdir -p "$(dirname "$out")"
    cp -a "$PREBUILT" "$out"
    object=$(basename "$path" .cpp).o
    command=$(cd "$out" && make -n -B -f Vtb_top.mk "$object" | grep -E -- "-o $object [^ ]*/$path\$" | tail -1)
    if [ -z "$command" ]; then
      echo "fault $fault: no compile command for $object in the prebuilt makefile"
      status=1
      continue
    fi
    (cd "$out" && eval "${command% *} $src/$path" && make -f Vtb_top.mk tb_top) > "$BUILD_DIR/$fault.build.log" 2>&1 || {
      echo "fault $fault: the relink failed, see $BUILD_DIR/$fault.build.log"
      status=1
      continue
    }
    stage=run
  fi
  (cd "$src" && BUILD_DIR=$BUILD_DIR/$fault/build JOBS=$JOBS TESTS=$list STAGE=$stage \
    bash dv/top/run.sh > "$BUILD_DIR/$fault.out" 2>&1)
  results=$(grep -c '^TEST ' "$BUILD_DIR/$fault.out")
  caught=$(grep -c '^TEST .*: FAIL cycles' "$BUILD_DIR/$fault.out")
  grep '^TEST ' "$BUILD_DIR/$fault.out" | sed "s/^/  $fault: /"
  # the first error of each test names the check that caught the fault
  for log in "$BUILD_DIR/$fault/build/logs"/*.log; do
    [ -f "$log" ] && echo "  $fault: $(basename "$log" .log): $(grep -m1 '^ERROR' "$log")"
  done
  if [ "$results" -ne "$count" ] || [ "$caught" -ne "$count" ]; then
    echo "fault $fault: caught by $caught of $count tests ($results results)"
    status=1
  else
    echo "fault $fault: caught by $count of $count tests"
  fi
  expect=$(first_check "$fault")
  if [ -n "$expect" ]; then
    test=${expect%%|*}
    first=$(grep -h -m1 '^ERROR' "$BUILD_DIR/$fault/build/logs/reduced.$test".*.log 2>/dev/null)
    if echo "$first" | grep -qE -- "${expect#*|}"; then
      echo "fault $fault: the first error of $test is the expected check"
    else
      echo "fault $fault: the first error of $test is not the expected check: ${first:-none}"
      status=1
    fi
  fi
done
exit $status
