#!/usr/bin/env bash
# Synthesis with gatesyn, then the stock OpenROAD-flow-scripts flow on laypnr, then the layout checks,
# for each unit named
#
# Usage: tools/pnr.sh WORK_DIR UNIT...
# Each unit is laid out alone as its own top, at the size that config.mk gives, in WORK_DIR/UNIT.
# A unit that fails is reported and the run goes on to the next one.
set -uo pipefail

work=$(mkdir -p "$1" && cd "$1" && pwd)
shift
repo=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD-flow-scripts flow folder}"
laypnr=$(command -v laypnr) || { echo "FAIL: laypnr is not on PATH" >&2; exit 1; }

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

  params=$(orfs -s print-VERILOG_TOP_PARAMS | sed -n 's/^VERILOG_TOP_PARAMS: //p')
  echo "$unit: layout parameters ${params:-none, the product size}"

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
  flow_status=$?
  echo "$unit: flow exit $flow_status ($unit_work/flow.log)"

  # The checks run after a failed flow too, to show what it left
  check_status=0
  "$repo/tools/pnr_check.py" "$unit_work" "$unit" || check_status=$?
  if [ $flow_status -ne 0 ]; then
    echo "FAIL: $unit: the flow stopped with exit $flow_status ($unit_work/flow.log)" >&2
  fi
  if [ $flow_status -ne 0 ] || [ $check_status -ne 0 ]; then
    failed+=("$unit")
  fi
done

if [ ${#failed[@]} -gt 0 ]; then
  echo "FAIL: layout checks failed for: ${failed[*]}" >&2
  exit 1
fi
echo "layout checks passed for: $*"
