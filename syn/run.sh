#!/usr/bin/env bash
# OpenROAD flow for one build or unit (syn/run.sh synth|pnr)
set -euo pipefail

step=${1:-synth}
build=${BUILD:-small}
block=${BLOCK:-lpm}
root=$(cd "$(dirname "$0")/.." && pwd)
if [ "$block" = tm ]; then
  unit=${UNIT:-brl_tm_top}
  [ "$unit" != brl_top ] || unit=brl_tm_top
  nickname=brl_tm_$build
  [ "$unit" = brl_tm_top ] || nickname=${nickname}_${unit#brl_tm_}
  work=${FLOW_WORK:-$root/build/tm-$build/flow_${unit#brl_tm_}}
else
  unit=${UNIT:-brl_top}
  nickname=brl_$build
  [ "$unit" = brl_top ] || nickname=${nickname}_${unit#brl_}
  work=${FLOW_WORK:-$root/build/$build/flow_${unit#brl_}}
fi
reports=$work/reports/asap7/$nickname/base
results=$work/results/asap7/$nickname/base
blocks=$root/build/$build/blocks

# Units that the whole-build layout takes as hardened blocks
# brl_slot_arb stays in cells beside the top-level glue.
hardened="brl_cmd brl_key brl_lpm_pipe brl_acl_probe brl_lpm_upd brl_alloc brl_acl_upd"

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "syn: FLOW_HOME does not point at the OpenROAD flow" >&2
  exit 1
fi

# Yosys abc hangs with an unset TERM and a long TMPDIR
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

# Two units run at once in make pnr
export NUM_CORES=${NUM_CORES:-4}

mkdir -p "$work"
cd "$work"

flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" BLOCK="$block" BUILD="$build" UNIT="$unit" "$@"
}

# Constraints behind the work folder
# The flow tracks syn/constraint.sdc alone, and the port budgets it sources
# from syn/ports.tcl would otherwise stay as the last synthesis wrote them, so
# a change in either starts the flow over.
constraints=$(cat "$root/syn/constraint.sdc" "$root/syn/ports.tcl" | sha256sum | cut -c1-16)
if [ "$(cat "$work/brl_constraints.txt" 2>/dev/null)" != "$constraints" ]; then
  flow clean_all >/dev/null
  echo "$constraints" >"$work/brl_constraints.txt"
fi

# Flow call with the peak memory of its largest process and its wall time
timed_flow() {
  local start=$SECONDS
  /usr/bin/time -v -o "$work/time.txt" \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" BLOCK="$block" BUILD="$build" UNIT="$unit" "$@"
  local peak
  peak=$(awk -F: '/Maximum resident set size/ { print $2 + 0 }' "$work/time.txt")
  echo "$* peak_kb $peak wall_s $((SECONDS - start))" >>"$work/brl_runs.txt"
}

# Sources behind one unit's layout
# The unit's own files and the files of the modules it instantiates, the
# package, the file list and everything in syn/ that the flow reads.
unit_sources() {
  local queue=$1 seen="" name file
  while [ -n "$queue" ]; do
    name=${queue%% *}
    queue=${queue#"$name"}
    queue=${queue# }
    case " $seen " in *" $name "*) continue ;; esac
    seen="$seen $name"
    file=$root/rtl/$name.sv
    [ -f "$file" ] || { echo "syn: no source for module $name" >&2; return 1; }
    echo "$file"
    queue="$queue $(grep -oE '^\s*brl_[a-z0-9_]+\s+(#\s*\(|u_[a-z0-9_]+)' "$file" | awk '{ print $1 }' |
      grep -vx "$name" | sort -u | tr '\n' ' ')"
    queue=${queue# }
  done
  echo "$root/rtl/brl_pkg.sv"
  echo "$root/rtl/brl_$build.f"
  ls "$root"/syn/config.mk "$root"/syn/constraint.sdc "$root"/syn/*.tcl | grep -v '/timing\.tcl$'
}

sources_hash() {
  unit_sources "$1" | sort -u | xargs sha256sum | sed "s|$root/||" | sha256sum | cut -c1-16
}

case $step in
  synth)
    flow synth
    BRL_STAGE=1_synth flow run RUN_SCRIPT="$root/syn/timing.tcl"
    exec "$root/syn/report.sh" "$reports" synth
    ;;
  pnr)
    rm -f "$work/brl_runs.txt" "$reports/brl_signoff.rpt" "$reports/brl_resources.rpt"
    [ "$unit" = brl_top ] || hash=$(sources_hash "$unit")

    # The whole build takes only abstracts made from the current sources
    if [ "$unit" = brl_top ]; then
      for block in $hardened; do
        stamp=$blocks/$block.stamp
        for file in "$blocks/$block.lef" "$blocks/${block}_WC.lib" "$blocks/${block}_BC.lib" "$stamp"; do
          [ -s "$file" ] || { echo "syn: $file is missing, run make pnr UNIT=$block" >&2; exit 1; }
        done
        expected=$(sources_hash "$block")
        recorded=$(awk '$1 == "sources" { print $2 }' "$stamp")
        if [ "$recorded" != "$expected" ]; then
          echo "syn: the abstract of $block is stale (sources $recorded, now $expected)" >&2
          exit 1
        fi
      done
      export BRL_BLOCKS=$hardened BRL_BLOCK_DIR=$blocks
    fi

    timed_flow finish
    if [ "$unit" != brl_top ]; then
      timed_flow generate_abstract
    fi
    BRL_STAGE=6_final flow run RUN_SCRIPT="$root/syn/timing.tcl"

    awk '{ for (i = 1; i < NF; i++) { if ($i == "peak_kb") peak = $(i + 1) > peak ? $(i + 1) : peak
           if ($i == "wall_s") wall += $(i + 1) } }
      END { printf "peak_memory_mb %.0f\nwall_min %.1f\n", peak / 1024, wall / 60 }' \
      "$work/brl_runs.txt" >"$reports/brl_resources.rpt"
    "$root/syn/report.sh" "$reports"

    # Abstract and the sources it was made from
    if [ "$unit" != brl_top ]; then
      if [ "$(sources_hash "$unit")" != "$hash" ]; then
        echo "syn: the sources of $unit changed during its layout, so its abstract is not kept" >&2
        exit 1
      fi
      mkdir -p "$blocks"
      cp "$results/$unit.lef" "$blocks/"

      # Each corner's model gets its own library name, because the timer
      # warns of a second library of one name
      for corner in WC BC; do
        sed "1,20s/^library *( *\"*$unit\"* *)/library (${unit}_$corner)/" "$results/${unit}_$corner.lib" \
          >"$blocks/${unit}_$corner.lib"
        grep -q "^library (${unit}_$corner)" "$blocks/${unit}_$corner.lib" ||
          { echo "syn: no library line in ${unit}_$corner.lib" >&2; exit 1; }
      done
      cp "$results/6_final.gds" "$blocks/$unit.gds"
      {
        echo "sources $hash"
        echo "commit $(git -C "$root" rev-parse HEAD)$(git -C "$root" diff --quiet HEAD -- rtl syn || echo ' with local changes')"
        echo "command make pnr BUILD=$build UNIT=$unit"
      } >"$blocks/$unit.stamp"
    fi
    exec "$root/syn/signoff.sh" "$unit"
    ;;
  *)
    echo "syn: unknown step $step" >&2
    exit 1
    ;;
esac
