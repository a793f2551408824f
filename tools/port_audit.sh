#!/usr/bin/env bash
# Synthesizes each unit alone at its layout size with gatesyn and lists its port paths that miss
# the port budgets of syn/constraints.sdc
#
# Usage: tools/port_audit.sh OUT_DIR UNIT...
# Writes OUT_DIR/UNIT/synth.log and OUT_DIR/UNIT/ports.txt. The estimate's latest paths from and to
# ports come first, then every output and input path behind its budget before repair. A unit whose
# log lacks the reports fails.
set -uo pipefail

out_dir=$1
shift
repo=$(cd "$(dirname "$0")/.." && pwd)
status=0
for unit in "$@"; do
  unit_dir=$out_dir/$unit
  mkdir -p "$unit_dir"
  SYNTH_SCRIPT=tools/port_audit.tcl "$repo/tools/synth.sh" "$unit_dir" "$unit" layout \
    > "$unit_dir/synth_run.log" 2>&1
  log=$unit_dir/synth.log
  if ! grep -q "^port audit: end" "$log"; then
    echo "FAIL: $unit: the port reports are missing from $log" >&2
    status=1
    continue
  fi
  {
    echo "== $unit"
    grep -h "FLOW-040\]" "$log" | sed 's/^Note: //'
    sed -n '/^port audit: estimate/,/^port audit: outputs/p' "$log" \
      | grep "^Path from" | grep -v "\$_[A-Z0-9_]*/QN* to [^ ]*\$_\|\$_[A-Z0-9_]*/[A-Z]* to [^ ]*\$_"
    echo "-- outputs behind the sender share before repair"
    sed -n '/^port audit: outputs before repair/,/^port audit: inputs/p' "$log" | grep -i "slack\|VIOLATED" \
      | grep -v "^port audit"
    echo "-- inputs behind the receiver share before repair"
    sed -n '/^port audit: inputs before repair/,/^port audit: end/p' "$log" \
      | grep "^Startpoint\|^Endpoint" | paste -d' ' - - | sed 's/, rising edge of [a-z_]*$//; s/ Startpoint/, from/'
  } > "$unit_dir/ports.txt"
  cat "$unit_dir/ports.txt"
done
exit $status
