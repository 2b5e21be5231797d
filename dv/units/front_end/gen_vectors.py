#!/usr/bin/env python3
"""Stimulus and expected files for the front-end unit tests."""

import argparse
import random
import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))

from sw_model import front_end as project_front_end  # noqa: E402
from unit_vectors import hex_field, write_vectors  # noqa: E402

LANES = 4
TAPS = 15
LATENCY = 6
FRESH = TAPS - 1  # outputs after a restart that reach back into the zero history
SAMPLE_MIN = -512
SAMPLE_MAX = 511
DECIM = {0: 1, 1: 2, 2: 4, 3: 8}


def clamp(value):
    return max(SAMPLE_MIN, min(SAMPLE_MAX, value))


def gain_sample(code, gain, offset):
    product = (code - 128 - offset) * gain
    return clamp((product + 8) >> 4)


def average(samples):
    count = len(samples)
    if count == 1:
        return samples[0]
    shift = count.bit_length() - 1
    return (sum(samples) + count // 2) >> shift


class Entry:
    def __init__(self, gain=64, offset=0, decim=0, coef=None):
        self.gain = gain
        self.offset = offset
        self.decim = decim
        self.coef = list(coef) if coef else [256] + [0] * (TAPS - 1)

    def line(self, kind):
        fields = [kind, format(self.gain, "x"), hex_field(self.offset, 8), format(self.decim, "x")]
        fields += [hex_field(c, 10) for c in self.coef]
        return " ".join(fields)


class FrontEnd:
    """Stream model of the front end with the documented clock timing."""

    def __init__(self):
        self.reset_copies()
        self.restart_stream()
        self.pending = []
        self.clip_next = 0
        self.last_free = 0

    def reset_copies(self):
        self.gain = 0
        self.offset = 0
        self.decim = 0
        self.coef = [0] * TAPS
        self.coef_stage = [0] * TAPS

    def load(self, entry):
        self.gain = entry.gain
        self.offset = entry.offset
        self.decim = entry.decim
        self.coef = list(entry.coef)
        self.coef_stage = list(entry.coef)

    def restart_stream(self):
        self.group = []
        self.group_marked = False
        self.history = [0] * (TAPS - 1)
        self.computed = 0
        self.marker_wait = False
        self.in_flight_until = -1

    def drop_after(self, clock):
        self.pending = [entry for entry in self.pending if entry[0] <= clock]

    def switch_allowed(self, clock):
        return not self.marker_wait and not self.group_marked and clock > self.in_flight_until

    def step(self, clock, rst_n, soft, load, switch_now, fe_switch, valid, codes, active, pending):
        clip_now = self.clip_next
        self.clip_next = 0

        if not rst_n:
            self.reset_copies()
            self.restart_stream()
            self.drop_after(clock - 1)
            return self.output(clock, force_zero=True)

        if load or switch_now:
            self.load(active if load else pending)
        elif soft:
            self.reset_copies()
        elif fe_switch:
            self.gain = pending.gain
            self.offset = pending.offset
            self.coef_stage = list(pending.coef)
            self.marker_wait = True

        if soft or load or switch_now:
            self.restart_stream()
            self.drop_after(clock)

        if valid and not soft:
            self.clip_next = sum(1 for c in codes if c in (0, 255))
            self.accept(clock, codes)

        result = self.output(clock)
        return result[:6] + (clip_now,)

    def accept(self, clock, codes):
        if self.marker_wait:
            self.group_marked = True
            self.marker_wait = False
        self.group += [gain_sample(c, self.gain, self.offset) for c in codes]
        factor = DECIM[self.decim]
        if len(self.group) < LANES * factor:
            return
        averages = [average(self.group[i * factor:(i + 1) * factor]) for i in range(LANES)]
        if self.group_marked:
            self.coef = list(self.coef_stage)
            self.in_flight_until = clock + 3
        self.group = []
        self.group_marked = False
        window = self.history + averages
        word = []
        for lane in range(LANES):
            acc = sum(self.coef[k] * window[TAPS - 1 + lane - k] for k in range(TAPS))
            word.append(clamp((acc + 128) >> 8))
        self.history = window[LANES:]
        fresh = sum(1 << lane for lane in range(LANES) if self.computed + lane < FRESH)
        self.computed += LANES
        self.pending.append((clock + LATENCY, word, fresh))

    def output(self, clock, force_zero=False):
        word = None
        for entry in self.pending:
            if entry[0] == clock:
                word, fresh = entry[1], entry[2]
        self.pending = [e for e in self.pending if e[0] > clock]
        if force_zero or word is None:
            return (0, 0, 0, 0, 0, 0, 0)
        return (1, *word, fresh, 0)


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.model = FrontEnd()
        self.active = Entry()
        self.pending = Entry()
        self.stim = []
        self.exp = []
        self.clock = 0

    def set_active(self, entry):
        self.active = entry
        self.stim.append(entry.line("A"))

    def set_pending(self, entry):
        self.pending = entry
        self.stim.append(entry.line("P"))

    def cycle(self, codes=None, valid=True, rst_n=1, soft=0, load=0, switch_now=0, fe_switch=0):
        if codes is None:
            codes = [self.rng.randrange(256) for _ in range(LANES)]
        if fe_switch:
            assert self.model.switch_allowed(self.clock), "fe_switch spacing"
        result = self.model.step(self.clock, rst_n, soft, load, switch_now, fe_switch,
                                 valid, codes, self.active, self.pending)
        fields = [rst_n, soft, load, switch_now, fe_switch, int(valid)] + codes
        self.stim.append("C " + " ".join(format(f, "x") for f in fields))
        valid_out, *samples, fresh, clip = result
        self.exp.append(" ".join([format(valid_out, "x")] + [hex_field(s, 10) for s in samples]
                                 + [format(clip, "x"), format(fresh, "x")]))
        self.clock += 1

    def traffic(self, cycles, bubble=0.0, codes=None):
        for _ in range(cycles):
            valid = self.rng.random() >= bubble
            self.cycle(codes=codes() if codes else None, valid=valid)

    def reset(self):
        for _ in range(3):
            self.cycle(rst_n=0, valid=False)
        self.cycle(load=1, valid=False)

    def drain(self):
        self.traffic(12, bubble=1.0)

    def random_entry(self, decim=None, fir=True):
        coef = [self.rng.randrange(-512, 512) for _ in range(TAPS)] if fir else None
        return Entry(gain=self.rng.randrange(256), offset=self.rng.randrange(-128, 128),
                     decim=self.rng.randrange(4) if decim is None else decim, coef=coef)


# Cross-check against the project model

REPORTED = 5
ZERO_FE = SimpleNamespace(gain=0, offset=0, decim=0, coef=[0] * TAPS)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def parse_stim(stim):
    """Clock lines as (controls, entries in force, codes) from the stimulus lines."""
    entries = {}
    clocks = []
    for line in stim:
        kind, *fields = line.split()
        values = [int(field, 16) for field in fields]
        if kind in ("A", "P"):
            entries[kind] = SimpleNamespace(gain=values[0], offset=signed(values[1], 8),
                                            decim=values[2],
                                            coef=[signed(v, 10) for v in values[3:]])
        else:
            clocks.append((values[:6], dict(entries), values[6:]))
    return clocks


def project_run(stim):
    """Expected lines from sw_model.front_end for the same stimulus."""
    clocks = parse_stim(stim)
    accepted = np.array([c[0] and not c[1] and c[5] for c, _, _ in clocks], dtype=bool)
    codes = np.array([lanes for _, _, lanes in clocks], dtype=np.uint8).reshape(-1, LANES)
    unit = None
    copy = ZERO_FE
    running = False
    for clock, ((rst_n, soft, load, switch_now, fe_switch, valid), entry, _) in enumerate(clocks):
        restart = None

        # rst_ni drops the outputs of its own clock too
        if not rst_n:
            copy = ZERO_FE
            if running:
                unit.soft_reset(clock - 1)
            running = False
            continue

        if load or switch_now:
            copy = entry["A"] if load else entry["P"]
            restart = copy
        elif soft:
            copy = ZERO_FE
        if soft:
            if running:
                unit.soft_reset(clock)
            running = False
            continue

        # The model starts a stream only on a restart, the unit on the first word after a reset
        if restart is None and valid and not running:
            restart = copy
        if restart is not None:
            if unit is None:
                segment = project_front_end.Segment(clock, len(clocks) + 64, restart)
                unit = project_front_end.FrontEnd(accepted, codes, [segment])
            else:
                unit.restart(clock, restart)
            running = True
        elif fe_switch and running:
            unit.fe_switch(clock, entry["P"])

    words = {}
    if unit is not None:
        words = {int(c): ([int(v) for v in word], int(fresh))
                 for c, word, fresh in zip(unit.clocks, unit.samples, unit.fresh)}
    clip = project_front_end.clip_counts(accepted, codes)
    lines = []
    for clock, (controls, _, _) in enumerate(clocks):
        word = words.get(clock) if controls[0] else None
        count = int(clip[clock]) if controls[0] else 0
        samples, fresh = word if word is not None else ([0] * LANES, 0)
        lines.append(" ".join([format(int(word is not None), "x")]
                              + [hex_field(v, 10) for v in samples]
                              + [format(count, "x"), format(fresh, "x")]))
    return lines


def compare(writer):
    theirs = project_run(writer.stim)
    problems = [f"clock {clock}: local {mine}, project model {other}"
                for clock, (mine, other) in enumerate(zip(writer.exp, theirs)) if mine != other]
    if len(writer.exp) != len(theirs):
        problems.append(f"{len(writer.exp)} clocks locally, {len(theirs)} in the project model")
    return problems


def case_clip(w):
    rng = w.rng
    w.set_active(Entry())
    w.reset()

    def pinned():
        return [rng.choice([0, 255, 0, 255, rng.randrange(256)]) for _ in range(LANES)]

    for gain, offset in [(64, 0), (255, 0), (255, 127), (255, -128), (16, -128), (0, 0), (128, 100)]:
        w.set_pending(Entry(gain=gain, offset=offset))
        w.cycle(codes=pinned(), switch_now=1)
        w.traffic(40, bubble=0.25, codes=pinned)
    w.set_pending(Entry(gain=255, offset=-128, coef=[511] + [0] * 14))
    w.cycle(codes=pinned(), switch_now=1)
    w.traffic(40, bubble=0.25, codes=pinned)
    w.drain()


def case_decim(w):
    w.set_active(Entry())
    w.reset()
    for decim in [0, 1, 2, 3, 3, 2, 1, 0]:
        w.set_pending(Entry(gain=64 + w.rng.randrange(64), offset=w.rng.randrange(-20, 20), decim=decim))
        w.cycle(switch_now=1)
        w.traffic(120, bubble=0.35)
    for decim in range(4):
        w.set_pending(w.random_entry(decim=decim))
        w.cycle(switch_now=1)
        w.traffic(150, bubble=0.2)
    w.drain()


def case_fir(w):
    rng = w.rng
    w.set_active(Entry())
    w.reset()
    idle = [128] * LANES
    for lane in range(LANES):
        coef = [rng.randrange(-512, 512) for _ in range(TAPS)]
        w.set_pending(Entry(gain=64, offset=0, decim=0, coef=coef))
        w.cycle(codes=idle, switch_now=1)
        w.cycle(codes=[192 if i == lane else 128 for i in range(LANES)])
        for _ in range(8):
            w.cycle(codes=idle, valid=rng.random() > 0.3)
    for _ in range(4):
        w.set_pending(w.random_entry(decim=0))
        w.cycle(switch_now=1)
        w.traffic(60, bubble=0.1)
    w.set_pending(Entry(gain=255, offset=0, coef=[511, -512] * 7 + [511]))
    w.cycle(switch_now=1)
    w.traffic(60, codes=lambda: [rng.choice([0, 255]) for _ in range(LANES)])
    w.drain()


def case_switch(w):
    rng = w.rng
    for decim in range(4):
        w.set_active(w.random_entry(decim=decim))
        w.reset()
        for _ in range(6):
            w.set_pending(w.random_entry(decim=decim))
            gap = 0
            while not w.model.switch_allowed(w.clock) or gap < 5:
                w.traffic(1, bubble=0.3)
                gap += 1
            w.cycle(fe_switch=1, valid=rng.random() > 0.4)
            w.traffic(rng.randrange(1, 20), bubble=0.3)
        w.set_pending(w.random_entry())
        w.traffic(rng.randrange(1, 9), bubble=0.3)
        w.cycle(switch_now=1, valid=rng.random() > 0.3)
        w.traffic(80, bubble=0.3)

    # Restart and fe_switch in one clock, and both restarts in one clock
    w.set_pending(w.random_entry())
    w.cycle(switch_now=1, fe_switch=1)
    w.traffic(40, bubble=0.3)
    w.set_active(w.random_entry())
    w.set_pending(w.random_entry())
    w.cycle(load=1, switch_now=1)
    w.traffic(60, bubble=0.3)
    w.drain()


def case_reset(w):
    rng = w.rng
    for decim in range(4):
        w.set_active(w.random_entry(decim=decim))
        w.reset()
        w.traffic(rng.randrange(30, 60), bubble=0.2)
        for _ in range(rng.randrange(1, 5)):
            w.cycle(soft=1)
        w.cycle(load=1)
        w.traffic(rng.randrange(30, 60), bubble=0.2)
        w.set_active(w.random_entry(decim=decim))
        w.cycle(rst_n=0)
        w.cycle(rst_n=0)
        w.cycle(load=1)
        w.traffic(rng.randrange(30, 60), bubble=0.2)
        w.set_pending(w.random_entry(decim=decim))
        w.cycle(fe_switch=1)
        w.traffic(2)
        w.cycle(soft=1)
        w.cycle(load=1)
        w.traffic(50, bubble=0.2)
    w.drain()


CASES = {
    "fe_clip": case_clip,
    "fe_decim": case_decim,
    "fe_fir": case_fir,
    "fe_switch": case_switch,
    "fe_reset": case_reset,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    writer = Writer(random.Random(args.seed))
    CASES[args.case](writer)
    write_vectors(args.out, writer.stim, writer.exp, stem=args.case)

    problems = compare(writer)
    for problem in problems[:REPORTED]:
        print(problem)
    if problems:
        sys.exit(f"{args.case}: the project model and the local implementation disagree "
                 f"({len(problems)} clocks)")


if __name__ == "__main__":
    main()
