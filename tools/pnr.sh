#!/usr/bin/env bash
set -euo pipefail

fail() {
  echo "pnr.sh: $*" >&2
  exit 1
}

# OPTIONS
top=ia_llc_pnr_top
out=""
stage=finish
rtl_list=rtl/ia_llc_pnr.f
macro_list=rtl/macros/macros.f
config=syn/pnr/config.mk
sdc=syn/ia_llc.sdc
effort=medium
threads=2
steps="synth layout report eqcheck gatesim"

while [[ $# -gt 0 ]]; do
  case $1 in
    --top) top=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --stage) stage=$2; shift 2 ;;
    --rtl-list) rtl_list=$2; shift 2 ;;
    --macro-list) macro_list=$2; shift 2 ;;
    --config) config=$2; shift 2 ;;
    --sdc) sdc=$2; shift 2 ;;
    --effort) effort=$2; shift 2 ;;
    --threads) threads=$2; shift 2 ;;
    --steps) steps=$2; shift 2 ;;
    *) fail "unknown option $1" ;;
  esac
done
[[ -n $out ]] || fail "usage: $0 --out DIR [--stage route|finish] [--steps 'synth layout report eqcheck gatesim'] [--threads N]"
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set, so the flow and the ASAP7 platform cannot be found"
for file in "$rtl_list" "$macro_list" "$config" "$sdc"; do
  [[ -f $file ]] || fail "$file not found"
done
command -v gatesyn > /dev/null || fail "gatesyn is not on PATH"
command -v laypnr > /dev/null || fail "laypnr is not on PATH"

mkdir -p "$out"
out=$(cd "$out" && pwd)
repo=$(pwd)
synth_dir=$out/synth
flow_dir=$out/flow
netlist=$synth_dir/netlist.v

# LIBRARIES
# Slow corner, regular threshold voltage, macros last as in make synth.
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
macro_names=()
while read -r model; do
  [[ -z $model || $model == \#* ]] && continue
  [[ -f $model ]] || fail "macro model $model (from $macro_list) not found"
  name=$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$model" | head -n 1)
  [[ -n $name ]] || fail "no module in $model"
  macro_names+=("$name")
done < "$macro_list"
macro_libs=()
for name in "${macro_names[@]}"; do
  macro_libs+=("$lib_dir/$name.lib")
done
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  [[ -f $lib ]] || fail "library $lib not found"
done
dont_use=('*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*')

# SYNTHESIS
# The file list is read as it is, the macro models excepted, and the design
# is flattened for the layout. The inner stages go to synth/stages for the
# equivalence check.
run_synth() {
  mkdir -p "$synth_dir"
  grep -v -E '^[[:space:]]*($|#|//|[-+])' "$rtl_list" | grep -v '^rtl/macros/' > "$synth_dir/sources.txt"
  local args=(-top "$top" -out "$synth_dir" -sdc "$sdc" -sources "$synth_dir/sources.txt"
              -effort "$effort" -threads "$threads" -include rtl/common -reset rst_ni)
  local lib cell
  for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do args+=(-lib "$lib"); done
  for cell in "${dont_use[@]}"; do args+=(-dont_use "$cell"); done

  rm -f "$synth_dir"/{results,cells,paths,endpoints,estimate,memories,design_rules}.txt "$netlist"
  rm -rf "$synth_dir/stages" "$synth_dir/words.v"
  echo "synthesis of $top into $synth_dir"
  local start status
  start=$(date +%s)
  set +e
  PNR_STAGES=$synth_dir/stages PNR_WORDS=$synth_dir/words.v gatesyn tools/pnr_synth.tcl "${args[@]}" > "$synth_dir/synth.log" 2>&1
  status=$?
  set -e
  echo "$(( $(date +%s) - start ))" > "$synth_dir/seconds.txt"
  grep -E '^(ERROR|Warning)|FLOW-04[0-2]' "$synth_dir/synth.log" || true
  [[ $status -eq 0 ]] || fail "synthesis exited with $status, see $synth_dir/synth.log"
  [[ -s $netlist ]] || fail "synthesis wrote no netlist"
  [[ -s $synth_dir/words.v ]] || fail "synthesis wrote no word-level reference (FLOW-057 in $synth_dir/synth.log tells why)"
}

# LAYOUT
# The flow takes the netlist as it is, and every stage runs in laypnr. The
# second call marks the copied netlist and constraints as old, so a later run
# starts at the first stage that is out of date.
run_layout() {
  [[ -s $netlist ]] || fail "no netlist $netlist; run the synth step first"
  mkdir -p "$flow_dir"
  local results=$flow_dir/results/asap7/ia_llc_pnr/base
  local flow_args=(-f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$repo/$config" "WORK_HOME=$flow_dir"
                   "OPENROAD_EXE=$(command -v laypnr)" "SYNTH_NETLIST_FILES=$netlist"
                   "NUM_CORES=$threads")
  # The flow's own synthesis stage writes 1_synth.odb anew on every call,
  # which would restart the layout from the floorplan, so it runs only when
  # the netlist or the constraints are newer than that database.
  local redo_synth=0
  [[ -s $results/1_synth.odb && $results/1_synth.odb -nt $netlist && $results/1_synth.odb -nt $sdc ]] ||
    redo_synth=1
  local start status
  start=$(date +%s)
  echo "layout of $top to stage $stage in $flow_dir"
  set +e
  (cd "$flow_dir" && { [[ $redo_synth -eq 0 ]] || make "${flow_args[@]}" synth; } && \
    make "${flow_args[@]}" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" "$stage") \
    > "$flow_dir/flow.log" 2>&1
  status=$?
  set -e
  echo "$(( $(date +%s) - start ))" > "$flow_dir/seconds.txt"
  [[ $status -eq 0 ]] || fail "the flow exited with $status, see $flow_dir/flow.log and $flow_dir/logs"
}

# REPORT
# A missing report, stage or figure fails the step, and so does any unrouted
# net, router DRC violation or negative slack.
worst_slack() {
  local file=$1
  [[ -s $file ]] || fail "timing report $file is missing or empty"
  awk '/^Startpoint/ { exit } /^---/ { rows = 1; next } NF == 0 { rows = 0 }
       rows { print ($NF ~ /^\(/) ? $(NF - 1) : $NF }' "$file" |
    sort -g | head -n 1
}

run_report() {
  local results=$flow_dir/results/asap7/ia_llc_pnr/base
  local reports=$flow_dir/reports/asap7/ia_llc_pnr/base
  local db sdc
  case $stage in
    finish) db=6_final.odb; sdc=6_final.sdc ;;
    route) db=5_route.odb; sdc=5_route.sdc ;;
    *) fail "the report needs the route or finish stage, not $stage" ;;
  esac
  [[ -s $results/$db ]] || fail "no $results/$db; the layout did not reach $stage"
  local summary=$out/summary.txt
  rm -f "$summary" "$out"/paths_*.txt
  (cd "$flow_dir" && make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$repo/$config" "WORK_HOME=$flow_dir" \
     "OPENROAD_EXE=$(command -v laypnr)" "SYNTH_NETLIST_FILES=$netlist" NUM_CORES="$threads" run \
     "RUN_SCRIPT=$repo/syn/pnr/report.tcl" RUN_LOG_NAME_STEM=7_summary \
     "PNR_REPORT_DB=$db" "PNR_REPORT_SDC=$sdc" "PNR_REPORT_FILE=$summary" "PNR_REPORT_PATHS=$out/paths") \
     > "$out/report.log" 2>&1 || fail "the summary run failed, see $out/report.log"
  [[ -s $summary ]] || fail "the summary run wrote no $summary"

  value() {
    local found
    found=$(sed -n "s/^$1 //p" "$summary" | head -n 1)
    [[ -n $found ]] || fail "$summary has no '$1' line"
    echo "$found"
  }

  local drc_report=$reports/5_route_drc.rpt
  [[ -f $drc_report ]] || fail "no router DRC report $drc_report"
  local drc drc_log
  drc=$(grep -c '^violation type' "$drc_report" || true)
  local route_log=$flow_dir/logs/asap7/ia_llc_pnr/base/5_2_route.log
  [[ -f $route_log ]] || fail "no router log $route_log"
  drc_log=$(grep -o 'Number of violations = [0-9]*' "$route_log" | tail -n 1 | awk '{ print $NF }')
  [[ -n $drc_log ]] || fail "$route_log gives no count of violations"
  [[ $drc_log -eq $drc ]] || fail "the router log counts $drc_log violations and $drc_report $drc"

  local synth_seconds=none flow_seconds=none
  [[ -f $synth_dir/seconds.txt ]] && synth_seconds=$(cat "$synth_dir/seconds.txt")
  [[ -f $flow_dir/seconds.txt ]] && flow_seconds=$(cat "$flow_dir/seconds.txt")

  local gds=none
  [[ -s $results/6_final.gds ]] && gds=$results/6_final.gds

  local bad=0 corner check slack part
  {
    printf '%-40s %s\n' "stage" "$stage ($db, $(value parasitics) parasitics)"
    printf '%-40s %s\n' "synthesized cells" "$(sed -n 's/^cells //p' "$synth_dir/results.txt")"
    printf '%-40s %s\n' "standard cells in the layout" "$(value standard_cells)"
    printf '%-40s %s\n' "macros" "$(value macros)"
    printf '%-40s %s\n' "fill, tap and decap cells" "$(value physical_cells)"
    printf '%-40s %s um\n' "die" "$(value die | sed 's/ / x /')"
    printf '%-40s %s of %s\n' "unrouted signal nets" "$(value unrouted_nets)" "$(value signal_nets)"
    printf '%-40s %s\n' "router DRC violations" "$drc"
    for corner in WC BC; do
      for check in setup hold; do
        slack=$(worst_slack "$out/paths_${corner}_${check}.txt")
        [[ -n $slack ]] || fail "no path in $out/paths_${corner}_${check}.txt"
        printf '%-40s %s ps\n' "worst $check slack, $corner" "$slack"
        awk -v s="$slack" 'BEGIN { exit !(s < 0) }' && bad=1
        for part in internal inputs outputs; do
          printf '%-40s %s ps\n' "  $part" "$(worst_slack "$out/paths_${corner}_${check}_${part}.txt")"
        done
      done
    done
    printf '%-40s %s s synthesis, %s s layout\n' "run time" "$synth_seconds" "$flow_seconds"
    printf '%-40s %s\n' "GDS" "$gds"
  } > "$out/result.txt"
  cat "$out/result.txt"
  [[ $(value unrouted_nets) -eq 0 ]] || bad=1
  [[ $drc -eq 0 ]] || bad=1
  [[ $bad -eq 0 ]] || fail "the layout has unrouted nets, DRC violations or negative slack"
}

# EQUIVALENCE
# eqcheck refuses inputs in its own folder and paths through links, so each
# job runs in a real folder with copies of its inputs one folder below. Only
# exit 0 passes. Three jobs:
#   words        the synthesized netlist against synthesis's word-level
#                reference, registers paired one to one, control rule on
#   rtl          the synthesized netlist against gatesyn ref's reading of the
#                RTL after reset, registers free, control rule off
#   routed       the routed netlist against the same word-level reference as
#                the first job, registers paired, control rule on
# With free registers the checker finds no partner of its own in the RTL
# reference for the reset synchronizer's second flop, so the control rule
# cannot be met in the rtl job. That rule is checked in the paired jobs,
# where every flop has a partner by name.
eq_budget=${PNR_EQ_BUDGET:-2400}

eq_libs_line() {
  local lib first=1
  printf 'liberty_files: ['
  for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
    [[ $first -eq 1 ]] || printf ', '
    printf "'%s'" "$lib"
    first=0
  done
  echo "]"
}

run_eq_job() {
  local name=$1 kind=$2 candidate=$3 dir=$out/eq/$1
  rm -rf "$dir"
  mkdir -p "$dir/in"
  cp "$candidate" "$dir/in/net.v"
  cp -r "$synth_dir/stages" "$dir/in/stages"
  {
    echo "input_paths:"
    case $kind in
      words)
        cp "$synth_dir/words.v" "$dir/in/words.v"
        echo "  - 'in/words.v'"
        echo "  - 'in/net.v'"
        ;;
      rtl)
        cp "$out/eq/ref.v" "$out/eq/ref.v.boxes" "$dir/in/"
        echo "  - ['in/ref.v', 'in/ref.v.boxes']"
        echo "  - ['in/net.v', 'in/ref.v.boxes']"
        ;;
    esac
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    eq_libs_line
    case $kind in
      words)
        echo "registers: paired"
        echo "coarse_cells: words"
        echo "controls: plain"
        ;;
      rtl)
        echo "mode: reset"
        echo "reset: {rst_ni: 0}"
        echo "reset_cycles: 3"
        echo "coarse_cells: true"
        echo "control_rule: off"
        ;;
    esac
    echo "golden_x: free"
    echo "clock: ['clk_i']"
    echo "hints: ['in/stages']"
    echo "threads: $threads"
    echo "budget_wall_s: $eq_budget"
    echo "report_json: 'report.json'"
    echo "log_file: 'eqcheck.log'"
  } > "$dir/job.yaml"
  local start status
  start=$(date +%s)
  set +e
  (cd "$dir" && eqcheck --config job.yaml > run.log 2>&1)
  status=$?
  set -e
  printf '%-40s exit %s after %s s (%s)\n' "equivalence, $name" "$status" \
    "$(( $(date +%s) - start ))" "$dir/run.log" | tee -a "$out/eq/result.txt"
  grep -o 'Verdict: .*' "$dir/run.log" | tail -n 1 | cut -c 1-400 | tee -a "$out/eq/result.txt" || true
  return "$status"
}

run_eqcheck() {
  command -v eqcheck > /dev/null || fail "eqcheck is not on PATH"
  [[ -s $netlist && -d $synth_dir/stages ]] || fail "no netlist with stages in $synth_dir; run the synth step first"
  [[ -s $synth_dir/words.v ]] || fail "no word-level reference $synth_dir/words.v; run the synth step first"
  local flow_netlist=$flow_dir/results/asap7/ia_llc_pnr/base/6_final.v
  local jobs=${PNR_EQ_JOBS:-words rtl routed}
  mkdir -p "$out/eq"
  rm -f "$out/eq/result.txt"
  local failed=0 job
  for job in $jobs; do
    case $job in
      words) run_eq_job words words "$netlist" || failed=1 ;;
      rtl)
        local lib_args=() lib
        for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do lib_args+=(--lib "$lib"); done
        gatesyn ref --top "$top" "${lib_args[@]}" -I rtl/common --threads "$threads" \
          --findings "$out/eq/findings.txt" -o "$out/eq/ref.v" $(cat "$synth_dir/sources.txt") \
          > "$out/eq/ref.log" 2>&1 || fail "the reference could not be written, see $out/eq/ref.log"
        run_eq_job rtl rtl "$netlist" || failed=1
        ;;
      routed)
        if [[ -s $flow_netlist ]]; then
          run_eq_job routed words "$flow_netlist" || failed=1
        else
          echo "equivalence, routed: no $flow_netlist, so the routed netlist is not checked" | tee -a "$out/eq/result.txt"
          failed=1
        fi
        ;;
      *) fail "unknown equivalence job $job" ;;
    esac
  done
  [[ $failed -eq 0 ]] || fail "an equivalence check did not pass"
}

# GATE-LEVEL RESET
# Poppy runs syn/gate/ia_gate_reset_tb.sv on each netlist with the kit's cell
# models, timing off, from unknown flops and macro contents. Only exit 0 with
# the testbench's pass line passes.
gate_tb=syn/gate/ia_gate_reset_tb.sv

run_gate_job() {
  local name=$1 netlist_file=$2 dir=$out/gate/$1
  local cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
  local models=("$cell_dir"/asap7sc7p5t_*_RVT_TT_*.v "$cell_dir/empty.v")
  local macro_models=() model
  while read -r model; do
    [[ -z $model || $model == \#* ]] && continue
    macro_models+=("$repo/$model")
  done < "$macro_list"
  rm -rf "$dir"
  mkdir -p "$dir"
  local start status
  start=$(date +%s)
  set +e
  (cd "$dir" && timeout 1800 poppy sim -nospecify "$repo/rtl/pkg/ia_llc_pkg.sv" "${models[@]}" \
     "${macro_models[@]}" "$netlist_file" "$repo/$gate_tb" --top ia_gate_reset_tb > sim.log 2>&1)
  status=$?
  set -e
  local verdict=FAIL
  [[ $status -eq 0 ]] && grep -q '^GATE RESET: PASS' "$dir/sim.log" && verdict=PASS
  printf '%-40s %s, exit %s after %s s (%s)\n' "reset from X, $name netlist" "$verdict" "$status" \
    "$(( $(date +%s) - start ))" "$dir/sim.log" | tee -a "$out/gate/result.txt"
  [[ $verdict == PASS ]]
}

run_gatesim() {
  command -v poppy > /dev/null || fail "poppy is not on PATH"
  [[ -f $gate_tb ]] || fail "$gate_tb not found"
  [[ -s $netlist ]] || fail "no netlist $netlist; run the synth step first"
  local flow_netlist=$flow_dir/results/asap7/ia_llc_pnr/base/6_final.v
  mkdir -p "$out/gate"
  rm -f "$out/gate/result.txt"
  local failed=0
  run_gate_job synthesized "$netlist" || failed=1
  if [[ -s $flow_netlist ]]; then
    run_gate_job routed "$flow_netlist" || failed=1
  else
    echo "reset from X, routed netlist: no $flow_netlist, so the routed netlist is not simulated" | tee -a "$out/gate/result.txt"
    failed=1
  fi
  [[ $failed -eq 0 ]] || fail "a gate-level reset run did not pass"
}

# The report, the equivalence check and the gate-level run all go ahead when
# another fails, and the script fails after them.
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
