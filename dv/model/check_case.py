#!/usr/bin/env python3
"""Bits lost or duplicated at each mode switch, and the corners a case must reach."""

import argparse
import json
import sys
from pathlib import Path

import measure
from sw_model import channel, top

# An alignment change this close to a switch bit is charged to the switch
SWITCH_REACH = 256


def switch_bits(result, switches):
    """(lost, duplicated) bits at the switches, from the alignment changes.

    data[k] lines up with truth[k + offset], so a missing bit raises the offset by one and
    a repeated bit lowers it by one.
    """
    lost = duplicated = 0
    for position, before, after in result["alignment_changes"]:
        where = position + before
        if any(abs(where - bit) <= SWITCH_REACH for bit in switches):
            lost += max(after - before, 0)
            duplicated += max(before - after, 0)
    return lost, duplicated


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case directory with truth.txt, case.json and expect.txt")
    parser.add_argument("--beats", help="beats to measure (default expect.txt of the case)")
    args = parser.parse_args()

    case = Path(args.case)
    info = json.loads((case / "case.json").read_text())
    truth = channel.read_truth(case / "truth.txt")
    beats = top.read_expect(args.beats or case / "expect.txt")
    decisions = case / "decisions.txt"
    result = measure.measure(truth, beats, info.get("sampled_bits"),
                             top.read_decisions(decisions) if decisions.exists() else None)
    switches = [bit for _, bit in info.get("switches", [])]
    result["lost_bits"], result["duplicated_bits"] = switch_bits(result, switches)
    targets = info.get("targets", {})
    failures = measure.check(result, targets)
    failed = measure.missed(result, targets)

    corners = info.get("corners", {})
    for name, least in info.get("corner_targets", {}).items():
        if corners.get(name, 0) < least:
            failures.append(f"corner {name} reached {corners.get(name, 0)} times, below {least}")
            failed.append(f"corner_{name}")

    print(f"case {case.name} row {info.get('row')} scenario {info.get('scenario')}")
    for key in ("output_bits", "lock_bits", "first_unflagged_bits", "slips", "silent_errors",
                "unaligned_bits", "lost_bits", "duplicated_bits", "frames", "misframed", "misframed_unflagged",
                "silent_windows", "silent_failures"):
        print(f"  {key:18} {result[key]}")
    for name, count in sorted(corners.items()):
        print(f"  corner {name:28} {count}")
    print(f"  switch bits        {switches}")
    (case / "check.json").write_text(json.dumps(result, indent=1) + "\n")
    measure.write_verdict("check", failed)
    for failure in failures:
        print(f"  FAIL {failure}")
    print(f"{'FAIL' if failures else 'PASS'} check {case.name}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
