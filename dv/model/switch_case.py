#!/usr/bin/env python3
"""Write a top-level case with frame-boundary switches between two rows of one decimation."""

import argparse
import json
import sys
from pathlib import Path

from gen_case import NCO_LATENCY_CLOCKS, SWITCH_LEAD, SWITCH_TARGETS, bit_clock, frame_after, target_fields
from sw_model import channel, formats, regs, top

# The Viterbi detector feeds the framer in every switch case, so the equalizer, the level
# adaptation, the baseline loop and the defect detector all run across the switch
VITERBI = {"detect__detector": 1}


def target_of(row):
    return 1 if formats.find(row).target == "abba" else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--row", required=True)
    parser.add_argument("--other", required=True, help="row switched to, the same row for a target switch")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--bits", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    first, other = formats.find(args.row), formats.find(args.other)
    if first.decim != other.decim:
        raise SystemExit(f"{args.row} and {args.other} differ in decimation")
    # The same row with the other target is a target switch
    target = 1 - target_of(args.row) if args.row == args.other else None

    config = regs.Config()
    config.tables[0] = formats.mode_words(args.row, **VITERBI)
    config.tables[1] = formats.mode_words(args.other, **VITERBI, **target_fields(target))
    config.regs.append(("IRQ_ENABLE", 0x3FFF))

    # There and back again, two frames apart, so both directions of the pair are crossed
    impairments = {"freq_offset": 0.004, "snr_db": 30.0, "phase": 0.3}
    plain = channel.generate(args.row, args.bits, args.seed, **impairments)
    there = frame_after(plain, args.bits // 3)
    back = there + 2 * other.frame_len
    switches = [(args.other, there), (args.row, back)]
    chan = channel.generate(args.row, args.bits, args.seed, switch=switches, **impairments)
    for boundary, value in ((there, 0x101), (back, 0x100)):
        config.timed.append((bit_clock(chan, boundary - SWITCH_LEAD) - NCO_LATENCY_CLOCKS, "MODE_CTRL", value))

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "config.txt").write_text("\n".join(config.lines()) + "\n")
    top.write_adc(out / "adc.txt", chan.valid, chan.adc)
    channel.write_truth(chan, out / "truth.txt")
    (out / "ready.txt").unlink(missing_ok=True)
    info = {"scenario": f"switch_pair {args.row} {args.other}", "seed": args.seed, "bits": args.bits,
            "sampled_bits": chan.sampled_bits, "channel": chan.params, "row": args.row,
            "targets": dict(SWITCH_TARGETS), "switches": switches,
            "corner_targets": {"switch_done": 2}}
    model, words = top.run_case(out)
    info["corners"] = {"switch_done": sum(1 for _, name, _ in model.trace.events if name == "switch_done")}
    (out / "case.json").write_text(json.dumps(info, indent=1, default=str) + "\n")
    print(f"{out}: {chan.valid.size} clocks, {len(words)} beats, switches at {there} and {back}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
