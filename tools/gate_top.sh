#!/usr/bin/env bash
set -euo pipefail

fail() {
  echo "gate_top.sh: $*" >&2
  exit 1
}

# OPTIONS
netlist=""
rtl_list=""
trial=0
out=""
test_name=smoke
seed=1
sets=256
pa=37
jobs=2
macro_list=rtl/macros/macros.f

while [[ $# -gt 0 ]]; do
  case $1 in
    --netlist) netlist=$2; shift 2 ;;
    --rtl) rtl_list=$2; shift 2 ;;
    --trial) trial=1; shift ;;
    --out) out=$2; shift 2 ;;
    --test) test_name=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --sets) sets=$2; shift 2 ;;
    --pa) pa=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    *) fail "unknown option $1" ;;
  esac
done
usage="usage: $0 (--netlist FILE | --rtl LIST) --out DIR [--trial] [--test NAME] [--seed N] [--sets N --pa N] [--jobs N]"
[[ -n $out && ( -n $netlist || -n $rtl_list ) && ! ( -n $netlist && -n $rtl_list ) ]] || fail "$usage"
# The copy drops the DUT's parameters, so the RTL runs only as the trial
# block, whose defaults are the reduced size. make test runs the top's RTL.
[[ -z $rtl_list || $trial -eq 1 ]] || fail "--rtl runs the trial block only, so it needs --trial"
command -v poppy > /dev/null || fail "poppy is not on PATH"

repo=$(pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)

# DESIGN
# A netlist runs with the kit's TT cell models. A file list of the RTL, named
# from the repository root, runs the same testbench on the RTL instead.
design=()
if [[ -n $netlist ]]; then
  [[ -s $netlist ]] || fail "netlist $netlist not found; synthesize it first"
  [[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set, so the kit's cell models cannot be found"
  netlist=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")
  cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
  design=("$repo/rtl/pkg/ia_llc_pkg.sv" "$repo/rtl/pkg/ia_host_pkg.sv" "$cell_dir"/asap7sc7p5t_*_RVT_TT_*.v
          "$cell_dir/empty.v" "$netlist")
else
  [[ -s $repo/$rtl_list ]] || fail "file list $rtl_list not found"
  while read -r file; do
    [[ $file == [-+]* ]] && fail "option $file in $rtl_list; only file names are taken"
    design+=("$repo/$file")
  done < <(grep -v -E '^[[:space:]]*($|#|//)' "$repo/$rtl_list")
fi

# The trial block is synthesized at the reduced size and has one memory port,
# so a wrapper gives it the top's ports in the testbench.
dut=ia_llc_top
if [[ $trial -eq 1 ]]; then
  [[ $sets -eq 256 && $pa -eq 37 ]] || fail "the trial block has 256 sets and 37 address bits, not $sets and $pa"
  dut=tb_trial_wrap
  design+=("$repo/dv/top/tb_trial_wrap.sv")
fi

# TESTBENCH COPY
# The netlist has no RAM wrappers for the backdoor to reach, so the copy keeps
# the exported names and makes every backdoor call stop the run. The DUT is
# instantiated without parameters, which synthesis has already applied.
tb=$out/tb_top_netlist.sv
awk -v dut="$dut" '
  /^`ifndef SYNTHESIS/ { backdoor = 1; print; next }
  backdoor && /^`endif/ { backdoor = 0; print; next }
  backdoor {
    if ($0 ~ /^[[:space:]]*(export|localparam)/) { print; next }
    if ($0 ~ /^[[:space:]]*(task|function) automatic/) {
      print
      print "    $fatal(1, \"backdoor call in a netlist run\");"
      if ($0 ~ /function automatic int /) print "    return 0;"
      body = 1
      next
    }
    if (body && $0 ~ /^[[:space:]]*end(task|function)/) { print; body = 0 }
    next
  }
  /^[[:space:]]*ia_llc_top #\(/ { skip_params = 1; next }
  skip_params && /^[[:space:]]*\) u_dut \(/ { print "  " dut " u_dut ("; skip_params = 0; next }
  skip_params { next }
  { print }
' "$repo/dv/top/tb_top.sv" > "$tb"
grep -q "^  $dut u_dut (" "$tb" || fail "the DUT instance was not found in dv/top/tb_top.sv"
[[ $(grep -c 'backdoor call in a netlist run' "$tb") -ge 1 ]] || fail "no backdoor task was replaced"

macro_models=()
while read -r model; do
  [[ -z $model || $model == \#* ]] && continue
  macro_models+=("$repo/$model")
done < "$macro_list"

# BUILD
env_dir=$repo/dv/env
tests=("$env_dir"/tests/*.cpp)
echo "building the top-level testbench on ${netlist:-$rtl_list} ($dut) into $out"
start=$(date +%s)
set +e
(cd "$out" && poppy verilate --cc --exe --build -j "$jobs" --Mdir "$out/obj" -o tb_top \
  --top-module tb_top -GSetsPerSlice="$sets" -GPaWidth="$pa" \
  --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-O1 -std=c++17 -DIA_SETS_PER_SLICE=$sets -DIA_PA_WIDTH=$pa -I$env_dir -I$repo/sw" \
  "-I$repo/rtl/common" "${design[@]}" "${macro_models[@]}" "$tb" \
  "$env_dir/ia_main.cpp" "$env_dir/ia_tb.cpp" "$env_dir/ia_golden.cpp" "$env_dir/ia_axi_client.cpp" \
  "$env_dir/ia_mem_model.cpp" "$env_dir/ia_host_model.cpp" "$env_dir/ia_traffic.cpp" \
  "$env_dir/ia_test_util.cpp" "$env_dir/ia_part_model.cpp" "${tests[@]}") > "$out/build.log" 2>&1
status=$?
set -e
echo "build took $(( $(date +%s) - start )) s"
[[ $status -eq 0 ]] || fail "the build failed, see $out/build.log"

# RUN
# The same plusargs as the RTL runs, so flops start from random values.
mkdir -p "$out/logs"
log=$out/logs/$test_name.$seed.log
start=$(date +%s)
set +e
(cd "$out/logs" && "$out/obj/tb_top" +test="$test_name" +seed="$seed" +verilator+rand+reset+2 \
  +verilator+seed+"$seed" +case_dir="$repo/dv/tests/cases") > "$log" 2>&1
status=$?
set -e
line=$(grep -E '^TEST ' "$log" | tail -n 1 || true)
echo "run took $(( $(date +%s) - start )) s, exit $status"
echo "${line:-TEST $test_name seed $seed: FAIL no result line}"
[[ $status -eq 0 && $line == *": PASS"* ]] || fail "the netlist did not pass $test_name, see $log"
