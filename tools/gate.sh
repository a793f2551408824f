#!/usr/bin/env bash
# Gate-level runs of bk_top at the test size: the reset check from unknown state on Poppy, then the
# top-level pair test on the netlist in Verilator
#
# Usage: tools/gate.sh WORK_DIR
set -uo pipefail

work=$(mkdir -p "$1" && cd "$1" && pwd)
repo=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD-flow-scripts flow folder}"
poppy=${POPPY:-poppy}
command -v "$poppy" >/dev/null || { echo "$poppy is not on PATH" >&2; exit 1; }

# Netlist at the test size, with the units kept under their own ports
"$repo/tools/synth.sh" "$work/synth" bk_top test > "$work/synth_run.log" 2>&1
tail -3 "$work/synth_run.log"
netlist=$work/synth/bk_top.v
if [ ! -s "$netlist" ]; then
  echo "FAIL: synthesis wrote no netlist ($work/synth_run.log)" >&2
  exit 1
fi

# The kit's cell models and our macro models, without timing
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
{
  echo "$repo/rtl/bk_pkg.sv"
  ls "$cells"/*RVT*.v "$cells/empty.v"
  echo "$repo/dv/models/asap7_macros.sv"
  echo "$netlist"
} > "$work/netlist.f"

status=0

# Reset from unknown state
reset_dir=$work/reset_x
mkdir -p "$reset_dir"
(cd "$reset_dir" && "$poppy" sim -f "$work/netlist.f" "$repo/dv/gate/bk_reset_x_tb.sv" \
  --top bk_reset_x_tb -nospecify --timescale 1ns/1ps --seed 1) > "$reset_dir/sim.log" 2>&1
reset_status=$?
tail -3 "$reset_dir/sim.log"
if [ $reset_status -ne 0 ] || ! grep -q "^reset_x: PASS" "$reset_dir/sim.log"; then
  echo "FAIL: reset from unknown state (exit $reset_status, $reset_dir/sim.log)" >&2
  status=1
else
  echo "PASS: reset from unknown state"
fi

# Top-level pair test on the netlist, in two states from random register contents. It runs for
# over 100,000 core cycles, far more than Poppy gets through on this netlist.
corr_ports=frame_start,frame,commit_valid,commit_ready,commit,restart_valid,restart_ready,restart
corr_ports=$corr_ports,update_valid,update_ready,update,code_req_valid,code_req_ready,code_req
corr_ports=$corr_ports,dump_valid,dump_ready,dump,tap_table,sec_table
if ! python3 "$repo/dv/gate/run_netlist.py" --netlist-list "$work/netlist.f" --bench top_pair \
  --test top_pair_dumps --public "bk_top:*" --public "bk_corr:$corr_ports" --work "$work/bench" \
  --timeout "${GATE_TIMEOUT:-3600}"; then
  status=1
fi
exit $status
