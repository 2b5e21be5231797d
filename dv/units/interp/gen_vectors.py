#!/usr/bin/env python3
"""Stimulus and expected files for the interpolator tests, from doc/units/interp.rst."""

import argparse
import collections
import math
import os
import random
import sys
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sw_model import interp as project_interp  # noqa: E402
from sw_model.words import NcoCtrl, SampleWord, SwitchReq  # noqa: E402

NCO_W = 24
STEP_MIN = 1048576
STEP_MAX = 16525557
LEAD = 32
PIPE = 6
ABA = 0
ABBA = 1
RESET_PAIR = (STEP_MIN, 1 << 20, 0)


def sat(value, low, high):
    return max(low, min(high, value))


def seed(index):
    return (2**37 // (2**23 + 2**14 * index + 2**13) + 1) // 2


SEEDS = [seed(i) for i in range(512)]


def reciprocal(r):
    """floor(2^40 / r) by seed, Newton step and remainder check."""
    shift = 0
    while not (r << shift) & (1 << 23):
        shift += 1
    x = r << shift
    y0 = SEEDS[(x >> 14) & 511]
    p = x * y0
    e = ((1 << 37) - 1 - p) >> 13
    y1 = (y0 * e) >> 10
    q1 = (y1 >> (9 - shift)) + 1
    rem = (1 << 40) - q1 * r
    if rem < 0:
        return q1 - 1
    if rem >= r:
        return q1 + 1
    return q1


def step_pair(nominal, freq):
    """(r, q, clamped) for a nominal step and a relative frequency."""
    raw = nominal + ((nominal * freq) >> 24)
    r = sat(raw, STEP_MIN, STEP_MAX)
    return (r, reciprocal(r), int(r != raw))


def clamp_step(value):
    return sat(value, STEP_MIN, STEP_MAX)


def behind(a, b):
    return ((a - b) & 0xFFFF) >= 0x8000


def sat10(value):
    return sat(value, -512, 511)


def farrow(window, mu):
    x0, x1, x2, x3 = window
    t = 1024 - mu
    a = x3 - x2 - x1 + x0
    b = -x3 + 3 * x2 - x1 - x0
    u = t * a + (b << 10)
    return sat10(x1 + ((t * u + (1 << 20)) >> 21))


class Model:
    """Clock-accurate model of sw_interp as specified."""

    def __init__(self):
        self.events = collections.Counter()
        self.reset()

    def reset(self):
        self.clock = 0
        self.freq = 0
        self.nominal = [0, 0]
        self.select = 0
        self.target = ABA
        self.kick = 0
        self.phase = 0
        self.index = 0
        self.armed = 0
        self.boundary = 0
        self.mode = 0
        self.tag_mode = 0
        self.fe_done = 0
        self.fe_check = 0
        self.ack = 0
        self.fe = 0
        self.clamp = 0
        self.scale = 0
        self.history = [[0] * 4 for _ in range(3)]
        self.held = None
        self.pipe_inputs = [[], [], []]
        self.pipe_out = [RESET_PAIR, RESET_PAIR, RESET_PAIR]
        self.operand = [self.operands(RESET_PAIR, 0), self.operands(RESET_PAIR, 0)]
        self.operand[0]["lane0_clamped"] = 0
        self.operand[1]["lane0_clamped"] = 0
        self.scheduled = {}
        self.compactor = []
        self.out_index = 0
        self.word = None

    @staticmethod
    def operands(pair, kick):
        r, q, clamped = pair
        raw = r + kick
        lane0 = sat(raw, 0, STEP_MAX)
        return {"r": r, "q": q, "clamped": clamped, "r0": lane0,
                "lane0_clamped": int(lane0 != raw)}

    def outputs(self):
        return {
            "word": self.word,
            "index": self.index,
            "ack": self.ack,
            "fe": self.fe,
            "clamp": self.clamp,
            "step": self.pipe_out[self.select][0],
        }

    def run_word(self, samples, op, other, armed, forward, backward):
        lanes = []
        stepped_lane = None
        p = self.phase
        index = self.index
        rate = op
        switched = False
        for lane in range(4):
            step = op["r0"] if lane == 0 else rate["r"]
            s = p + step
            if s < (1 << 24):
                p = s
                continue
            res = s - (1 << 24)
            q = rate["q"]
            mu = min((res * q) >> 30, 1023)
            is_boundary = 0
            p = res
            if armed and (forward or backward) and index == (self.boundary - 1) & 0xFFFF:
                stepped_lane = lane
                if forward:
                    p = min(res + (1 << 23), (1 << 24) - 1)
                    self.events["forward saturated" if res >= 1 << 23 else "forward"] += 1
                else:
                    p = res - (1 << 23)
                    self.events["backward negative" if p < 0 else "backward"] += 1
            if armed and index == self.boundary:
                p = min((res >> 12) * self.scale, (1 << 24) - 1)
                rate = other
                switched = True
                armed = False
                is_boundary = 1
                self.events["switch"] += 1
                if stepped_lane is not None:
                    self.events["half step and switch in one word"] += 1
            if mu == 1023:
                self.events["mu saturated"] += 1
            lanes.append((lane, mu, is_boundary))
            index = (index + 1) & 0xFFFF
        return p, index, lanes, switched

    def step(self, stim):
        """Advance one clock. Returns the outputs seen during this clock."""
        if not stim["rst_n"]:
            self.reset()
            return self.outputs()
        out = self.outputs()
        clear = stim["soft"]
        if clear:
            self.reset()
            return out

        word = stim["valid"]
        load_active = stim["load_active"]
        switch_now = stim["switch_now"]
        sel = self.select

        # Pipeline outputs for the end of this clock
        nominal_active = self.nominal[sel]
        inputs = [(self.nominal[0], self.freq), (self.nominal[1], self.freq),
                  (nominal_active, 0)]
        for p in range(3):
            self.pipe_inputs[p].append(inputs[p])
        new_pipe_out = list(self.pipe_out)
        if self.clock >= PIPE - 1:
            for p in range(3):
                nominal, freq = self.pipe_inputs[p][self.clock - (PIPE - 1)]
                new_pipe_out[p] = step_pair(nominal, freq)

        # Kick register
        kick_next = 0 if word else self.kick
        if stim["kick_valid"]:
            kick_next += stim["kick"]
        kick_next = sat(kick_next, -(1 << 24), (1 << 24) - 1)
        if switch_now:
            kick_next = 0

        # Request
        take = stim["req_valid"] and not self.armed and not self.ack and not switch_now \
            and not load_active
        armed = self.armed and not switch_now and not load_active
        forward = stim["pend_target"] != self.target and self.target == ABA
        backward = stim["pend_target"] != self.target and self.target == ABBA

        # The front-end switch looks at the index one clock after the word
        fe_point = (self.boundary - LEAD) & 0xFFFF
        fe_hit = armed and not self.fe_done and self.fe_check and not behind(self.index, fe_point)

        # Accumulator
        switch_hit = False
        clamp_next = 0
        if word:
            op = self.operand[sel]
            self.events["pair clamped"] += op["clamped"]
            self.events["lane 0 clamped"] += op["lane0_clamped"]
            other = self.operand[1 - sel]
            phase, index, lanes, switch_hit = self.run_word(
                stim["samples"], op, other, armed, forward, backward)
            self.events[f"{len(lanes)} bits"] += 1
            if phase < 0:
                self.events["negative phase"] += 1
            clamp_next = int(bool(op["clamped"] or op["lane0_clamped"]))

            # The bits of the previous word are interpolated now
            old = self.history
            new_history = [list(stim["samples"]), old[0], old[1]]
            if self.held is not None:
                stream = old[1][2:4] + old[0] + [stim["samples"][0]]
                values = []
                for lane, mu, is_boundary in self.held:
                    values.append((farrow(stream[lane:lane + 4], mu), is_boundary))
                if values:
                    self.scheduled[self.clock + 4] = values
            self.history = new_history
            self.held = lanes
            self.phase = phase
            self.index = index

        # Compactor input in this clock
        entering = self.scheduled.pop(self.clock, [])
        self.compactor.extend(entering)
        word_out = None
        if len(self.compactor) >= 4:
            first = self.compactor[:4]
            self.compactor = self.compactor[4:]
            tag = (0, 0, 0)
            for lane, (_, is_boundary) in enumerate(first):
                if is_boundary:
                    tag = (1, lane, self.tag_mode)
            word_out = (self.out_index, [value for value, _ in first], tag)
            self.out_index = (self.out_index + 4) & 0xFFFF

        # Scale register from this clock's values
        self.scale = ((clamp_step(stim["pend_step"]) * self.pipe_out[2][1]) >> 28) & 0xFFFF

        # Registers
        new_nominal = list(self.nominal)
        for p in range(2):
            if p == sel:
                if load_active:
                    new_nominal[p] = stim["act_step"]
                elif switch_now:
                    new_nominal[p] = stim["pend_step"]
            else:
                new_nominal[p] = stim["pend_step"]
        if load_active:
            self.target = stim["act_target"]
        elif switch_now or switch_hit:
            self.target = stim["pend_target"]
        if switch_hit:
            self.select = 1 - sel
            self.tag_mode = self.mode

        self.ack = int(take)
        self.fe = int(fe_hit)
        self.fe_check = word
        if take:
            self.armed = 1
            self.boundary = stim["req_index"]
            self.mode = stim["req_mode"]
            self.fe_done = 0
        elif switch_now or load_active or switch_hit:
            self.armed = 0
        if fe_hit:
            self.fe_done = 1

        if stim["freq_valid"]:
            self.freq = stim["freq"]
        self.nominal = new_nominal
        self.operand = [self.operands(self.pipe_out[p], kick_next) for p in range(2)]
        self.pipe_out = new_pipe_out
        self.kick = kick_next
        self.clamp = clamp_next
        self.word = word_out
        self.clock += 1
        return out


FIELDS = ["rst_n", "soft", "valid", "samples", "freq_valid", "freq", "kick_valid", "kick",
          "load_active", "switch_now", "act_step", "act_target", "pend_step", "pend_target",
          "req_valid", "req_index", "req_mode"]


def blank(cfg):
    return {"rst_n": 1, "soft": 0, "valid": 0, "samples": [0, 0, 0, 0], "freq_valid": 0,
            "freq": 0, "kick_valid": 0, "kick": 0, "load_active": 0, "switch_now": 0,
            "act_step": cfg["act_step"], "act_target": cfg["act_target"],
            "pend_step": cfg["pend_step"], "pend_target": cfg["pend_target"],
            "req_valid": 0, "req_index": 0, "req_mode": 0}


def hexs(value, bits):
    return format(value & ((1 << bits) - 1), "x")


def stim_line(s):
    parts = [hexs(s["rst_n"], 1), hexs(s["soft"], 1), hexs(s["valid"], 1)]
    parts += [hexs(v, 10) for v in s["samples"]]
    parts += [hexs(s["freq_valid"], 1), hexs(s["freq"], 21), hexs(s["kick_valid"], 1),
              hexs(s["kick"], 22), hexs(s["load_active"], 1), hexs(s["switch_now"], 1),
              hexs(s["act_step"], 24), hexs(s["act_target"], 1), hexs(s["pend_step"], 24),
              hexs(s["pend_target"], 1), hexs(s["req_valid"], 1), hexs(s["req_index"], 16),
              hexs(s["req_mode"], 2)]
    return " ".join(parts)


def exp_line(o):
    if o["word"] is None:
        word = [0, 0, 0, 0, 0, 0, 0, 0, 0]
    else:
        index, values, tag = o["word"]
        word = [1, index] + values + list(tag)
    parts = [hexs(word[0], 1), hexs(word[1], 16)] + [hexs(v, 10) for v in word[2:6]]
    parts += [hexs(word[6], 1), hexs(word[7], 2), hexs(word[8], 2), hexs(o["index"], 16),
              hexs(o["ack"], 1), hexs(o["fe"], 1), hexs(o["clamp"], 1), hexs(o["step"], 24)]
    return " ".join(parts)


# Cross-check against the project model

REPORTED = 5
SIGNED_FIELDS = {3: 10, 4: 10, 5: 10, 6: 10, 8: 21, 10: 22}


def parse_stim(line):
    values = [int(field, 16) for field in line.split()]
    for position, width in SIGNED_FIELDS.items():
        if values[position] >> (width - 1):
            values[position] -= 1 << width
    return dict(zip(FIELDS, values[:3] + [values[3:7]] + values[7:]))


def project_cfg(step, target):
    return SimpleNamespace(nco=SimpleNamespace(step=step), detect=SimpleNamespace(target=target))


class ProjectRun:
    """Replays the stimulus through sw_model.interp and renders its expected lines."""

    def __init__(self):
        self.unit = project_interp.Interp(None)
        self.words = {}
        self.pulses = set()
        self.requested = False

    def flush(self, keep_until):
        self.words = {t: word for t, word in self.words.items() if t <= keep_until}
        self.pulses = {pulse for pulse in self.pulses if pulse[0] <= keep_until}

    def step(self, t):
        # step_o shows the pair that a word in the next clock would use
        when = t + 1 - project_interp.STEP_DELAY
        return project_interp.step_pair(self.unit.r_nom(when), self.unit.freq(when))[0]

    def clock(self, t, s):
        if not s["rst_n"]:
            self.flush(t - 1)
            self.unit = project_interp.Interp(None)
            self.requested = False
            return self.line(t, self.step(t))
        step = self.step(t)
        if s["soft"]:
            self.flush(t)
            self.unit.soft_reset(t)
            self.requested = False
            return self.line(t, step)

        unit = self.unit
        pending = project_cfg(s["pend_step"], s["pend_target"])
        unit.set_pending(pending)
        if s["load_active"]:
            unit.load(t, project_cfg(s["act_step"], s["act_target"]))
        elif s["switch_now"]:
            unit.load(t, pending, restart=True)
        unit.nco_ctrl(t, NcoCtrl(freq_valid=s["freq_valid"], freq=s["freq"],
                                 kick_valid=s["kick_valid"], kick=s["kick"]))

        # The stimulus holds a request until the acknowledge, the model takes it once
        if not s["req_valid"]:
            self.requested = False
        elif not self.requested and not s["load_active"] and not s["switch_now"]:
            unit.switch_req(t, SwitchReq(valid=1, index=s["req_index"], mode=s["req_mode"]))
            self.requested = True

        if s["valid"]:
            for when, word in unit.push(t, SampleWord(valid=1, sample=tuple(s["samples"]))):
                self.words[when] = word
        self.pulses |= {(when, name) for when, name, _ in unit.take_events()}
        return self.line(t, step)

    def line(self, t, step):
        out = {"index": self.unit.nco_index(t), "ack": int((t, "switch_ack") in self.pulses),
               "fe": int((t, "fe_switch") in self.pulses),
               "clamp": int((t, "clamp") in self.pulses), "step": step, "word": None}
        word = self.words.get(t)
        if word is not None:
            tag = (word.tag.active, word.tag.lane, word.tag.mode)
            out["word"] = (word.index, list(word.sample), tag)
        return exp_line(out)


def compare(scenario):
    project = ProjectRun()
    theirs = [project.clock(t, parse_stim(line)) for t, line in enumerate(scenario.stims)]
    problems = [f"clock {t}: local {mine}, project model {other}"
                for t, (mine, other) in enumerate(zip(scenario.exps, theirs)) if mine != other]
    if len(scenario.exps) != len(theirs):
        problems.append(f"{len(scenario.exps)} clocks locally, {len(theirs)} in the project model")
    return problems


class Scenario:
    """Builds a clock-by-clock stimulus and runs the model alongside."""

    def __init__(self, rng, act_step, act_target=ABA):
        self.rng = rng
        self.cfg = {"act_step": act_step, "act_target": act_target,
                    "pend_step": act_step, "pend_target": act_target}
        self.model = Model()
        self.stims = []
        self.exps = []
        self.signal_phase = 0.0
        self.request = None
        self.acked = 0
        self.switches = 0

    def sample(self):
        self.signal_phase += 0.37 + 0.2 * self.rng.random()
        value = int(300 * math.sin(self.signal_phase) + self.rng.randint(-60, 60))
        return sat10(value)

    def clock(self, **overrides):
        s = blank(self.cfg)
        if self.request is not None:
            s["req_valid"] = 1
            s["req_index"], s["req_mode"] = self.request
        s.update(overrides)
        if s["valid"] and "samples" not in overrides:
            s["samples"] = [self.sample() for _ in range(4)]
        out = self.model.step(s)
        if out["ack"]:
            self.request = None
        self.stims.append(stim_line(s))
        self.exps.append(exp_line(out))
        return out

    def start(self):
        self.clock(rst_n=0)
        self.clock(load_active=1)

    def run(self, clocks, period=1, density=1.0, freq=None, kick=None):
        for n in range(clocks):
            valid = int(n % period == 0 and self.rng.random() < density)
            extra = {}
            if freq is not None and self.rng.random() < freq[0]:
                extra["freq_valid"] = 1
                extra["freq"] = self.rng.randint(-freq[1], freq[1])
            if kick is not None and self.rng.random() < kick[0]:
                extra["kick_valid"] = 1
                extra["kick"] = self.rng.randint(-kick[1], kick[1])
            self.clock(valid=valid, **extra)

    def frame_switch(self, new_step, new_target, mode, lead=160, period=1):
        self.cfg["pend_step"] = new_step
        self.cfg["pend_target"] = new_target
        for _ in range(10):
            self.clock(valid=0)
        boundary = (self.model.index + lead) & 0xFFFF
        self.request = (boundary, mode)
        n = 0
        while self.model.armed or self.request is not None:
            self.clock(valid=int(n % period == 0))
            n += 1
        self.cfg["act_step"] = new_step
        self.cfg["act_target"] = new_target
        return boundary

    def write(self, out_dir, name):
        with open(os.path.join(out_dir, name + ".stim"), "w", encoding="ascii") as handle:
            handle.write("\n".join(self.stims) + "\n")
        with open(os.path.join(out_dir, name + ".exp"), "w", encoding="ascii") as handle:
            handle.write("\n".join(self.exps) + "\n")


def step_of(ratio):
    return round(ratio * (1 << 24))


def build(name, seed_value):
    rng = random.Random(seed_value)
    if name == "interp_burst":
        sc = Scenario(rng, step_of(0.984))
        sc.start()
        sc.run(3000)
        sc.run(2000, density=0.7)
        sc.run(2000, period=2)
        sc.run(1500, freq=(0.05, 300000))
        sc.run(1500, kick=(0.3, 400000))
    elif name == "interp_rates":
        sc = Scenario(rng, step_of(0.65400))
        sc.start()
        sc.run(1500, period=2, freq=(0.05, 200000), kick=(0.2, 300000))
        sc.run(3000, period=8, freq=(0.02, (1 << 20) - 1), kick=(0.2, (1 << 21) - 1))
        sc.run(1500, freq=(0.1, (1 << 20) - 1), kick=(0.5, (1 << 21) - 1))
        sc.clock(freq_valid=1, freq=(1 << 20) - 1)
        sc.run(300)
        sc.clock(freq_valid=1, freq=-(1 << 20))
        sc.run(300, period=2)
        sc.cfg["act_step"] = step_of(0.108)
        sc.clock(load_active=1)
        sc.run(2000, period=8, kick=(0.1, 100000))
        sc.cfg["pend_step"] = step_of(0.864)
        sc.clock(switch_now=1, kick_valid=1, kick=5000)
        sc.cfg["act_step"] = step_of(0.864)
        sc.run(2000, period=8, freq=(0.05, 20000))
        sc.cfg["act_step"] = step_of(0.064)
        sc.clock(load_active=1, freq_valid=1, freq=-(1 << 20))
        sc.run(1500, period=8, kick=(0.5, (1 << 21) - 1))
        sc.clock(freq_valid=1, freq=0)
        sc.run(1500, period=4, kick=(0.5, (1 << 21) - 1))
    elif name == "interp_switch":
        sc = Scenario(rng, step_of(0.654), ABBA)
        sc.start()
        sc.run(600, period=8)
        sc.frame_switch(step_of(0.86436), ABBA, 1, period=8)
        sc.run(600, period=8)
        sc.frame_switch(step_of(0.10804), ABBA, 2, period=8)
        sc.run(1500, period=8)
        sc.frame_switch(step_of(0.654), ABBA, 3, lead=140, period=8)
        sc.run(300, period=8)
        sc.cfg["act_step"] = step_of(0.825)
        sc.cfg["act_target"] = ABA
        sc.cfg["pend_step"] = step_of(0.825)
        sc.cfg["pend_target"] = ABA
        sc.clock(switch_now=1)
        sc.run(600, freq=(0.05, 50000), kick=(0.2, 100000))
        for turn in range(8):
            target = ABBA if turn % 2 == 0 else ABA
            ratio = [0.654, 0.9375, 0.825, 0.40][turn % 4]
            sc.frame_switch(step_of(ratio), target, turn % 4, lead=130 + 7 * turn,
                            period=1 + turn % 2)
            sc.run(400 + 37 * turn, period=1 + turn % 2, freq=(0.05, 30000),
                   kick=(0.2, 50000))
        for turn in range(24):
            target = ABA if turn % 2 == 0 else ABBA
            ratio = [0.108, 0.2, 0.3, 0.45, 0.7, 0.95][turn % 6]
            sc.frame_switch(step_of(ratio), target, turn % 4, lead=129 + 3 * turn,
                            period=[8, 4, 2, 1][turn % 4])
            sc.run(300, period=[8, 4, 2, 1][turn % 4], freq=(0.05, 30000), kick=(0.2, 50000))
    elif name == "interp_reset":
        sc = Scenario(rng, step_of(0.9375))
        sc.start()
        sc.run(700, freq=(0.05, 30000), kick=(0.2, 100000))
        for turn in range(6):
            sc.clock(valid=1, soft=1)
            if turn % 2:
                sc.clock(valid=1, soft=1)
            sc.clock(valid=1, load_active=1)
            sc.run(300 + 50 * turn, period=1 + turn % 2, freq=(0.05, 30000),
                   kick=(0.2, 100000))
            sc.clock(valid=1, rst_n=0)
            sc.clock(valid=1, load_active=1)
            sc.run(250, kick=(0.2, 100000))
            sc.cfg["pend_step"] = step_of(0.654)
            sc.cfg["pend_target"] = ABBA
            sc.request = ((sc.model.index + 150) & 0xFFFF, 1)
            sc.run(20 + 15 * turn)
            if turn % 2:
                sc.clock(valid=1, soft=1)
            else:
                sc.clock(valid=1, rst_n=0)
            sc.request = None
            sc.cfg["pend_step"] = sc.cfg["act_step"]
            sc.cfg["pend_target"] = sc.cfg["act_target"]
            sc.clock(valid=1, load_active=1)
            sc.run(200)
    else:
        raise SystemExit(f"unknown test {name}")
    return sc


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    sc = build(args.name, args.seed)
    sc.write(args.out, args.name)
    events = ", ".join(f"{key} {value}" for key, value in sorted(sc.model.events.items()))
    print(f"{args.name}: {events}")

    problems = compare(sc)
    for problem in problems[:REPORTED]:
        print(problem)
    if problems:
        sys.exit(f"{args.name}: the project model and the local implementation disagree "
                 f"({len(problems)} clocks)")


if __name__ == "__main__":
    main()
