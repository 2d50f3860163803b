#!/usr/bin/env bash
# Deliberate test bugs: each is applied to a copy of the RTL, never to the tree, and is built and run with the test
# named beside it. The test has a row in known_issues.list, and the run must still count as failed, because the
# row waives only the failure it names. Outside CI.
#
#   bug         file                test               deliberate test bug
#   port_rate   rtl/fe/ia_fe_wr.sv  write_stream 40    port 3 takes an AW only while its burst stepper is empty
#   lost_b      rtl/fe/ia_fe_wr.sv  write_stream 40    port 5 drops the B of every burst at B queue entry 3
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd)
only=${2:-}  # one bug, or all

caught=0
missed=0

# bug NAME FILE SED_EXPRESSION TEST SEED DESCRIPTION
bug() {
  local name=$1 file=$2 expr=$3 test=$4 seed=$5 text=$6
  [ -z "$only" ] || [ "$only" = "$name" ] || return 0
  local work=$out/$name
  rm -rf "$work/rtl"
  mkdir -p "$work"
  cp -r "$root/rtl" "$work/rtl"
  sed "$expr" "$root/$file" >"$work/$file"
  if cmp -s "$root/$file" "$work/$file"; then
    echo "bugs: $name MISSED (the edit did not apply: $text)"
    missed=$((missed + 1))
    return
  fi
  echo "reduced $test $seed" >"$work/tests.list"
  RTL_ROOT=$work BUILD_DIR=$work/top TESTS=$work/tests.list bash "$root/dv/top/run.sh" >"$work/run.out" 2>&1
  local total log=$work/top/logs/reduced.$test.$seed.log rc
  total=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$work/run.out" | tail -1)
  rc=$(cat "$work/top/logs/reduced.$test.$seed.rc" 2>/dev/null)
  sed 's/^/  /' "$work/run.out" | grep -E '^  (TEST|MEASURED write_stream (all ports:|slice)|known issues|[0-9]+ passed|  )'

  # A build error or a run that did not end by itself kills no bug.
  if [ ! -x "$work/top/reduced/tb_top" ]; then
    echo "bugs: $name MISSED (not built, see $work/top/reduced/build.log: $text)"
    missed=$((missed + 1))
  elif [ "$rc" != 1 ] || ! grep -qE "^TEST $test seed $seed build [0-9]+/[0-9]+: FAIL cycles" "$log"; then
    echo "bugs: $name MISSED (the run did not end by itself, exit code ${rc:-not recorded}: $text)"
    missed=$((missed + 1))
  elif [[ $total =~ ^[0-9]+\ passed,\ ([0-9]+)\ failed$ ]] && [ "${BASH_REMATCH[1]}" -ge 1 ]; then
    echo "bugs: $name caught, $total ($text)"
    caught=$((caught + 1))
  else
    echo "bugs: $name MISSED, ${total:-no total line} ($text, see $work/run.out)"
    missed=$((missed + 1))
  fi
}

# CLIENT WRITE PATH
bug port_rate rtl/fe/ia_fe_wr.sv \
  's/^  assign aw_in_ready = !aw_head_valid;$/  assign aw_in_ready = !aw_head_valid \&\& !(PortId == 3 \&\& ws_valid_q);/' \
  write_stream 40 "port 3 takes an AW only while its burst stepper is empty"
bug lost_b rtl/fe/ia_fe_wr.sv \
  's/^  assign b_valid_o = head_end_reached;$/  assign b_valid_o = head_end_reached \&\& !(PortId == 5 \&\& bq_head_q == 3);/
   s/^  assign b_take    = b_valid_o \&\& b_ready_i;$/  assign b_take    = head_end_reached \&\& (b_ready_i || (PortId == 5 \&\& bq_head_q == 3));/' \
  write_stream 40 "port 5 drops the B of every burst at B queue entry 3"

echo "bugs: $caught caught, $missed missed"
[ $missed -eq 0 ]
