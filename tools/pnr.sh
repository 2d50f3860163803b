#!/usr/bin/env bash
set -euo pipefail

fail() {
  echo "pnr.sh: $*" >&2
  exit 1
}

# OPTIONS
out=""
stage=finish
threads=2
steps="synth layout report eqcheck gatesim"
while [[ $# -gt 0 ]]; do
  case $1 in
    --out) out=$2; shift 2 ;;
    --stage) stage=$2; shift 2 ;;
    --threads) threads=$2; shift 2 ;;
    --steps) steps=$2; shift 2 ;;
    *) fail "unknown option $1" ;;
  esac
done
[[ -n $out ]] || fail "usage: $0 --out DIR [--stage route|finish] [--threads N] [--steps 'synth layout report eqcheck gatesim']"
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set"

top=ia_llc_pnr_top
units=(ia_fe ia_slice ia_host_port ia_cfg ia_quota ia_fe_port ia_fe_rd ia_fe_wr ia_fe_rob ia_fe_xbar)
config=syn/pnr/config.mk
sdc=syn/ia_llc.sdc
repo=$(pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
synth_dir=$out/synth
flow_dir=$out/flow
netlist=$synth_dir/netlist.v
results=$flow_dir/results/asap7/ia_llc_pnr/base
case $stage in
  finish) routed=$results/6_final.v ;;
  route) routed=$results/5_route.v ;;
  *) fail "the stage is route or finish, not $stage" ;;
esac

# LIBRARIES
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=("$lib_dir"/asap7sc7p5t_{AO_RVT_SS_nldm_211120.lib.gz,INVBUF_RVT_SS_nldm_220122.lib.gz,OA_RVT_SS_nldm_211120.lib.gz,SEQ_RVT_SS_nldm_220123.lib,SIMPLE_RVT_SS_nldm_211120.lib.gz})
macro_models=()
while read -r model; do
  [[ -z $model || $model == \#* ]] && continue
  macro_models+=("$repo/$model")
  libs+=("$lib_dir/$(basename "$model" .sv).lib")
done < rtl/macros/macros.f
for lib in "${libs[@]}"; do
  [[ -f $lib ]] || fail "library $lib not found"
done

# SYNTHESIS
# The units of the top and the front end's parts stay modules of their own,
# so that the equivalence check can take them one at a time.
run_synth() {
  mkdir -p "$synth_dir"
  grep -v -E '^[[:space:]]*($|#|//|[-+])' rtl/ia_llc_pnr.f | grep -v '^rtl/macros/' > "$synth_dir/sources.txt"
  local args=(-top "$top" -out "$synth_dir" -sdc "$sdc" -sources "$synth_dir/sources.txt" -effort medium
              -threads "$threads" -include rtl/common -reset rst_ni)
  local lib unit cell
  for lib in "${libs[@]}"; do args+=(-lib "$lib"); done
  for unit in "${units[@]}"; do args+=(-keep "$unit"); done
  for cell in '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'; do args+=(-dont_use "$cell"); done
  rm -rf "$netlist" "$synth_dir/stages"
  echo "synthesis of $top into $synth_dir"
  PNR_STAGES=$synth_dir/stages gatesyn tools/pnr_synth.tcl "${args[@]}" \
    > "$synth_dir/synth.log" 2>&1 || fail "synthesis failed, see $synth_dir/synth.log"
  # gatesyn notes that it reads -reference_pin as the clock at that pin,
  # which is what the constraints mean; any other SDC warning fails.
  if grep -E 'SDC-00[0-9]' "$synth_dir/synth.log" | grep -v 'reference_pin is read as the clock at that pin'; then
    fail "synthesis could not apply the constraints, see $synth_dir/synth.log"
  fi
  [[ -s $netlist ]] || fail "synthesis wrote no netlist"
}

# LAYOUT
# The flow's own synthesis stage only copies the netlist, but writes a new
# database on every call, so it runs only when the netlist or the
# constraints are newer, and the stages after it are told the copies are old.
flow() {
  (cd "$flow_dir" && make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$repo/$config" "WORK_HOME=$flow_dir" \
     "OPENROAD_EXE=$(command -v laypnr)" "SYNTH_NETLIST_FILES=$netlist" "NUM_CORES=$threads" \
     "$@")
}

run_layout() {
  [[ -s $netlist ]] || fail "no netlist $netlist; run the synth step first"
  mkdir -p "$flow_dir"
  if ! [[ $results/1_synth.odb -nt $netlist && $results/1_synth.odb -nt $sdc ]]; then
    flow synth > "$flow_dir/synth.log" 2>&1 || fail "the flow's synth stage failed, see $flow_dir/synth.log"
  fi
  echo "layout of $top to $stage in $flow_dir"
  flow -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" "$stage" > "$flow_dir/flow.log" 2>&1 ||
    fail "the flow failed, see $flow_dir/flow.log"
}

run_report() {
  local db=${routed##*/} status=0
  db=${db%.v}
  flow run "RUN_SCRIPT=$repo/syn/pnr/report.tcl" RUN_LOG_NAME_STEM=7_signoff \
    "PNR_REPORT_DB=$db.odb" "PNR_REPORT_SDC=$db.sdc" > "$out/report.log" 2>&1 || status=$?
  grep -A 20 '^stage ' "$out/report.log" || true
  local wiring=0
  flow run "RUN_SCRIPT=$repo/tools/pnr_wiring.tcl" RUN_LOG_NAME_STEM=7_wiring \
    "PNR_REPORT_DB=$db.odb" > "$out/wiring.log" 2>&1 || wiring=$?
  grep -E '^(wiring opens|wiring check)' "$out/wiring.log" || true
  [[ $status -eq 0 ]] || fail "sign-off checks failed, see $out/report.log"
  # A script that stops early without an error still exits 0.
  grep -q '^sign-off met$' "$out/report.log" || fail "sign-off gave no verdict, see $out/report.log"
  [[ $wiring -eq 0 ]] || fail "the wiring check failed, see $out/wiring.log"
  grep -q '^wiring met$' "$out/wiring.log" || fail "the wiring check gave no verdict, see $out/wiring.log"
}

# EQUIVALENCE
# shellcheck source=tools/pnr_eq.sh
source "$repo/tools/pnr_eq.sh"

# GATE-LEVEL RESET
run_gate_job() {
  local name=$1 file=$2 dir=$out/gate/$1
  local cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
  rm -rf "$dir"
  mkdir -p "$dir"
  local status=0
  (cd "$dir" && timeout 1800 poppy sim -nospecify "$repo/rtl/pkg/ia_llc_pkg.sv" "$repo/rtl/pkg/ia_host_pkg.sv" "$cell_dir"/asap7sc7p5t_*_RVT_TT_*.v \
     "$cell_dir/empty.v" "${macro_models[@]}" "$file" "$repo/syn/gate/ia_gate_reset_tb.sv" \
     --top ia_gate_reset_tb > sim.log 2>&1) || status=$?
  local verdict=FAIL
  [[ $status -eq 0 ]] && grep -q '^GATE RESET: PASS' "$dir/sim.log" && verdict=PASS
  printf '%-34s %s, exit %s\n' "reset from X, $name" "$verdict" "$status" | tee -a "$out/gate/result.txt"
  [[ $verdict == PASS ]]
}

# One top-level test of the harness on the synthesized netlist, through a
# wrapper that gives the block the top's ports.
run_gate_top() {
  local status=0 verdict=FAIL
  rm -rf "$out/gate/top"
  bash "$repo/tools/gate_top.sh" --netlist "$netlist" --trial --out "$out/gate/top" --test trial_smoke --seed 1 \
    --jobs "$threads" > "$out/gate/top.log" 2>&1 || status=$?
  [[ $status -eq 0 ]] && grep -q '^TEST trial_smoke seed 1 build [0-9/]*: PASS ' "$out/gate/top.log" && verdict=PASS
  printf '%-34s %s, exit %s\n' "trial_smoke, synthesized" "$verdict" "$status" | tee -a "$out/gate/result.txt"
  [[ $verdict == PASS ]]
}

run_gatesim() {
  mkdir -p "$out/gate"
  rm -f "$out/gate/result.txt"
  local failed=0
  run_gate_job synthesized "$netlist" || failed=1
  if [[ -s $routed ]]; then
    run_gate_job routed "$routed" || failed=1
  else
    echo "reset from X, routed: no $routed" | tee -a "$out/gate/result.txt"
    failed=1
  fi
  run_gate_top || failed=1
  [[ $failed -eq 0 ]] || fail "a gate-level run did not pass, see $out/gate/result.txt"
}

# The checks go on when one fails, and the script fails after them.
failed_steps=()
for step in $steps; do
  case $step in
    synth) run_synth ;;
    layout) run_layout ;;
    report) ( run_report ) || failed_steps+=(report) ;;
    eqcheck) ( run_eqcheck ) || failed_steps+=(eqcheck) ;;
    gatesim) ( run_gatesim ) || failed_steps+=(gatesim) ;;
    *) fail "unknown step $step" ;;
  esac
done
[[ ${#failed_steps[@]} -eq 0 ]] || fail "failed: ${failed_steps[*]}"
