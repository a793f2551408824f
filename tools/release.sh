#!/usr/bin/env bash
# The release check of make pnr: every unit of bk_top in the run, each unit's layout and layout
# checks, each routed netlist against its RTL, then the gate-level runs
#
# Usage: tools/release.sh BUILD_DIR UNIT...
# Every part runs whatever the parts before it gave, so that one run shows every failure.
set -uo pipefail

build=$(mkdir -p "$1" && cd "$1" && pwd)
shift
repo=$(cd "$(dirname "$0")/.." && pwd)

summary=()
failed=0
part() {
  local name=$1 log=$build/release_$2.log
  shift 2
  echo "== $name"
  "$@" 2>&1 | tee "$log"
  local status=${PIPESTATUS[0]}
  if [ "$status" -eq 0 ]; then
    summary+=("PASS: $name")
    return
  fi
  failed=1
  summary+=("FAIL: $name (exit $status, $log)")
  while IFS= read -r line; do
    summary+=("  $line")
  done < <(grep "^FAIL" "$log")
}

part "every unit of bk_top in the run" units "$repo/tools/pnr_units.py" "$@"
part "layout and layout checks" layout "$repo/tools/pnr.sh" "$build/pnr" "$@"
part "routed netlists equal to the RTL" equiv "$repo/tools/equiv.sh" "$build/pnr" "$@"
part "gate-level runs" gate "$repo/tools/gate.sh" "$build/gate"

echo "== summary"
printf "%s\n" "${summary[@]}"
if [ $failed -ne 0 ]; then
  echo "FAIL: the release check failed"
  exit 1
fi
echo "the release check passed for: $*"
