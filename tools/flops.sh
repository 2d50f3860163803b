#!/usr/bin/env bash
set -euo pipefail

if [[ $# -lt 2 ]]; then
  echo "usage: $0 CELL_REPORT LIBERTY..." >&2
  exit 2
fi

report=$1
shift

fail() {
  echo "flops.sh: $*" >&2
  exit 1
}

[[ -s $report ]] || fail "cell report $report is missing or empty"

# LIBRARY CELLS
# A storage cell is a Liberty cell with an ff or latch group, a macro one with
# a memory group. Everything else in the libraries is plain logic.
cell_kinds=$(mktemp)
trap 'rm -f "$cell_kinds"' EXIT

for lib in "$@"; do
  [[ -s $lib ]] || fail "library $lib is missing or empty"
  case $lib in
    *.gz) reader=(gzip -dc) ;;
    *) reader=(cat) ;;
  esac
  "${reader[@]}" "$lib" | awk '
    /^[ \t]*cell[ \t]*\(/ {
      if (name != "") print name, kind
      name = $0
      sub(/^[ \t]*cell[ \t]*\([ \t"]*/, "", name)
      sub(/[ \t"]*\).*$/, "", name)
      kind = "logic"
    }
    /^[ \t]*(ff|latch|ff_bank|latch_bank)[ \t]*\(/ { if (name != "") kind = "storage" }
    /^[ \t]*memory[ \t]*\(/ { if (name != "") kind = "macro" }
    END { if (name != "") print name, kind }
  ' >> "$cell_kinds"
done

grep -q ' storage$' "$cell_kinds" || fail "no flip-flop or latch cell found in the libraries"

# CELL REPORT
# Sections are "=== module ===", each with its cells, the instances of other
# sections, and a closing "Chip area" line. A flat design has one section; a
# hierarchical one ends with a "design hierarchy" section holding the totals.
awk -v report="$report" '
  function fail(message) {
    printf "flops.sh: %s: %s\n", report, message > "/dev/stderr"
    failed = 1
    exit 1
  }

  FNR == NR { kind[$1] = $2; next }

  /^=== .* ===$/ {
    if (section != "" && !closed) fail("section " section " has no Chip area line")
    section = $2
    closed = 0
    if (section == "design") {
      section = "design hierarchy"
      hierarchy = 1
    } else {
      order[++modules] = section
      own_flops[section] = 0
      own_macros[section] = 0
      own_cells[section] = -1
    }
    next
  }

  /^[ \t]*$/ { next }

  /Chip area for/ { closed = 1; next }
  /of which used for sequential elements/ { next }

  section == "" { fail("line before the first section: " $0) }

  {
    if ($1 !~ /^[0-9]+$/) fail("unparsed line in " section ": " $0)
    count = $1
    area = $2
    rest = $0
    sub(/^[ \t]*[0-9]+[ \t]+[^ \t]+[ \t]+/, "", rest)

    if (rest == "ports" || rest == "port bits") next
    if (rest == "submodules") { listed_children[section] = count; next }
    if (rest == "cells") {
      if (section == "design hierarchy") design_cells = count
      else own_cells[section] = count
      next
    }

    if (section == "design hierarchy") {
      if (kind[rest] == "storage") design_flops += count
      if (kind[rest] == "macro") design_macros += count
      next
    }

    if (rest in kind) {
      if (kind[rest] == "storage") own_flops[section] += count
      if (kind[rest] == "macro") own_macros[section] += count
      leaf_cells[section] += count
    } else if (area == "-") {
      children[section] = children[section] " " rest ":" count
      child_instances[section] += count
      instantiated[rest] = 1
    } else {
      fail("cell " rest " in " section " is in no library given")
    }
  }

  function total(module, what,    sum, list, n, i, pair) {
    if (!(module in own_cells)) fail("module " module " is instantiated but has no section")
    sum = (what == "flops") ? own_flops[module] : own_macros[module]
    n = split(children[module], list, " ")
    for (i = 1; i <= n; i++) {
      split(list[i], pair, ":")
      sum += pair[2] * total(pair[1], what)
    }
    return sum
  }

  function uses(module, target,    sum, list, n, i, pair) {
    if (module == target) return 1
    sum = 0
    n = split(children[module], list, " ")
    for (i = 1; i <= n; i++) {
      split(list[i], pair, ":")
      sum += pair[2] * uses(pair[1], target)
    }
    return sum
  }

  END {
    if (failed) exit 1
    if (modules == 0) fail("no module section")
    if (!closed) fail("the last section has no Chip area line")

    top = ""
    for (i = 1; i <= modules; i++) {
      m = order[i]
      if (own_cells[m] < 0) fail("section " m " has no cells line")
      if (own_cells[m] != leaf_cells[m])
        fail("section " m " lists " leaf_cells[m] + 0 " cells, its cells line says " own_cells[m])
      if (listed_children[m] + 0 != child_instances[m] + 0)
        fail("section " m " lists " child_instances[m] + 0 " instances, its submodules line says " listed_children[m] + 0)
      if (!(m in instantiated)) {
        if (top != "") fail("two top modules: " top " and " m)
        top = m
      }
    }
    if (top == "") fail("no top module")

    design_total_flops = total(top, "flops")
    if (modules > 1) {
      if (!hierarchy) fail("several modules but no design hierarchy section")
      if (design_cells == "") fail("the design hierarchy section has no cells line")
      if (design_flops != design_total_flops)
        fail("design hierarchy counts " design_flops " flops, the module sections add up to " design_total_flops)
    }

    printf "%-40s %9s %9s %11s %7s\n", "module", "instances", "own_flops", "total_flops", "macros"
    for (i = 1; i <= modules; i++) {
      m = order[i]
      printf "%-40s %9d %9d %11d %7d\n", m, uses(top, m), own_flops[m], total(m, "flops"), total(m, "macros")
    }
    printf "%-40s %9s %9s %11d %7d\n", "TOTAL " top, "-", "-", design_total_flops, total(top, "macros")
  }
' "$cell_kinds" "$report"
