#!/usr/bin/env python3
"""Add timed MODE_STATUS reads across the frame-boundary switch of a generated case."""

import argparse
import sys
from pathlib import Path

from sw_model import regs, top

# Reads keep this far from the edges of ARMED and IN_FLIGHT and from every timed write,
# so that one clock of difference in an edge cannot decide a read
MARGIN = 8
STEP = 64


def mode_status(access, arm_seen, request, done, old_mode, new_mode):
    """MODE_STATUS in the access-phase clock of a read, from the model's switch clocks."""
    if access > done:
        return new_mode
    value = old_mode
    if access >= arm_seen:
        value |= 1 << 8
    if access > request + 1:
        value |= 1 << 9
    return value


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    args = parser.parse_args()

    directory = Path(args.case)
    lines = (directory / "config.txt").read_text().splitlines()
    config = regs.Config.parse(lines)
    model, _ = top.run_case(directory)
    events = {}
    for clock, name, _ in model.trace.events:
        events.setdefault(name, clock)
    if "switch_req" not in events or "switch_done" not in events:
        raise SystemExit(f"{directory}: the model made no frame-boundary switch")
    arm = next(clock for clock, name, value in config.timed
               if name == "MODE_CTRL" and value & regs.ARM_FRAME)
    new_mode = next(value & 3 for clock, name, value in config.timed if name == "MODE_CTRL")
    request, done = events["switch_req"], events["switch_done"]

    # A timed read has its access phase in the clock after the one given
    arm_seen = arm + 2
    accesses = [arm_seen + MARGIN] + list(range(request + 2 + MARGIN, done - MARGIN, STEP))
    accesses.append(done + 1 + MARGIN)
    writes = [clock for clock, _, _ in config.timed]
    edges = (arm_seen, request + 2, done + 1)
    for access in accesses:
        clock = access - 1
        if any(abs(clock - other) < MARGIN for other in writes):
            continue
        if any(abs(access - edge) < MARGIN for edge in edges):
            continue
        value = mode_status(access, arm_seen, request, done, 0, new_mode)
        config.reads.append((clock, "MODE_STATUS", value, 0xFFFF_FFFF))
    (directory / "config.txt").write_text("\n".join(config.lines()) + "\n")
    print(f"{directory}: request at clock {request}, done at {done}, {len(config.reads)} reads")
    return 0


if __name__ == "__main__":
    sys.exit(main())
