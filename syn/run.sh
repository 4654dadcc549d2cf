#!/usr/bin/env bash
# OpenROAD flow for one build or unit (syn/run.sh synth|pnr)
set -euo pipefail

step=${1:-synth}
build=${BUILD:-small}
unit=${UNIT:-brl_top}
root=$(cd "$(dirname "$0")/.." && pwd)
nickname=brl_$build
[ "$unit" = brl_top ] || nickname=${nickname}_${unit#brl_}
work=${FLOW_WORK:-$root/build/$build/flow_${unit#brl_}}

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
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" BUILD="$build" UNIT="$unit" "$@"
}

case $step in
  synth)
    flow synth
    BRL_STAGE=1_synth flow run RUN_SCRIPT="$root/syn/timing.tcl"
    exec "$root/syn/report.sh" "$work/reports/asap7/$nickname/base" synth
    ;;
  pnr)
    flow finish
    BRL_STAGE=6_final flow run RUN_SCRIPT="$root/syn/timing.tcl"
    "$root/syn/report.sh" "$work/reports/asap7/$nickname/base"
    exec "$root/syn/signoff.sh" "$unit"
    ;;
  *)
    echo "syn: unknown step $step" >&2
    exit 1
    ;;
esac
