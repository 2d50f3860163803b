#!/usr/bin/env bash
set -euo pipefail

fail() {
  echo "synth.sh: $*" >&2
  exit 1
}

# OPTIONS
top=""
out=""
unit=0
params=()
keeps=()
rtl_list=rtl/ia_llc.f
macro_list=rtl/macros/macros.f
sdc=syn/ia_llc.sdc
effort=medium
threads=$(nproc)
setup_margin=0

while [[ $# -gt 0 ]]; do
  case $1 in
    --top) top=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --unit) unit=1; shift ;;
    --param) [[ -n $2 ]] && params+=("$2"); shift 2 ;;
    --keep) [[ -n $2 ]] && keeps+=("$2"); shift 2 ;;
    --rtl-list) rtl_list=$2; shift 2 ;;
    --macro-list) macro_list=$2; shift 2 ;;
    --sdc) sdc=$2; shift 2 ;;
    --effort) effort=$2; shift 2 ;;
    --threads) threads=$2; shift 2 ;;
    --setup-margin) setup_margin=$2; shift 2 ;;
    *) fail "unknown option $1" ;;
  esac
done
[[ -n $top && -n $out ]] || fail "usage: $0 --top MODULE --out DIR [--unit] [--param NAME=VALUE].. [--keep MODULE].. [--rtl-list FILE] [--macro-list FILE] [--sdc FILE] [--effort E] [--threads N] [--setup-margin PS]"
[[ -f $sdc ]] || fail "constraints $sdc not found"
[[ $setup_margin =~ ^[0-9]+([.][0-9]+)?$ ]] || fail "setup margin $setup_margin is not a time in ps"
[[ -f $macro_list ]] || fail "macro list $macro_list not found"

# LIBRARIES
# Slow corner, regular threshold voltage. The first library sets the time unit
# (ps), so the macros, whose libraries are in ns, come last.
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set, so the ASAP7 platform cannot be found"
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
macro_libs=()
while read -r model; do
  [[ -z $model || $model == \#* ]] && continue
  [[ -f $model ]] || fail "macro model $model (from $macro_list) not found"
  name=$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$model" | head -n 1)
  [[ -n $name ]] || fail "no module in $model"
  macro_libs+=("$lib_dir/$name.lib")
done < "$macro_list"
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  [[ -f $lib ]] || fail "library $lib not found"
done

# The platform's own list of barred cells.
dont_use=('*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*')

# SOURCES
mkdir -p "$out"
sources=$out/sources.txt
libdirs=()
for dir in rtl/common rtl/cfg rtl/fe rtl/slice rtl/top; do
  [[ -d $dir ]] && libdirs+=("$dir")
done

packages() {
  ls rtl/pkg/ia_llc_pkg.sv
  ls rtl/pkg/*_pkg.sv rtl/*/*_pkg.sv 2>/dev/null | grep -v '^rtl/pkg/ia_llc_pkg.sv$' | sort -u
}

# Source files of a file list and of the lists it names. Options are dropped,
# and so are the macro models, since synthesis takes the macros from Liberty.
expand_list() {
  local list=$1 line
  [[ -f $list ]] || fail "file list $list not found"
  while read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    line=${line%%#*}
    read -r line <<< "$line" || true
    case $line in
      '') ;;
      "-f "*) [[ ${line#-f } == "$macro_list" ]] || expand_list "${line#-f }" ;;
      "-F "*) [[ ${line#-F } == "$macro_list" ]] || expand_list "$(dirname "$list")/${line#-F }" ;;
      [-+]*) ;;
      rtl/macros/*) ;;
      *) echo "$line" ;;
    esac
  done < "$list"
}

if [[ $unit -eq 1 ]]; then
  mapfile -t unit_files < <(ls rtl/*/"$top".sv 2>/dev/null)
  [[ ${#unit_files[@]} -eq 1 ]] || fail "expected one file rtl/*/$top.sv, found ${#unit_files[@]}"
  { packages; echo "${unit_files[0]}"; } > "$sources"
  use_libdirs=1
  # Only parameters that the unit declares are passed.
  declared=()
  for param in "${params[@]}"; do
    if grep -Eq "parameter[^;]*\\<${param%%=*}\\>" "${unit_files[0]}"; then
      declared+=("$param")
    fi
  done
  params=("${declared[@]}")
elif [[ -f $rtl_list ]]; then
  expand_list "$rtl_list" > "$sources"
  use_libdirs=0
else
  [[ -f rtl/top/$top.sv ]] || fail "$rtl_list not found and no rtl/top/$top.sv"
  { packages; echo "rtl/top/$top.sv"; } > "$sources"
  use_libdirs=1
fi

top_file=$(grep -l -E "^[[:space:]]*module[[:space:]]+$top\\>" $(cat "$sources") | head -n 1 || true)
[[ -n $top_file ]] || fail "no source in $sources declares module $top"
reset_args=()
if grep -q '\<rst_ni\>' "$top_file"; then
  reset_args=(-reset rst_ni)
fi

# SYNTHESIS
args=(-top "$top" -out "$out" -sdc "$sdc" -sources "$sources" -effort "$effort" -threads "$threads"
      -include rtl/common -setup_margin "$setup_margin" "${reset_args[@]}")
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do args+=(-lib "$lib"); done
for cell in "${dont_use[@]}"; do args+=(-dont_use "$cell"); done
for param in "${params[@]}"; do args+=(-param "$param"); done
for module in "${keeps[@]}"; do args+=(-keep "$module"); done
if [[ $use_libdirs -eq 1 ]]; then
  for dir in "${libdirs[@]}"; do args+=(-libdir "$dir"); done
fi

rm -f "$out"/{results,cells,paths,endpoints,estimate,memories,design_rules,flops}.txt "$out"/netlist.v
echo "synthesis of $top ${params[*]:-} into $out, setup margin $setup_margin ps"
start=$(date +%s)
set +e
gatesyn tools/synth.tcl "${args[@]}" > "$out/synth.log" 2>&1
status=$?
set -e
seconds=$(( $(date +%s) - start ))
grep -E '^(ERROR|Warning)|FLOW-04[0-2]' "$out/synth.log" || true
[[ $status -eq 0 ]] || fail "synthesis exited with $status, see $out/synth.log"

# REPORTS
tools/flops.sh "$out/cells.txt" "${cell_libs[@]}" "${macro_libs[@]}" > "$out/flops.txt"

field() {
  local file=$1 key=$2 value
  [[ -s $file ]] || fail "report $file is missing or empty"
  value=$(sed -n "s/^$key \\([-0-9.e+]*\\)\$/\\1/p" "$file" | head -n 1)
  [[ -n $value ]] || fail "report $file has no '$key' line"
  echo "$value"
}

cells=$(field "$out/results.txt" cells)
ideal_slack=$(field "$out/results.txt" "worst slack")
cpu_seconds=$(sed -n 's/^cpu \([0-9.]*\) s$/\1/p' "$out/results.txt")
[[ -n $cpu_seconds ]] || fail "report $out/results.txt has no 'cpu' line"
[[ -f $out/estimate.txt ]] || fail "report $out/estimate.txt is missing"
worst_path=$(sed -n 's/^Path from \(.*\) to \(.*\): starts at .*, slack \([-0-9.e+]*\)$/\3 \1 \2/p' "$out/estimate.txt" |
  sort -g | head -n 1)
if [[ -n $worst_path ]]; then
  read -r estimate_slack path_start path_end <<< "$worst_path"
elif [[ $unit -eq 1 ]] && grep -q 'no timed path has logic on it' "$out/synth.log"; then
  # A unit that is only wiring round a macro has no path for the estimate.
  estimate_slack=none
  path_start=""
else
  fail "report $out/estimate.txt has no timed path"
fi

[[ -s $out/paths.txt ]] || fail "report $out/paths.txt is missing or empty"
netlist_end=$(sed -n 's/^Endpoint \(.*\), slack .*$/\1/p' "$out/paths.txt" | head -n 1)
netlist_start=$(sed -n 's/^Startpoint \([^ ,]*\).*$/\1/p' "$out/paths.txt" | head -n 1)
[[ -n $netlist_end && -n $netlist_start ]] || fail "report $out/paths.txt names no path"

printf '\n%s\n' "$(cat "$out/flops.txt")"
echo
printf '%-44s %s\n' "cells" "$cells"
if [[ -n $path_start ]]; then
  printf '%-44s %s ps, %s -> %s\n' "worst setup slack, estimate of the layout" "$estimate_slack" "$path_start" "$path_end"
else
  printf '%-44s %s\n' "worst setup slack, estimate of the layout" "no path with logic"
fi
printf '%-44s %s ps, %s -> %s\n' "worst setup slack, netlist before repair" "$ideal_slack" "$netlist_start" "$netlist_end"
printf '%-44s %s s wall, %s s cpu\n' "run time" "$seconds" "$cpu_seconds"

[[ $unit -eq 1 ]] && exit 0

# LIMITS
# Flops outside macros: at most 20,000 in each slice, and 20,000 in the front
# end, host port and configuration unit together.
flop_limit=20000
if ! awk -v limit=$flop_limit -v slack="$estimate_slack" -v report="$out/flops.txt" '
  function fail(message) {
    printf "synth.sh: %s\n", message > "/dev/stderr"
    failed = 1
    exit 1
  }
  NR == 1 || /^TOTAL/ { next }
  $1 ~ /^ia_slice($|__|\$)/ {
    slices++
    name[slices] = $1
    flops[slices] = $4
    if ($2 != 1) fail("slice module " $1 " has " $2 " instances; expected one per slice")
    next
  }
  $1 ~ /^ia_(fe|host_port|cfg)($|__|\$)/ {
    unit = $1
    sub(/(__|\$).*$/, "", unit)
    seen[unit] = 1
    shared += $2 * $4
  }
  END {
    if (failed) exit 1
    if (slices == 0) fail("no ia_slice module in " report)
    split("ia_fe ia_host_port ia_cfg", wanted, " ")
    for (i = 1; i <= 3; i++)
      if (!(wanted[i] in seen)) fail("no " wanted[i] " module in " report)

    bad = 0
    printf "\n%-44s %8s %8s  %s\n", "limit", "value", "limit", "result"
    for (i = 1; i <= slices; i++) {
      verdict = (flops[i] <= limit) ? "met" : "EXCEEDED"
      if (flops[i] > limit) bad = 1
      printf "%-44s %8d %8d  %s\n", "flops in " name[i], flops[i], limit, verdict
    }
    verdict = (shared <= limit) ? "met" : "EXCEEDED"
    if (shared > limit) bad = 1
    printf "%-44s %8d %8d  %s\n", "flops in front end, host port, configuration", shared, limit, verdict
    verdict = (slack >= 0) ? "met" : "MISSED"
    if (slack < 0) bad = 1
    printf "%-44s %8.1f %8d  %s\n", "worst setup slack (ps)", slack, 0, verdict
    exit bad
  }
' "$out/flops.txt"; then
  fail "a limit is not met, or the flop table lacks a unit"
fi
