#!/usr/bin/env python3
"""Add quality-monitor programming to a generated top-level case and rerun the model."""

import argparse
import json
import sys
from pathlib import Path

from sw_model import damage, qmon, regs, top
from sw_model import fields as F

# Timed writes of the monitor keep this many clocks from every other timed write, because
# the testbench runs one APB transfer at a time and a late write would shift its clock
SPACING = 8


def free_clock(timed, clock):
    """The first clock at or after clock that keeps SPACING from every timed write."""
    while any(abs(clock - other) < SPACING for other, _, _ in timed):
        clock += 1
    return clock


def align_to_phase_errors(case, config, offsets):
    """Move the last QM_CTRL write to where the model has phase errors at the monitor in
    the given clocks relative to the monitor's access clock w, one clock after the access
    phase of the write begins.

    The averages keep only values from clock w + 1 on, so a phase error in w and one in
    w + 1 show a top level that delivers them one clock late or early.
    """
    last = max((item for item in config.timed if item[1] == "QM_CTRL"), default=None)
    if last is None:
        sys.exit("--jitter-edge needs a QM_CTRL write in the stream")
    (case / "config.txt").write_text("\n".join(config.lines()) + "\n")
    model, _ = top.run_case(case, write=False)
    phase = model.monitor.phase
    others = [item for item in config.timed if item is not last]
    clock = last[0]
    while True:
        clock = free_clock(others, clock)
        if clock > max(phase, default=0):
            sys.exit(f"{case}: no phase errors at offsets {offsets} after clock {last[0]}")
        access = clock + 1 + regs.MONITOR_DELAY
        if all(access + offset in phase for offset in offsets):
            break
        clock += 1
    config.timed = others + [(clock, last[1], last[2])]
    config.timed.sort(key=lambda item: item[0])


def cap_value(args, command=0):
    return (args.tap & 7) | (args.trigger & 3) << 4 | (args.pre & 0x3FF) << 16 | command


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("--qm-ctrl", type=lambda text: int(text, 0), default=0)
    parser.add_argument("--tap", type=int, default=qmon.TAP_DECISIONS)
    parser.add_argument("--trigger", type=int, default=0)
    parser.add_argument("--pre", type=int, default=512)
    parser.add_argument("--arm", type=float, help="arming write, as a fraction of the stream")
    parser.add_argument("--soft", type=float, help="software trigger, as a fraction")
    parser.add_argument("--stop", type=float, help="stop write, as a fraction")
    parser.add_argument("--clear", type=float, help="monitor CLEAR write, as a fraction")
    parser.add_argument("--restart", type=float,
                        help="QM_CTRL write without CLEAR, as a fraction")
    parser.add_argument("--restart-ctrl", type=lambda text: int(text, 0),
                        help="QM_CTRL value of the restart write (default --qm-ctrl)")
    parser.add_argument("--jitter-edge", type=int, nargs="+", metavar="OFFSET",
                        help="move the last QM_CTRL write so that phase errors reach the monitor "
                             "at these offsets from its access phase, e.g. 0 1")
    parser.add_argument("--arm-after-reset", action="store_true",
                        help="arming write in the first clock after the last soft reset ends")
    parser.add_argument("--field", action="append", default=[], metavar="GROUP__NAME=VALUE",
                        help="mode-table field set in every used entry")
    parser.add_argument("--defect-targets", action="store_true",
                        help="measure the defect-recovery targets of the requirements")
    args = parser.parse_args()

    case = Path(args.case)
    config = regs.Config.parse((case / "config.txt").read_text().splitlines())
    clocks, _ = top.read_adc(case / "adc.txt")
    length = clocks.size

    for item in args.field:
        key, value = item.split("=")
        group, name = key.split("__", 1)
        for mode, words in enumerate(config.tables):
            if any(words):
                cfg = regs.decode(words)
                values = {g: dict(vars(getattr(cfg, g))) for g in F.GROUPS}
                values[group][name] = int(value, 0)
                config.tables[mode] = regs.encode(values)

    config.regs += [("QM_CTRL", args.qm_ctrl), ("CAP_CTRL", cap_value(args))]
    writes = [(args.arm, "CAP_CTRL", cap_value(args, qmon.CAP_ARM)),
              (args.soft, "CAP_CTRL", cap_value(args, qmon.CAP_SOFT_TRIGGER)),
              (args.stop, "CAP_CTRL", cap_value(args, qmon.CAP_STOP)),
              (args.restart, "QM_CTRL",
               args.qm_ctrl if args.restart_ctrl is None else args.restart_ctrl),
              (args.clear, "QM_CTRL", args.qm_ctrl | qmon.QM_CLEAR)]
    for fraction, name, value in writes:
        if fraction is None:
            continue
        clock = free_clock(config.timed, int(fraction * length))
        config.timed.append((clock, name, value))
    if args.arm_after_reset:
        # The release write has its access phase one clock after its own, so DP_RESET is
        # low from two clocks after it, where this write's setup phase falls
        release = max(clock for clock, name, value in config.timed if name == "CTRL" and not value & 1)
        config.timed.append((release + 2, "CAP_CTRL", cap_value(args, qmon.CAP_ARM)))
    config.timed.sort(key=lambda item: item[0])
    if args.jitter_edge:
        align_to_phase_errors(case, config, args.jitter_edge)
    (case / "config.txt").write_text("\n".join(config.lines()) + "\n")

    if args.defect_targets:
        info = json.loads((case / "case.json").read_text())
        info["targets"] = dict(damage.DEFECT_TARGETS)
        (case / "case.json").write_text(json.dumps(info, indent=1, default=str) + "\n")

    model, words = top.run_case(case)
    monitor = model.monitor
    state = monitor.read_value(qmon.CAP_STATUS)
    print(f"{case}: {len(words)} beats, capture state {state & 3}, {state >> 16} words, "
          f"{sum(monitor.walk.marks) + sum(monitor.walk.spaces)} runs counted, "
          f"{len(monitor.phase)} phase errors, QM_JITTER {monitor.read_value(qmon.QM_JITTER)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
