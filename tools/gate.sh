#!/usr/bin/env bash
# Gate-level runs of bk_top at the test size on Poppy: the reset check from unknown state, then the
# top-level pair test replayed on the netlist from a stimulus recorded on the RTL
#
# Usage: tools/gate.sh WORK_DIR
set -uo pipefail

work=$(mkdir -p "$1" && cd "$1" && pwd)
repo=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD-flow-scripts flow folder}"
poppy=${POPPY:-poppy}
command -v "$poppy" >/dev/null || { echo "FAIL: $poppy is not on PATH" >&2; exit 1; }

orfs_var() {
  make -s --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" \
    UNIT=bk_top WORK_HOME="$repo/build/pnr" "print-$1" | sed -n "s/^$1: //p"
}

# Netlist at the test size. Besides the units, the modules that repeat (lanes, PEs, RAM wrappers and
# loop sums) keep their ports, so that Verilator can build each one on its own. The clock check of
# make synth is not repeated here.
# GATE_REUSE_NETLIST=1 keeps a netlist left in WORK_DIR by an earlier run, with its recorded commit
if [ "${GATE_REUSE_NETLIST:-0}" = 1 ] && [ -s "$work/synth/bk_top.v" ] && [ -s "$work/netlist_commit.txt" ]; then
  echo "netlist from commit $(cat "$work/netlist_commit.txt"), kept from an earlier run"
else
  commit=$(git -C "$repo" rev-parse --short=12 HEAD)
  if [ -n "$(git -C "$repo" status --porcelain -- rtl)" ]; then
    commit="$commit with local changes to rtl/"
  fi
  echo "$commit" > "$work/netlist_commit.txt"
  echo "netlist from commit $commit"
  units="bk_fe bk_code bk_corr bk_loop bk_lock bk_integ bk_meas bk_host_dma bk_host_regs bk_snap bk_acq bk_acqq"
  units="$units bk_corr_lane bk_code_lane bk_acq_pe bk_loop_sum bk_ram_1r1w bk_ram_1rw"
  (
    cd "$repo" &&
      DESIGN_NAME=bk_top \
      SYNTH_LIBS=$(orfs_var LIB_FILES) \
      SYNTH_DONT_USE=$(orfs_var DONT_USE_CELLS) \
      SYNTH_SDC=$repo/syn/constraints.sdc \
      SYNTH_PARAMS=SLOTS_PER_LANE=4 \
      SYNTH_UNITS=$units \
      SYNTH_THREADS=${THREADS:-$(nproc)} \
      gatesyn tools/synth.tcl bk_top rtl/bk_top.f "$work/synth"
  ) > "$work/synth_run.log" 2>&1
  grep -o "FLOW-040\].*" "$work/synth_run.log" | tail -1
fi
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

# Top-level pair test, replayed. The cocotb test on the RTL records bk_top's inputs and AXI4-Lite
# handshakes cycle by cycle, a plain testbench drives them into the RTL and then into the netlist and
# writes u_corr's traffic to a trace, and the test's own check reads that trace against the lane model.
# cocotb on Poppy got through 97 ns of the netlist in 600 s, where this testbench runs the whole test in
# about a minute.
replay_dir=$work/replay
stimulus=$replay_dir/stimulus
rm -rf "$replay_dir"
mkdir -p "$replay_dir"
if ! TOP_PAIR_STIMULUS=$stimulus TOP_PAIR_SAMPLES=${GATE_SAMPLES:-3500} \
  make -s --no-print-directory -C "$repo" test BENCH=top_pair TESTCASE=top_pair_dumps \
  > "$replay_dir/record.log" 2>&1 || [ ! -s "$stimulus/stimulus.txt" ]; then
  echo "FAIL: the pair test on the RTL recorded no stimulus ($replay_dir/record.log)" >&2
  exit 1
fi
echo "stimulus: $(head -1 "$stimulus/stimulus.txt" | awk '{print $2 " samples from sample " $1 ", " $4 " core cycles"}')"

sed -n 's|^\(rtl/.*\)|'"$repo"'/\1|p' "$repo/rtl/bk_top.f" > "$replay_dir/rtl.f"

# replay NAME FILE_LIST LIMIT_S [POPPY_OPTIONS]: 0 if the trace passes the check, 2 if it does but the
# RTL's assertions fired, 1 otherwise
replay() {
  local name=$1 list=$2 limit=$3
  shift 3
  local run=$replay_dir/$name
  mkdir -p "$run"
  (
    cd "$run" &&
      timeout "$limit" "$poppy" sim -f "$list" "$repo/dv/gate/bk_top_pair_replay_tb.sv" --top bk_top_pair_replay_tb \
        --timescale 1ns/1ps --seed 1 --threads "${THREADS:-2}" --build-threads "${THREADS:-2}" "$@" \
        +stimulus="$stimulus/stimulus.txt" +trace="$run/trace.txt"
  ) 2>&1 | while IFS= read -r line; do echo "$(date -u +%T) $line"; done > "$run/sim.log"
  local sim_status=${PIPESTATUS[0]}
  local assertions
  assertions=$(grep -c "ProcAssertFail" "$run/sim.log")
  grep "replay: \(start\|cycle\|done\)" "$run/sim.log" | sed -n '1p;$p'
  if [ "$sim_status" -eq 124 ]; then
    echo "FAIL: $name replay stopped at its limit of $limit s ($run/sim.log)" >&2
    return 1
  fi
  if ! grep -q "replay: done" "$run/sim.log" || { [ "$sim_status" -ne 0 ] && [ "$assertions" -eq 0 ]; }; then
    echo "FAIL: $name replay did not finish (exit $sim_status, $run/sim.log)" >&2
    return 1
  fi
  python3 "$repo/dv/gate/check_replay.py" --stimulus "$stimulus" --trace "$run/trace.txt" > "$run/check.log" 2>&1
  cat "$run/check.log"
  if ! grep -q "^replay check: PASS" "$run/check.log"; then
    return 1
  fi
  if [ "$assertions" -ne 0 ]; then
    echo "FAIL: $name replay, $assertions assertion failures ($run/sim.log):" >&2
    grep -A1 "ProcAssertFail" "$run/sim.log" | grep -o "Scope: .*" | sort | uniq -c >&2
    return 2
  fi
  return 0
}

# The netlist runs once the RTL trace passes the check, even where the RTL's own assertions fired
replay rtl "$replay_dir/rtl.f" 3600 -DBK_REPLAY_RTL
rtl_status=$?
if [ $rtl_status -eq 0 ]; then
  echo "PASS: pair test replay on the RTL"
else
  status=1
fi
if [ $rtl_status -eq 1 ]; then
  echo "FAIL: the pair test replay does not pass on the RTL, so the netlist was not run" >&2
elif replay netlist "$work/netlist.f" "${GATE_REPLAY_LIMIT:-2700}" -nospecify; then
  echo "PASS: pair test replay on the netlist"
else
  status=1
fi

# GATE_VERILATOR=1 also runs the earlier route, the cocotb test on the netlist in Verilator, whose
# build ran out of memory on the 520,000-cell netlist
if [ "${GATE_VERILATOR:-0}" != 1 ]; then
  exit $status
fi

# Top-level pair test on the netlist, in two states from random register contents. It runs for
# over 100,000 core cycles, far more than cocotb on Poppy got through on this netlist. Verilator had
# not finished converting the netlist with the kit's cell models after an hour, so Yosys first writes
# each cell as its Liberty function.
cells_netlist=$work/bk_top_cells.v
GATE_LIBS=$(orfs_var LIB_FILES | tr ' ' '\n' | grep asap7sc7p5t | tr '\n' ' ') \
GATE_MACROS=$repo/syn/asap7_macros.v \
GATE_NETLIST_IN=$netlist \
GATE_NETLIST_OUT=$cells_netlist \
  yosys -q -l "$work/cells.log" -c "$repo/dv/gate/cells_from_liberty.tcl" > /dev/null 2>&1
if [ ! -s "$cells_netlist" ] || ! grep -q "^End of script" "$work/cells.log"; then
  echo "FAIL: the netlist was not rewritten with Liberty functions ($work/cells.log)" >&2
  exit 1
fi
printf "%s\n" "$repo/rtl/bk_pkg.sv" "$repo/dv/models/asap7_macros.sv" "$cells_netlist" > "$work/cells.f"

# Every module but the top and bk_corr, whose ports the test watches, is built on its own
hier_blocks=()
for module in $(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$cells_netlist"); do
  case $module in
    bk_top | bk_corr | fakeram* | fakeregfile*) ;;
    *) hier_blocks+=(--hier-block "$module") ;;
  esac
done

corr_ports=frame_start,frame,commit_valid,commit_ready,commit,restart_valid,restart_ready,restart
corr_ports=$corr_ports,update_valid,update_ready,update,code_req_valid,code_req_ready,code_req
corr_ports=$corr_ports,dump_valid,dump_ready,dump,tap_table,sec_table

# GATE_MEMORY_GB caps the address space of the model's build and run, so that on a shared machine a
# build that outgrows its share stops with an error
if ! (
  if [ -n "${GATE_MEMORY_GB:-}" ]; then
    ulimit -v $((GATE_MEMORY_GB * 1024 * 1024))
  fi
  python3 "$repo/dv/gate/run_netlist.py" --netlist-list "$work/cells.f" --bench top_pair \
    --test top_pair_dumps --public "bk_top:*" --public "bk_corr:$corr_ports" "${hier_blocks[@]}" \
    --work "$work/bench" --timeout "${GATE_TIMEOUT:-3600}" --jobs "${GATE_JOBS:-2}"
); then
  status=1
fi
exit $status
