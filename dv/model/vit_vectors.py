#!/usr/bin/env python3
"""Stimulus and expected files for the sw_viterbi testbench, expected values from the model."""

import argparse
import random
import sys
from pathlib import Path

from sw_model import viterbi

LANES = 4
CURSOR = 5
TARGETS = {"aba": 0, "abba": 1}


class Mode:
    def __init__(self):
        self.target, self.a, self.b, self.threshold = 1, 60, 150, 32

    def copy(self):
        other = Mode()
        other.__dict__.update(self.__dict__)
        return other

    def fields(self):
        return [self.target, self.a, self.b, self.threshold]


class Channel:
    """NRZ bits with bounded runs, shaped to a PR target and delayed by the equalizer's
    cursor, with noise, offset and full-scale samples."""

    def __init__(self, rng):
        self.rng = rng
        self.bits = []
        self.targets = []
        self.run_min, self.run_max = 2, 8
        self.target, self.a, self.b = 1, 60, 150
        self.noise = 0.0
        self.offset = 0.0
        self.gain = 1.0
        self.full_scale = 0.0
        self.value = 0
        self.left = 0

    def extend(self, count):
        while len(self.bits) < count:
            if self.left == 0:
                self.value ^= 1
                self.left = self.rng.randint(self.run_min, self.run_max)
            self.left -= 1
            self.bits.append(self.value)
            self.targets.append((self.target, self.a, self.b))

    def sample(self, n):
        """z[n], the sample of bit n - 5."""
        bit = n - CURSOR
        self.extend(n + 2)
        if bit < 2:
            return 0
        target, a, b = self.targets[bit]
        s = [2 * self.bits[k] - 1 for k in range(bit - 2, bit + 2)]
        value = a * (s[0] + s[3]) + b * (s[1] + s[2]) if target else a * (s[1] + s[3]) + b * s[2]
        value = self.gain * value + self.offset + self.rng.gauss(0.0, self.noise)
        if self.rng.random() < self.full_scale:
            value = self.rng.choice((-512, 511))
        return max(-512, min(511, int(round(value))))


def blank(state):
    return {"rst_n": 1, "soft_rst": 0, "load_active": 0, "switch_now": 0,
            "level_freeze": state["level_freeze"], "defect_freeze": 0,
            "active": state["active"], "pending": state["pending"],
            "valid": 0, "index": 0, "samples": [0] * LANES, "defect": 0, "tag": 0}


def expand(lines, seed):
    rng = random.Random(seed)
    state = {"modes": {}, "active": Mode(), "pending": Mode(), "level_freeze": 0,
             "bubbles": 0.0, "freeze_rate": 0.0, "defects": 0.0, "index": 0}
    channel = Channel(rng)
    clocks = []
    count = [0]

    def word(stim, tag_lane=None):
        base = count[0]
        count[0] += LANES
        stim["valid"] = 1
        stim["index"] = state["index"]
        stim["samples"] = [channel.sample(base + lane) for lane in range(LANES)]
        stim["defect"] = sum(1 << lane for lane in range(LANES) if rng.random() < state["defects"])
        if tag_lane is not None:
            stim["tag"] = 0x10 | (tag_lane << 2) | 1
        state["index"] = (state["index"] + LANES) & 0xFFFF
        clocks.append(stim)

    for raw in lines:
        tokens = raw.split("#")[0].split()
        if not tokens:
            continue
        op, args = tokens[0], tokens[1:]
        values = dict(token.split("=") for token in args if "=" in token)
        if op == "mode":
            mode = state["modes"].get(args[0], Mode()).copy()
            for key, value in values.items():
                setattr(mode, key, TARGETS[value] if key == "target" else int(value, 0))
            state["modes"][args[0]] = mode
        elif op in ("active", "pending"):
            state[op] = state["modes"][args[0]]
        elif op == "channel":
            for key, value in values.items():
                if key == "target":
                    channel.target = TARGETS[value]
                elif key == "runs":
                    channel.run_min, channel.run_max = (int(v) for v in value.split(","))
                elif key in ("a", "b"):
                    setattr(channel, key, int(value))
                else:
                    setattr(channel, key, float(value))
        elif op == "index":
            state["index"] = int(args[0], 0)
        elif op in ("bubbles", "freeze_rate", "defects"):
            state[op] = float(args[0])
        elif op == "level_freeze":
            state["level_freeze"] = int(args[0])
        elif op == "words":
            for _ in range(int(args[0])):
                while rng.random() < state["bubbles"]:
                    clocks.append(blank(state))
                stim = blank(state)
                stim["defect_freeze"] = int(rng.random() < state["freeze_rate"])
                word(stim)
        elif op == "idle":
            clocks.extend(blank(state) for _ in range(int(args[0])))
        elif op in ("load", "switch_now"):
            stim = blank(state)
            stim["load_active" if op == "load" else "switch_now"] = 1
            clocks.append(stim)
        elif op == "tag":
            # The channel takes the pending target from bit B = index + lane on
            lane = int(args[0])
            bit = count[0] + lane
            channel.extend(bit)
            new = state["pending"]
            channel.target, channel.a, channel.b = new.target, new.a, new.b
            word(blank(state), lane)
        elif op in ("soft_reset", "reset"):
            for _ in range(int(args[0])):
                stim = blank(state)
                stim["soft_rst" if op == "soft_reset" else "rst_n"] = 1 if op == "soft_reset" else 0
                if op == "soft_reset" and rng.random() < 0.5:
                    stim["valid"] = 1
                    stim["samples"] = [rng.randint(-512, 511) for _ in range(LANES)]
                clocks.append(stim)
            state["index"] = 0
        else:
            raise ValueError(f"unknown case step {op}")
    clocks.extend(blank(state) for _ in range(24))
    return clocks


def stim_line(stim):
    fields = [stim["rst_n"], stim["soft_rst"], stim["load_active"], stim["switch_now"],
              stim["level_freeze"], stim["defect_freeze"]]
    fields += stim["active"].fields() + stim["pending"].fields()
    fields += [stim["valid"], stim["index"]] + [s & 0x3FF for s in stim["samples"]]
    fields += [stim["defect"], stim["tag"]]
    return " ".join(f"{v:x}" for v in fields)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    clocks = expand(Path(args.case).read_text().splitlines(), args.seed)
    stim = [stim_line(item) for item in clocks]
    expect = viterbi.replay(stim)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "stim.txt").write_text("\n".join(stim) + "\n")
    (out / "expect.txt").write_text("\n".join(expect) + "\n")
    words = sum(1 for line in expect if line.startswith("1 "))
    print(f"{len(clocks)} clocks, {words} decided words")
    return 0 if words else 1


if __name__ == "__main__":
    sys.exit(main())
