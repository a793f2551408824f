#!/usr/bin/env bash
# Synthesis with gatesyn, then the stock OpenROAD-flow-scripts flow on laypnr, then the layout checks,
# for each unit named
#
# Usage: tools/pnr.sh WORK_DIR UNIT...
# Each unit is laid out alone as its own top, at the size that config.mk gives, in WORK_DIR/UNIT.
set -uo pipefail

work=$(mkdir -p "$1" && cd "$1" && pwd)
shift
repo=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD-flow-scripts flow folder}"
laypnr=$(command -v laypnr) || { echo "laypnr is not on PATH" >&2; exit 1; }

failed=()
for unit in "$@"; do
  unit_work=$work/$unit
  mkdir -p "$unit_work"
  # port_clocks.tcl has the virtual clocks of a unit's port delays follow its clock tree from the
  # floorplan on (bk_top has none)
  orfs() {
    make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" \
      UNIT="$unit" WORK_HOME="$unit_work" OPENROAD_EXE="$laypnr" NUM_CORES="${THREADS:-$(nproc)}" \
      PRE_FLOORPLAN_TCL="$repo/tools/port_clocks.tcl" "$@"
  }

  # Netlist of the unit alone; the layout runs even if the synthesis estimate misses the clock
  "$repo/tools/synth.sh" "$unit_work/synth" "$unit" layout > "$unit_work/synth_run.log" 2>&1
  tail -3 "$unit_work/synth_run.log"
  if [ ! -s "$unit_work/synth/$unit.v" ]; then
    echo "FAIL: $unit: synthesis wrote no netlist ($unit_work/synth_run.log)" >&2
    failed+=("$unit")
    continue
  fi

  # Layout from a clean start, as each call of the flow redoes every stage
  rm -rf "$unit_work/results" "$unit_work/logs" "$unit_work/reports" "$unit_work/objects"
  orfs SYNTH_NETLIST_FILES="$unit_work/synth/$unit.v" finish > "$unit_work/flow.log" 2>&1
  echo "$unit: flow exit $? ($unit_work/flow.log)"

  if ! "$repo/tools/pnr_check.py" "$unit_work" "$unit"; then
    failed+=("$unit")
  fi
done

if [ ${#failed[@]} -gt 0 ]; then
  echo "FAIL: layout checks failed for: ${failed[*]}" >&2
  exit 1
fi
echo "layout checks passed for: $*"
