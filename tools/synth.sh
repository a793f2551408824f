#!/usr/bin/env bash
# Runs gatesyn on bk_top with the libraries and settings of syn/config.mk
#
# Usage: tools/synth.sh OUT_DIR full|layout
# full builds the product size; layout builds the size that VERILOG_TOP_PARAMS in config.mk gives.
set -euo pipefail

out_dir=$1
size=$2
repo=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD-flow-scripts flow folder}"

orfs_var() {
  make -s --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" \
    WORK_HOME="$repo/build/pnr" "print-$1" | sed -n "s/^$1: //p"
}

params=""
if [ "$size" = layout ]; then
  set -- $(orfs_var VERILOG_TOP_PARAMS)
  while [ $# -ge 2 ]; do
    params="$params $1=$2"
    shift 2
  done
elif [ "$size" != full ]; then
  echo "size must be full or layout, not $size" >&2
  exit 2
fi

mkdir -p "$out_dir"
log=$out_dir/synth.log
cd "$repo"
status=0
SYNTH_LIBS=$(orfs_var LIB_FILES) \
SYNTH_DONT_USE=$(orfs_var DONT_USE_CELLS) \
SYNTH_SDC=$repo/syn/constraints.sdc \
SYNTH_PARAMS=$params \
SYNTH_THREADS=${THREADS:-$(nproc)} \
  gatesyn tools/synth.tcl bk_top rtl/bk_top.f "$out_dir" 2>&1 | tee "$log" || status=$?

# A constraint that the reader skipped is only a warning there, so it fails here
if grep -q "SDC-002" "$log"; then
  echo "FAIL: synthesis skipped lines of syn/constraints.sdc (SDC-002 in $log)" >&2
  status=1
fi

# Judge the clock by FLOW-040, which times the netlist with an estimate of the layout. report_checks
# leaves wide nets unbuffered, so before repair it reads far worse than the layout will.
verdict=$(grep -o "FLOW-040\].*" "$log" | tail -1 || true)
if [[ $verdict =~ the\ clock\ of\ ([0-9.]+)\ ps\ is\ met\ with\ ([0-9.]+)\ ps\ to\ spare ]]; then
  echo "PASS: the clock of ${BASH_REMATCH[1]} ps is met with ${BASH_REMATCH[2]} ps to spare (FLOW-040)"
else
  echo "FAIL: no met clock in the synthesis log: ${verdict:-FLOW-040 is missing}" >&2
  status=1
fi

if grep -q "FLOW-042" "$log"; then
  echo "FAIL: synthesis relaxed a clock that one path misses by far (FLOW-042 in $log)" >&2
  status=1
fi
exit $status
