# Equivalence step of pnr.sh, which sources this file after setting top,
# libs, threads, out, repo, synth_dir, netlist and routed.
#
# Each unit is proved against the RTL in a job of its own, from the same
# hierarchical netlist. Units whose instances sit in the top (ia_fe,
# ia_slice, ia_host_port, ia_cfg, ia_quota and the glue) take the top with
# the kept modules beside them as boxes, so that parameters and the reset
# synchronizer reach them as in the block. Deeper units are proved alone,
# one job for each set of parameters, in a wrapper that gives the RTL module
# the parameters of its place and the netlist module its ports. The block
# job takes the whole top with no box, which is the one job that the stages
# of synthesis fit as hints. Only exit 0 passes.

# UNITS
# Proved bottom up; a unit's kept submodules are boxes in its job.
eq_units_default="fe_rob fe_rd fe_wr fe_port fe_xbar fe slice host cfg quota glue block"

declare -A eq_module=(
  [block]=$top
  [glue]=$top
  [fe]=ia_fe
  [slice]=ia_slice
  [host]=ia_host_port
  [cfg]=ia_cfg
  [quota]=ia_quota
  [fe_port]=ia_fe_port
  [fe_rd]=ia_fe_rd
  [fe_rob]=ia_fe_rob
  [fe_wr]=ia_fe_wr
  [fe_xbar]=ia_fe_xbar
)

# Wall budget of each job in seconds; PNR_EQ_BUDGET overrides them all.
# The front end's job spent 120 s before it compared a point, so it gets
# half an hour, and the block with the front end and the slice together an
# hour.
declare -A eq_budget=(
  [block]=3600
  [glue]=120
  [fe]=1800
  [slice]=900
  [host]=300
  [cfg]=600
  [quota]=120
  [fe_port]=60
  [fe_rd]=120
  [fe_rob]=120
  [fe_wr]=300
  [fe_xbar]=300
)

eq_tool_dir=$repo/tools

eq_lib_args() {
  printf -- '--lib %s\n' "${libs[@]}"
}

eq_liberty_line() {
  printf 'liberty_files: [%s]\n' "$(printf "'%s', " "${libs[@]}" | sed 's/, $//')"
}

# Writes the reference of the design whose top is $2 into $1/in, with the
# modules after it boxed; extra sources come from EQ_EXTRA_SOURCES.
eq_reference() {
  local dir=$1 ref_top=$2 boxed=("${@:3}") box_args=() unit
  for unit in "${boxed[@]}"; do box_args+=(--blackbox "$unit"); done
  # shellcheck disable=SC2046
  gatesyn ref --top "$ref_top" "${box_args[@]}" $(eq_lib_args) --threads "$threads" \
    --findings "$dir/findings.txt" -o "$dir/in/ref.v" -I "$repo/rtl/common" \
    $(sed "s#^#$repo/#" "$synth_dir/sources.txt") ${EQ_EXTRA_SOURCES:-} > "$dir/ref.log" 2>&1
}

# Runs eqcheck in $1 on in/ref.v and in/net.v, with top $2, and appends a
# line with the verdict, time and memory to the step's result file.
eq_run() {
  local dir=$1 name=$2 job_top=$3 budget=$4
  # Where the reference holds an x that the RTL leaves open, the netlist may
  # take any value there, as gatesyn ref advises; the result line names it.
  local golden_x=free
  if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$dir/findings.txt"; then
    golden_x=dont_care
  fi
  local hints=""
  [[ -d $dir/in/stages ]] && hints="hints: ['in/stages']"
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - 'in/net.v'"
    echo "verilog_design1_top: '$job_top'"
    echo "verilog_design2_top: '$job_top'"
    eq_liberty_line
    echo "mode: replace"
    echo "reset: {rst_ni: 0}"
    echo "reset_cycles: 3"
    echo "coarse_cells: true"
    echo "control_rule: off"
    echo "golden_x: $golden_x"
    echo "clock: ['clk_i']"
    [[ -n $hints ]] && echo "$hints"
    echo "threads: $threads"
    echo "budget_wall_s: $budget"
    echo "report_json: 'report.json'"
    echo "log_file: 'eqcheck.log'"
    echo "trace_vcd: 'difference.vcd'"
  } > "$dir/job.yaml"
  local start=$SECONDS status=0
  (cd "$dir" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
  local summary
  summary=$(python3 - "$dir/report.json" <<'EOF'
import json, sys
try:
    report = json.load(open(sys.argv[1]))
except (OSError, ValueError):
    print("no report")
    sys.exit()
resources = report.get("resources", {})
line = f"{report.get('verdict', '?')}, {resources.get('peak_rss_mb', '?')} MB"
differences = report.get("comparison", {}).get("differences", [])
if differences:
    line += ", first difference: " + json.dumps(differences[0])[:300]
print(line)
EOF
  )
  local x_note=""
  [[ $golden_x == dont_care ]] && x_note=", golden_x dont_care"
  printf '%-32s exit %s after %s s, %s%s\n' "equivalence, $name" "$status" "$((SECONDS - start))" \
    "$summary" "$x_note" | tee -a "$out/eq/result.txt"
  [[ $status -eq 0 ]]
}

# A unit whose instances sit in the top: the top with the kept modules
# beside the unit boxed. With no unit named, the whole block with no box.
run_eq_top_job() {
  local name=$1 candidate=$2 unit=$3 budget=$4
  local dir=$out/eq/$name boxed=""
  rm -rf "$dir"
  mkdir -p "$dir/in"
  if [[ -n $unit ]]; then
    boxed=$(python3 "$eq_tool_dir/eq_boxes.py" --netlist "$candidate" --top "$top" --reference - \
      --output - --list-frontier "$unit") ||
      { echo "equivalence, $name: $unit has no module of its own in the netlist" | tee -a "$out/eq/result.txt"; return 1; }
  fi
  # shellcheck disable=SC2086
  eq_reference "$dir" "$top" $boxed ||
    { echo "equivalence, $name: no reference, see $dir/ref.log" | tee -a "$out/eq/result.txt"; return 1; }
  # shellcheck disable=SC2086
  python3 "$eq_tool_dir/eq_boxes.py" --netlist "$candidate" --top "$top" --reference "$dir/in/ref.v" \
    --output "$dir/in/net.v" $boxed > "$dir/boxes.txt" 2>&1 ||
    { echo "equivalence, $name: the boxes do not pair, see $dir/boxes.txt" | tee -a "$out/eq/result.txt"; return 1; }
  # The stages of the whole block fit only a job without boxes.
  [[ -z $boxed ]] && cp -r "$synth_dir/stages" "$dir/in/stages"
  eq_run "$dir" "$name" "$top" "$budget"
}

# A deeper unit: one job for each module that the netlist builds for it.
run_eq_unit_jobs() {
  local name=$1 candidate=$2 unit=$3 budget=$4
  local dir=$out/eq/$name
  rm -rf "$dir"
  mkdir -p "$dir/in"
  local boxed
  boxed=$(python3 "$eq_tool_dir/eq_boxes.py" --netlist "$candidate" --top "$top" --reference - \
    --output - --list-frontier "$unit") ||
    { echo "equivalence, $name: $unit has no module of its own in the netlist" | tee -a "$out/eq/result.txt"; return 1; }
  # The places and parameters of the unit come from a reference of the top
  # in which it is a box.
  eq_reference "$dir" "$top" "$unit" ||
    { echo "equivalence, $name: no reference, see $dir/ref.log" | tee -a "$out/eq/result.txt"; return 1; }
  python3 "$eq_tool_dir/eq_wrap.py" --netlist "$candidate" --top "$top" --reference "$dir/in/ref.v" \
    --unit "$unit" --wrapper eq_unit --output "$dir" > "$dir/variants.txt" 2>&1 ||
    { echo "equivalence, $name: no wrappers, see $dir/variants.txt" | tee -a "$out/eq/result.txt"; return 1; }
  local failed=0 variant place vdir
  while read -r variant place; do
    vdir=$dir/$variant
    mkdir -p "$vdir/in"
    # shellcheck disable=SC2086
    EQ_EXTRA_SOURCES=$vdir/wrapper_ref.sv eq_reference "$vdir" eq_unit $boxed ||
      { echo "equivalence, $name $variant: no reference, see $vdir/ref.log" | tee -a "$out/eq/result.txt"; failed=1; continue; }
    # shellcheck disable=SC2086
    python3 "$eq_tool_dir/eq_boxes.py" --netlist "$vdir/wrapped_net.v" --top eq_unit \
      --reference "$vdir/in/ref.v" --output "$vdir/in/net.v" $boxed > "$vdir/boxes.txt" 2>&1 ||
      { echo "equivalence, $name $variant: the boxes do not pair, see $vdir/boxes.txt" | tee -a "$out/eq/result.txt"; failed=1; continue; }
    rm -f "$vdir/wrapped_net.v"
    eq_run "$vdir" "$name $place" eq_unit "$budget" || failed=1
  done < "$dir/variants.txt"
  return $failed
}

run_eqcheck() {
  [[ -s $netlist ]] || fail "no netlist $netlist; run the synth step first"
  mkdir -p "$out/eq"
  rm -f "$out/eq/result.txt"
  local failed=0 kind candidate job budget
  for kind in ${PNR_EQ_NETLISTS:-synth routed}; do
    case $kind in
      synth) candidate=$netlist ;;
      routed)
        candidate=$routed
        [[ -s $candidate ]] || { echo "equivalence, routed: no $candidate" | tee -a "$out/eq/result.txt"; failed=1; continue; }
        ;;
      *) fail "the netlists are synth and routed, not $kind" ;;
    esac
    for job in ${PNR_EQ_UNITS:-$eq_units_default}; do
      [[ -n ${eq_module[$job]:-} ]] || fail "unknown unit $job"
      budget=${PNR_EQ_BUDGET:-${eq_budget[$job]}}
      case $job in
        block) run_eq_top_job "$kind-$job" "$candidate" "" "$budget" || failed=1 ;;
        glue | fe | slice | host | cfg | quota) run_eq_top_job "$kind-$job" "$candidate" "${eq_module[$job]}" "$budget" || failed=1 ;;
        *) run_eq_unit_jobs "$kind-$job" "$candidate" "${eq_module[$job]}" "$budget" || failed=1 ;;
      esac
    done
  done
  [[ $failed -eq 0 ]] || fail "an equivalence job did not pass"
}
