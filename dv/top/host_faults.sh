#!/usr/bin/env bash
# Deliberate test bugs in copies of the harness, to show that the host checks fail. Each fault is applied to a copy
# of the tracked tree under BUILD_DIR and run against three host tests, all of which must fail. Outside CI.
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
}
path, old, new = edits[fault]
text = open(f'{src}/{path}').read()
if text.count(old) != 1:
    sys.exit(f'{fault}: the text to change is not found once in {path}')
open(f'{src}/{path}', 'w').write(text.replace(old, new))
PY
}

status=0
list=$BUILD_DIR/tests.list
printf 'reduced host_rand_mix 41\nreduced host_rand_hot 43\nreduced host_set_all_bi 52\n' > "$list"
for fault in ddat_byte go_op keep_copy; do
  src=$BUILD_DIR/$fault/src
  rm -rf "$src"
  mkdir -p "$src"
  (cd "$ROOT" && git ls-files -z | xargs -0 cp --parents -t "$src")
  if ! apply_fault "$fault" "$src"; then
    echo "fault $fault: NOT APPLIED"
    status=1
    continue
  fi
  (cd "$src" && BUILD_DIR=$BUILD_DIR/$fault/build JOBS=$JOBS TESTS=$list \
    bash dv/top/run.sh > "$BUILD_DIR/$fault.out" 2>&1)
  results=$(grep -c '^TEST ' "$BUILD_DIR/$fault.out")
  caught=$(grep -c '^TEST .*: FAIL cycles' "$BUILD_DIR/$fault.out")
  grep '^TEST ' "$BUILD_DIR/$fault.out" | sed "s/^/  $fault: /"
  if [ "$results" -ne 3 ] || [ "$caught" -ne 3 ]; then
    echo "fault $fault: caught by $caught of 3 tests ($results results)"
    status=1
  else
    echo "fault $fault: caught by 3 of 3 tests"
  fi
done
exit $status
