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

# Buffered figures and large banks
# A missing figure or an unparsed line fails the step.
echo
awk '
  NR == 1 { print; next }
  NF == 2 && $2 ~ /^-?[0-9]+$/ && $1 != "banks_over_32" { value[$1] = $2; next }
  $1 == "banks_over_32" { expected = $2; next }
  $1 == "bank" && NF == 10 && $6 ~ /^-?[0-9]+$/ && $9 ~ /^-?[0-9]+$/ { line[++banks] = $0; next }
  { print "report: unparsed line: " $0 > "/dev/stderr"; bad = 1 }
  END {
    count = split("instances_buffered buffers_added setup_clocked_ps recovery_ps removal_ps", keys)
    for (i = 1; i <= count; i++) {
      if (!(keys[i] in value)) { print "report: " keys[i] " is missing" > "/dev/stderr"; bad = 1 }
    }
    if (expected == "" || banks != expected) {
      print "report: the bank table is incomplete" > "/dev/stderr"; bad = 1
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
  }
' "$timing"
