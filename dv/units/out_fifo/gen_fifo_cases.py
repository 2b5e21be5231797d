#!/usr/bin/env python3
"""Write per-clock stimulus for the output FIFO testbench."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))

from unit_vectors import write_lines  # noqa: E402

WORD_BITS = 75
DEPTH = 16
DISCONTINUITY_BIT = 67


class Writer:
    def __init__(self, rng, flag_rate):
        self.rng = rng
        self.flag_rate = flag_rate
        self.lines = []

    def clock(self, rst_n=1, dp_reset=0, tready=1, valid=0, word=None):
        if word is None:
            word = self.rng.getrandbits(WORD_BITS) if valid else 0
            # Keep most incoming flags clear so that the FIFO's own marking is visible
            if self.rng.random() >= self.flag_rate:
                word &= ~(1 << DISCONTINUITY_BIT)
        self.lines.append(f"{rst_n} {dp_reset} {tready} {valid} {word:019x}")

    def idle(self, count, tready=1):
        for _ in range(count):
            self.clock(tready=tready)


def directed(rng):
    out = Writer(rng, flag_rate=0.0)

    # reset, then a word in the first clock after release
    for _ in range(3):
        out.clock(rst_n=0, valid=1)
    out.clock(valid=1)
    out.clock(valid=1, tready=0)
    out.idle(4)

    # overflow with tready held low, then drain and resume
    for _ in range(DEPTH + 8):
        out.clock(tready=0, valid=1)
    for _ in range(DEPTH + 4):
        out.clock(tready=1, valid=0)
    for _ in range(6):
        out.clock(tready=1, valid=1)
    out.idle(4)

    # soft reset under backpressure with a beat presented
    for _ in range(5):
        out.clock(tready=0, valid=1)
    for _ in range(6):
        out.clock(dp_reset=1, tready=0, valid=1)
    for _ in range(3):
        out.clock(dp_reset=1, tready=1, valid=0)
    out.clock(tready=0, valid=1)
    out.idle(8)

    # soft reset with the FIFO empty
    out.clock(dp_reset=1)
    out.clock(valid=1)
    out.idle(3)

    # reset under traffic with a full FIFO, then traffic in the first clock
    for _ in range(DEPTH + 2):
        out.clock(tready=0, valid=1)
    out.clock(rst_n=0, tready=0, valid=1)
    out.clock(rst_n=0, tready=1, valid=1)
    out.clock(tready=1, valid=1)
    out.clock(tready=1, valid=1)
    out.idle(4)
    return out.lines


def random_case(rng, clocks):
    out = Writer(rng, flag_rate=0.1)
    for _ in range(3):
        out.clock(rst_n=0)
    phase_left = 0
    ready_prob = valid_prob = 0.5
    for _ in range(clocks):
        if phase_left == 0:
            phase_left = rng.randint(20, 200)
            ready_prob = rng.choice([0.0, 0.1, 0.5, 0.9, 1.0])
            valid_prob = rng.choice([0.1, 0.3, 0.6, 1.0])
        phase_left -= 1
        roll = rng.random()
        if roll < 0.003:
            for _ in range(rng.randint(1, 4)):
                out.clock(rst_n=0, tready=int(rng.random() < ready_prob), valid=int(rng.random() < valid_prob))
            continue
        if roll < 0.010:
            for _ in range(rng.randint(1, 12)):
                out.clock(dp_reset=1, tready=int(rng.random() < ready_prob), valid=int(rng.random() < valid_prob))
            continue
        out.clock(tready=int(rng.random() < ready_prob), valid=int(rng.random() < valid_prob))
    return out.lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", choices=["directed", "random"], required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--clocks", type=int, default=20000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    if args.scenario == "directed":
        lines = directed(rng)
    else:
        lines = random_case(rng, args.clocks)
    write_lines(args.out, ["# rst_n dp_reset tready in_valid word"] + lines)


if __name__ == "__main__":
    main()
