#!/usr/bin/env bash
# Cell and timing summary of one flow report folder
set -euo pipefail

dir=${1:?usage: syn/report.sh REPORT_FOLDER [synth]}
stage=${2:-}
stat=$dir/synth_stat.txt
paths=$dir/brl_setup_paths.rpt
timing=$dir/brl_timing.rpt
files=("$stat" "$paths")
[ "$stage" != synth ] || files+=("$timing")

for file in "${files[@]}"; do
  if [ ! -s "$file" ]; then
    echo "report: $file is missing" >&2
    exit 1
  fi
done

# Cells, macros and area per module
# The slang front end appends the instance path to each module name after a
# dollar sign.
awk '
  /^=== design hierarchy ===/ { module = ""; total = 1; next }
  /^=== / { module = $2; sub(/\$.*/, "", module); order[++count] = module; next }
  total && $NF == "cells" && !total_cells { total_cells = $1 }
  module != "" && $NF == "cells" && !(module in cells) { cells[module] = $1 }
  module != "" && $NF ~ /^fake(ram|regfile)/ { macros[module] += $1 }
  /Chip area for module/ {
    name = $5; gsub(/[\047\\:]/, "", name); sub(/\$.*/, "", name); area[name] = $NF
  }
  /Chip area for top module/ { top_area = $NF }
  END {
    if (!total) {
      total_cells = cells[order[1]]
      top_area = area[order[1]]
    }
    printf "%-16s %10s %8s %14s\n", "unit", "cells", "macros", "area (um2)"
    for (i = 1; i <= count; i++) {
      module = order[i]
      printf "%-16s %10d %8d %14s\n", module, cells[module], macros[module], area[module]
    }
    printf "%-16s %10d %8s %14s\n", "total", total_cells, "", top_area
  }
' "$stat"

echo
sed -n '/^worst slack/p' "$paths"
# Per path group
awk '/^max_delay\/setup group/ { group = $3; skip = 4; next }
  group != "" && skip > 0 { skip--; next }
  group != "" { print "worst setup slack, group " group ": " $(NF - 1) " " $NF; group = "" }' "$paths"
awk '/^Endpoint +Delay/ { show = 1 } show && /^$/ { exit } show { print }' "$paths"
awk '/^Startpoint/ { show = 1 } show && /^(Startpoint|Endpoint|Path Group)/ { print } /slack/ && show { print; exit }' "$paths"

[ "$stage" = synth ] || exit 0

# Buffered figures, large banks and port budgets
# A missing figure or an unparsed line fails the step, and so does a port
# without a delay, a path between two ports whose budgets leave its logic less
# than nothing, or a block top with a port off the block row or a timed rst_n.
echo
awk '
  NR == 1 { print; next }
  NF == 2 && $2 ~ /^-?[0-9]+$/ && $1 != "banks_over_32" { value[$1] = $2; next }
  $1 == "banks_over_32" { expected = $2; next }
  $1 == "bank" && NF == 10 && $6 ~ /^-?[0-9]+$/ && $9 ~ /^-?[0-9]+$/ { line[++banks] = $0; next }
  $1 == "design" && NF == 2 { design = $2; next }
  $1 == "port_budget" && NF == 8 && $0 ~ /^port_budget [a-z_]+( -?[0-9]+)+$/ { row[++rows] = $0; next }
  ($1 == "over_budget" || $1 == "inout_least") && NF == 4 && $4 ~ /^-?[0-9]+$/ {
    if ($1 == "inout_least") least = $0; else over[++overs] = $0
    next
  }
  { print "report: unparsed line: " $0 > "/dev/stderr"; bad = 1 }
  END {
    count = split("instances_buffered buffers_added setup_clocked_ps recovery_ps removal_ps block_top " \
      "off_table_ports unconstrained_inputs unconstrained_outputs rst_n_timed_paths over_budget_paths", keys)
    for (i = 1; i <= count; i++) {
      if (!(keys[i] in value)) { print "report: " keys[i] " is missing" > "/dev/stderr"; bad = 1 }
    }
    if (expected == "" || banks != expected) {
      print "report: the bank table is incomplete" > "/dev/stderr"; bad = 1
    }
    if (design == "" || rows == 0 || overs != value["over_budget_paths"]) {
      print "report: the port budget table is incomplete" > "/dev/stderr"; bad = 1
    }
    if (bad) exit 1
    printf "instances after buffering (cells and macros): %d, %d of them buffers\n", value["instances_buffered"], value["buffers_added"]
    printf "worst setup slack after buffering, clocked paths: %d ps\n", value["setup_clocked_ps"]
    printf "reset recovery slack: %d ps, removal slack: %d ps\n", value["recovery_ps"], value["removal_ps"]
    printf "\nbanks of more than 32 macros (500 ps for the wires): %d\n", banks
    if (banks) printf "%-56s %6s %9s %6s %9s %6s\n", "bank", "macros", "in (ps)", "", "out (ps)", ""
    for (i = 1; i <= banks; i++) {
      split(line[i], f, " ")
      printf "%-56s %6d %9d %6s %9d %6s\n", f[2], f[4], f[6], f[7], f[9], f[10]
    }

    printf "\nport budgets of %s (ps)\n", design
    printf "%-16s %9s %9s %10s %10s %7s %8s\n", "boundary", "in max", "in min", "out max", "out min", "inputs", "outputs"
    off_block = 0
    for (i = 1; i <= rows; i++) {
      split(row[i], f, " ")
      printf "%-16s %9d %9d %10d %10d %7d %8d\n", f[2], f[3], f[4], f[5], f[6], f[7], f[8]
      if (f[2] != "block") off_block += f[7] + f[8]
    }
    off_block += value["off_table_ports"]
    printf "ports without an input delay: %d, without an output delay: %d, with delays of no row: %d\n", \
      value["unconstrained_inputs"], value["unconstrained_outputs"], value["off_table_ports"]
    if (least == "") {
      print "paths from an input port to an output port: none"
    } else {
      split(least, f, " ")
      printf "least budget left for logic between two ports: %d ps, from %s to %s\n", f[4], f[2], f[3]
    }
    printf "rst_n: %s\n", value["rst_n_timed_paths"] ? "timed" : "false path"

    if (value["unconstrained_inputs"] + value["unconstrained_outputs"] > 0) {
      print "report: ports without a delay" > "/dev/stderr"; failed = 1
    }
    if (value["off_table_ports"] > 0) {
      print "report: ports with delays of no budget row" > "/dev/stderr"; failed = 1
    }
    for (i = 1; i <= overs; i++) {
      split(over[i], f, " ")
      printf "report: the budgets from %s to %s leave %d ps for its logic\n", f[2], f[3], f[4] > "/dev/stderr"
      failed = 1
    }
    if (value["block_top"] && off_block > 0) {
      printf "report: %s is a block top and %d of its ports are off the block row\n", design, off_block > "/dev/stderr"
      failed = 1
    }
    if (value["block_top"] && value["rst_n_timed_paths"] > 0) {
      printf "report: %s is a block top and its rst_n is timed\n", design > "/dev/stderr"
      failed = 1
    }
    if (failed) exit 1
  }
' "$timing"
