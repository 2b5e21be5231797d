#!/usr/bin/env python3
"""Damage the ADC stream of a generated top-level case, then rerun the model on it."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

from sw_model import top

MID_CODE = 128


def stuck_valid(valid, codes, rng, args):
    """adc_valid_i held low for a stretch in mid-stream, codes still toggling."""
    start = int(valid.size * args.at)
    stuck = np.zeros(args.clocks, dtype=bool)
    noise = rng.integers(0, 256, size=(args.clocks, 4)).astype(np.uint8)
    return np.concatenate([valid[:start], stuck, valid[start:]]), np.concatenate([codes[:start], noise, codes[start:]]), start


def flip_samples(valid, codes, rng, args):
    """Short spans of samples mirrored about mid-scale, which turns a bit or two over and
    breaks the run-length constraint."""
    codes = codes.copy()
    words = np.flatnonzero(valid)
    first = int(words.size * args.at)
    places = np.sort(rng.choice(np.arange(first, words.size - 64), size=args.count, replace=False))
    for place in places:
        clock = words[place]
        lane = int(rng.integers(0, 4))
        span = slice(lane, min(lane + args.span, 4))
        mirrored = 2 * MID_CODE - codes[clock, span].astype(np.int64)
        codes[clock, span] = np.clip(mirrored, 0, 255).astype(np.uint8)
    return valid, codes, int(words[places[0]])


def clip_codes(valid, codes, rng, args):
    """Single codes forced to 0 or 255 at random places."""
    codes = codes.copy()
    words = np.flatnonzero(valid)
    first = int(words.size * args.at)
    places = rng.choice(np.arange(first, words.size), size=args.count, replace=False)
    for place in places:
        codes[words[place], int(rng.integers(0, 4))] = 255 if rng.integers(0, 2) else 0
    return valid, codes, int(words[min(places)])


KINDS = {"stuck_valid": stuck_valid, "flip": flip_samples, "clip": clip_codes}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("--kind", choices=sorted(KINDS), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--at", type=float, default=0.5, help="first damage, as a fraction of the stream")
    parser.add_argument("--count", type=int, default=8)
    parser.add_argument("--span", type=int, default=2, help="samples mirrored at each place")
    parser.add_argument("--clocks", type=int, default=2000, help="clocks of a stuck valid")
    args = parser.parse_args()

    case = Path(args.case)
    valid, codes = top.read_adc(case / "adc.txt")
    info = json.loads((case / "case.json").read_text())
    rng = np.random.default_rng(args.seed)
    valid, codes, first = KINDS[args.kind](valid, codes, rng, args)

    # Timed writes after the inserted stretch move with the stream
    if args.kind == "stuck_valid":
        lines = []
        for line in (case / "config.txt").read_text().splitlines():
            parts = line.split()
            if parts and parts[0] == "TIMED" and int(parts[1]) >= first:
                parts[1] = str(int(parts[1]) + args.clocks)
                line = " ".join(parts)
            lines.append(line)
        (case / "config.txt").write_text("\n".join(lines) + "\n")
    top.write_adc(case / "adc.txt", valid, codes)
    info["injected"] = {"kind": args.kind, "first_clock": first, "count": args.count}
    (case / "case.json").write_text(json.dumps(info, indent=1, default=str) + "\n")

    model, words = top.run_case(case)
    print(f"{case}: {args.kind} from clock {first}, {len(words)} beats, "
          f"{model.trace.rll_corrections} RLL corrections")
    return 0


if __name__ == "__main__":
    sys.exit(main())
