#!/usr/bin/env bash
# Prints cells per unit and the worst setup paths from one flow report folder
set -euo pipefail

dir=${1:?usage: syn/report.sh REPORT_FOLDER}
stat=$dir/synth_stat.txt
paths=$dir/brl_setup_paths.rpt

for file in "$stat" "$paths"; do
  if [ ! -s "$file" ]; then
    echo "report: $file is missing" >&2
    exit 1
  fi
done

# Cells, macros and area per module. The slang front end appends the
# instance path to each module name after a dollar sign.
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
# Per path group. Before placement the reset net is unbuffered, so the
# asynchronous group only means something after the clock tree is built.
awk '/^max_delay\/setup group/ { group = $3; skip = 4; next }
  group != "" && skip > 0 { skip--; next }
  group != "" { print "worst setup slack, group " group ": " $(NF - 1) " " $NF; group = "" }' "$paths"
awk '/^Endpoint +Delay/ { show = 1 } show && /^$/ { exit } show { print }' "$paths"
awk '/^Startpoint/ { show = 1 } show && /^(Startpoint|Endpoint|Path Group)/ { print } /slack/ && show { print; exit }' "$paths"
