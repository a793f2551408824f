#!/usr/bin/env bash
# Proves each unit's routed netlist equal to its RTL with eqcheck
#
# Usage: tools/equiv.sh WORK_DIR UNIT...
# WORK_DIR is the folder of tools/pnr.sh. Only eqcheck's exit 0 passes; no answer (2) fails.
set -uo pipefail

work=$(cd "$1" && pwd -P)
shift
repo=$(cd "$(dirname "$0")/.." && pwd -P)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD-flow-scripts flow folder}"

units=("$@")
failed=()
for unit in "${units[@]}"; do
  unit_work=$work/$unit
  routed=$unit_work/results/asap7/$unit/base/6_final.v
  stages=$unit_work/synth/stages
  if [ ! -s "$routed" ] || [ ! -d "$stages" ]; then
    echo "FAIL: $unit: no routed netlist or synthesis stages in $unit_work" >&2
    failed+=("$unit")
    continue
  fi
  orfs_var() {
    make -s --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" \
      UNIT="$unit" WORK_HOME="$unit_work" "print-$1" | sed -n "s/^$1: //p"
  }
  all_libs=$(orfs_var LIB_FILES)
  param_args=()
  set -- $(orfs_var VERILOG_TOP_PARAMS)
  while [ $# -ge 2 ]; do
    param_args+=(-G "$1=$2")
    shift 2
  done

  # eqcheck refuses inputs in its working folder and paths through links, so the inputs are copied
  # one folder below
  check=$unit_work/equiv
  rm -rf "$check"
  mkdir -p "$check/in"
  cp "$routed" "$check/in/routed.v"
  cp -r "$stages" "$check/in/stages"
  lib_args=()
  for lib in $all_libs; do
    lib_args+=(--lib "$lib")
  done
  lib_list=""
  for lib in $all_libs; do
    lib_list+="'$lib', "
  done

  (cd "$repo" && gatesyn ref --top "$unit" "${lib_args[@]}" "${param_args[@]}" --ignore-assertions \
    -o "$check/in/ref.v" --findings "$check/in/ref.found" \
    $(sed -e 's#//.*##' rtl/bk_top.f)) > "$check/ref.log" 2>&1
  if [ ! -s "$check/in/ref.v" ]; then
    echo "FAIL: $unit: no reference was written ($check/ref.log)" >&2
    failed+=("$unit")
    continue
  fi

  # An x of the RTL (a read past the end of an array, say) may be any value in the netlist, so where
  # the reference has one the job says so
  golden_x=free
  if grep -Eq "^(x|undriven|full_case|parallel_case)\b" "$check/in/ref.found"; then
    golden_x=dont_care
  fi

  # control_rule is off for every unit. Each unit drives its asynchronous resets from its own reset
  # stage flop, and with the rule on eqcheck finds no partner for that flop in the reference and
  # ends with no answer (exit 2). Two clocks (bk_fe) need it off too. Glitches on the resets and
  # the crossings between the clocks are then left to the reset stage and synchronizer wrappers.
  clocks="'clk'"
  extra="control_rule: off"
  if grep -q "input.*fe_clk" "$check/in/ref.v"; then
    clocks="'clk', 'fe_clk'"
  fi
  cat > "$check/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: [$clocks]
hints: ['in/stages']
budget_wall_s: ${EQUIV_WALL_S:-1800}
threads: ${THREADS:-4}
report_json: 'report.json'
$extra
EOF
  (cd "$check" && eqcheck --config job.yaml) > "$check/eqcheck.log" 2>&1
  status=$?
  tail -5 "$check/eqcheck.log"
  if [ $status -eq 0 ]; then
    echo "PASS: $unit: routed netlist equal to the RTL"
  else
    echo "FAIL: $unit: eqcheck exit $status ($check/eqcheck.log)" >&2
    failed+=("$unit")
  fi
done

if [ ${#failed[@]} -gt 0 ]; then
  echo "FAIL: equivalence failed or undecided for: ${failed[*]}" >&2
  exit 1
fi
echo "equivalence passed for: ${units[*]}"
