#!/usr/bin/env bash
# Synthesis with gatesyn, then the stock OpenROAD-flow-scripts flow on laypnr, then the layout checks
#
# Usage: tools/pnr.sh WORK_DIR
set -euo pipefail

work=$(mkdir -p "$1" && cd "$1" && pwd)
repo=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD-flow-scripts flow folder}"
laypnr=$(command -v laypnr) || { echo "laypnr is not on PATH" >&2; exit 1; }

orfs() {
  make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" \
    WORK_HOME="$work" OPENROAD_EXE="$laypnr" NUM_CORES="${THREADS:-$(nproc)}" "$@"
}

# Netlist at the layout size
"$repo/tools/synth.sh" "$work/synth" layout

# Layout from a clean start, as each call of the flow redoes every stage
rm -rf "$work/results" "$work/logs" "$work/reports" "$work/objects"
orfs SYNTH_NETLIST_FILES="$work/synth/bk_top.v" finish 2>&1 | tee "$work/flow.log"

# Checks
"$repo/tools/pnr_check.py" "$work"
