#!/usr/bin/env python3
"""Checks a pair test replay trace with the pair test's own check against the lane model."""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "benches" / "top_pair"))

import pair_check  # noqa: E402


def handshakes(records):
    return [(cycle, kind, *values) for cycle, kind, *values in records if kind in pair_check.HANDSHAKE_KINDS]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stimulus", type=Path, required=True, help="folder of stimulus.txt and handshakes.txt")
    parser.add_argument("--trace", type=Path, required=True)
    args = parser.parse_args()

    header = (args.stimulus / "stimulus.txt").read_text().split("\n", 1)[0].split()
    start, samples = int(header[0]), int(header[1])
    try:
        records = pair_check.read_trace(args.trace)

        # The replay drives recorded inputs at fixed cycles, so it is only valid while the AXI4-Lite
        # handshakes land on the cycles of the recording. The handshake cycles are not a check of the
        # design's results, which come from the model alone.
        expected = handshakes(pair_check.read_trace(args.stimulus / "handshakes.txt"))
        seen = handshakes(records)
        if seen != expected:
            first = next((n for n, (a, b) in enumerate(zip(seen, expected)) if a != b), min(len(seen), len(expected)))
            raise AssertionError(f"the replay left the recorded handshakes at handshake {first} "
                                 f"(seen {seen[first:first + 1]}, recorded {expected[first:first + 1]}, "
                                 f"{len(seen)} seen and {len(expected)} recorded)")

        summary = pair_check.check_records(records, start, samples)
    except AssertionError as error:
        print(f"replay check: FAIL: {error}")
        return 1
    print(f"replay check: {len(seen)} handshakes in step, {summary}")
    print("replay check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
