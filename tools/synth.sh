#!/usr/bin/env bash
# Runs gatesyn on bk_top or one unit with the libraries and settings of syn/config.mk
#
# Usage: tools/synth.sh OUT_DIR TOP product|test|layout
# product builds the shipped size (units take their defaults), test builds bk_top at 4 slots per
# lane, and layout takes the top's parameters from VERILOG_TOP_PARAMS in config.mk. SYNTH_SCRIPT
# names a gatesyn script to run in place of synth.tcl (port_audit.tcl adds its reports).
# bk_top keeps each unit as a module with its own ports, which gives the per-unit report and leaves
# the ports that the top-level benches watch.
set -euo pipefail

out_dir=$1
top=$2
size=$3
repo=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD-flow-scripts flow folder}"

orfs_var() {
  make -s --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" \
    UNIT="$top" WORK_HOME="$repo/build/pnr" "print-$1" | sed -n "s/^$1: //p"
}

case $size in
  product) params="" ;;
  test) params="SLOTS_PER_LANE=4" ;;
  layout)
    params=""
    set -- $(orfs_var VERILOG_TOP_PARAMS)
    while [ $# -ge 2 ]; do
      params="$params $1=$2"
      shift 2
    done
    ;;
  *)
    echo "size must be product, test or layout, not $size" >&2
    exit 2
    ;;
esac
units=""
if [ "$top" = bk_top ]; then
  units="bk_fe bk_code bk_corr bk_loop bk_lock bk_integ bk_meas bk_host_dma bk_host_regs bk_snap bk_acq bk_acqq"
fi

mkdir -p "$out_dir"
log=$out_dir/synth.log
cd "$repo"
status=0
DESIGN_NAME=$top \
SYNTH_LIBS=$(orfs_var LIB_FILES) \
SYNTH_DONT_USE=$(orfs_var DONT_USE_CELLS) \
SYNTH_SDC=$repo/syn/constraints.sdc \
SYNTH_PARAMS=$params \
SYNTH_UNITS=$units \
SYNTH_THREADS=${THREADS:-$(nproc)} \
  gatesyn "${SYNTH_SCRIPT:-tools/synth.tcl}" "$top" rtl/bk_top.f "$out_dir" 2>&1 | tee "$log" || status=$?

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

if [ -n "$units" ]; then
  python3 "$repo/tools/unit_report.py" "$log" "$out_dir/units.rpt" || status=1
fi
python3 "$repo/tools/slack_report.py" "$log" "$out_dir/slack.rpt" || status=1
exit $status
