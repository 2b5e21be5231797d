#!/usr/bin/env python3
"""Stimulus and expected files for the interpolator tests, from the interpolator unit page."""

import argparse
import collections
import math
import random
import sys
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))

from sw_model import interp as project_interp  # noqa: E402
from sw_model.words import NcoCtrl, SampleWord, SwitchReq  # noqa: E402
from unit_vectors import hex_field, write_vectors  # noqa: E402

NCO_W = 24
FRAC = 19
ONE = 1 << FRAC
FOUR = 4 << FRAC
PERIOD_MIN = 532273
PERIOD_MAX = 8388608
GAP_MIN = ONE // 2
TIME_MIN = -3 * ONE
KICK_MIN = -(1 << 21)
KICK_MAX = (1 << 21) - 1
LEAD = 32
ABA = 0
ABBA = 1
ACTIVE, OTHER, MIXED = "active", "other", "mixed"


def sat(value, low, high):
    return max(low, min(high, value))


def behind(a, b):
    return ((a - b) & 0xFFFF) >= 0x8000


def sat10(value):
    return sat(value, -512, 511)


def farrow(window, mu):
    x0, x1, x2, x3 = window
    a = x3 - x2 - x1 + x0
    b = -x3 + 3 * x2 - x1 - x0
    u = mu * a + (b << 10)
    return sat10(x1 + ((mu * u + (1 << 20)) >> 21))


def period_of(ratio):
    """Nominal period in samples per bit for a rate in bits per sample."""
    return round((1 << FRAC) / ratio)


class Pipeline:
    """One period pipeline: product, clamped period, multiples."""

    def __init__(self):
        self.nominal = 0
        self.product = 0
        self.nominal_copy = 0
        self.period = PERIOD_MIN
        self.clamped = 0
        self.multiple = (PERIOD_MIN, 0)

    def advance(self, freq):
        raw = self.nominal_copy - (self.product >> 24)
        period = sat(raw, PERIOD_MIN, PERIOD_MAX)
        nxt = Pipeline()
        nxt.nominal = self.nominal
        nxt.product = self.nominal * freq
        nxt.nominal_copy = self.nominal
        nxt.period = period
        nxt.clamped = int(period != raw)
        nxt.multiple = (self.period, self.clamped)
        return nxt


class Model:
    """Clock-accurate model of sw_interp as the unit page specifies it."""

    def __init__(self):
        self.events = collections.Counter()
        self.reset()

    def reset(self):
        self.clock = 0
        self.last_count = 0
        self.freq = 0
        self.pipe = [Pipeline(), Pipeline()]
        self.role = 0
        self.target = ABA
        self.kick_product = 0
        self.kick_sum = 0
        self.kick_applied = 0
        self.armed = 0
        self.boundary = 0
        self.tag_carry = 0
        self.operands = self.plain(PERIOD_MIN, 0)
        self.time = 0
        self.index = 0
        self.lanes = []
        self.mode = 0
        self.tag_mode = 0
        self.fe_done = 0
        self.fe_check = 0
        self.ack = 0
        self.fe = 0
        self.clamp = 0
        self.history = [[0] * 4, [0] * 4]
        self.history_fresh = [[1] * 4, [1] * 4]  # the zeros after a reset are fresh
        self.scheduled = {}
        self.compactor = []
        self.out_index = 0
        self.word = None

    @staticmethod
    def plain(period, clamped):
        return {"position": 0, "clamped": clamped,
                "offset": [(j + 1) * period - FOUR for j in range(4)]}

    def outputs(self):
        return {"word": self.word, "index": self.index, "ack": self.ack, "fe": self.fe,
                "clamp": self.clamp, "period": self.pipe[self.role].period}

    def sets(self, pend_target):
        """Operand sets built from the multiples registers of this clock."""
        t_a, clamped_a = self.pipe[self.role].multiple
        t_n, clamped_n = self.pipe[1 - self.role].multiple
        term = ((t_n >> 1) if pend_target == ABA else 0) - \
            ((t_a >> 1) if self.target == ABA else 0) - FOUR
        mixed = {}
        for m in range(1, 5):
            offset = []
            for j in range(4):
                c = j + 1
                if c < m:
                    offset.append(c * t_a - FOUR)
                else:
                    offset.append(m * t_a + term + (c - m) * t_n)
            mixed[m] = {"position": m, "clamped": clamped_a | clamped_n, "offset": offset}
        return self.plain(t_a, clamped_a), self.plain(t_n, clamped_n), mixed, t_a + term + FOUR

    def step(self, stim):
        """Advance one clock and return the outputs seen during it."""
        if not stim["rst_n"]:
            self.reset()
            return self.outputs()
        out = self.outputs()
        if stim["soft"]:
            self.reset()
            return out

        word = stim["valid"]
        load_active = stim["load_active"]
        switch_now = stim["switch_now"]
        cancel = load_active or switch_now
        take = stim["req_valid"] and not self.armed and not self.ack and not cancel

        # Kick, converted with the period in use and limited against the gap behind
        t_a = self.pipe[self.role].multiple[0]
        t_n = self.pipe[1 - self.role].multiple[0]
        total = (0 if word else self.kick_sum) - (self.kick_product >> 24)
        kick_sum = sat(total, KICK_MIN, KICK_MAX)
        if self.armed:
            bound = min(FOUR, t_a - (t_a >> 1), t_n)
        else:
            bound = min(FOUR, t_a)
        kick_applied = max(kick_sum, GAP_MIN - bound)
        if kick_applied != kick_sum:
            self.events["kick limited"] += 1
        kick_product = stim["kick"] * t_a if stim["kick_valid"] else 0
        if switch_now:
            kick_sum = kick_applied = kick_product = 0

        active_set, other_set, mixed, gap = self.sets(stim["pend_target"])

        fe_point = (self.boundary - LEAD) & 0xFFFF
        fe_hit = self.armed and not cancel and not self.fe_done and self.fe_check and \
            not behind(self.index, fe_point)

        # Accumulator
        ops = self.operands
        t = self.time
        candidate = [t + ops["offset"][j] for j in range(4)]
        takes = [t < FOUR] + [candidate[j] < 0 for j in range(3)]
        count = sum(takes)
        assert takes == [True] * count + [False] * (4 - count)
        switch_hit = False
        time_next, index_next, lanes = t, self.index, self.lanes
        position = ops["position"]
        if word:
            advanced = [t - FOUR + self.kick_applied] + \
                [candidate[j] + self.kick_applied for j in range(4)]
            time_next = max(advanced[count], TIME_MIN)
            if advanced[count] < TIME_MIN:
                self.events["time clamped at the history"] += 1
            assert time_next < 28 * ONE
            index_next = (self.index + count) & 0xFFFF
            lanes = []
            for j in range(count):
                instant = t if j == 0 else candidate[j - 1] + FOUR
                tag = int(self.tag_carry) if j == 0 else int(position == j and not cancel)
                lanes.append((instant >> FRAC, (instant >> 9) & 1023, tag))
                if instant < 0:
                    self.events["instant in the previous word"] += 1
            self.events[f"{count} instants"] += 1
            if self.last_count == 4 and count == 0:
                self.events["four instants then none"] += 1
            if count == 4 and candidate[3] < 0:
                self.events["fifth instant carried"] += 1
            if self.kick_applied < 0:
                self.events["negative kick applied"] += 1
            switch_hit = self.armed and position != 0 and count >= position and not cancel
            if switch_hit:
                self.events["switch"] += 1
                self.events[f"switch gap {gap / ONE:.2f}"] += 1

        # Operands of the next word
        distance = (self.boundary - self.index) & 0xFFFF
        k = count if word else 0
        if cancel:
            chosen = active_set
        elif self.armed and position != 0 and k >= position:
            chosen = other_set
        elif self.armed and 1 <= ((distance - k) & 0xFFFF) <= 4:
            chosen = mixed[(distance - k) & 0xFFFF]
        else:
            chosen = active_set

        # The lanes of the previous word are interpolated now
        if word:
            stream = self.history[1] + self.history[0] + list(stim["samples"][0:2])
            fresh_in = [stim["fresh"] >> lane & 1 for lane in range(4)]
            stream_fresh = self.history_fresh[1] + self.history_fresh[0] + fresh_in[0:2]
            values = []
            for n, mu, tag in self.lanes:
                assert -3 <= n <= 3
                fresh = int(any(stream_fresh[n + 3:n + 7]))
                values.append((farrow(stream[n + 3:n + 7], mu), tag, fresh))
                if fresh:
                    self.events["fresh bits"] += 1
            if values:
                self.scheduled[self.clock + 4] = values
            self.history = [list(stim["samples"]), self.history[0]]
            self.history_fresh = [fresh_in, self.history_fresh[0]]

        # Compactor
        self.compactor.extend(self.scheduled.pop(self.clock, []))
        word_out = None
        if len(self.compactor) >= 4:
            first = self.compactor[:4]
            self.compactor = self.compactor[4:]
            tag = (0, 0, 0)
            for lane, (_, is_boundary, _) in enumerate(first):
                if is_boundary:
                    tag = (1, lane, self.tag_mode)
            fresh = sum(item[2] << lane for lane, item in enumerate(first))
            word_out = (self.out_index, [value for value, _, _ in first], tag, fresh)
            self.out_index = (self.out_index + 4) & 0xFFFF

        # Registers
        pipe = [p.advance(self.freq) for p in self.pipe]
        for p in range(2):
            if p == self.role:
                if load_active:
                    pipe[p].nominal = stim["act_period"]
                elif switch_now:
                    pipe[p].nominal = stim["pend_period"]
                else:
                    pipe[p].nominal = self.pipe[p].nominal
            else:
                pipe[p].nominal = stim["pend_period"]
        self.pipe = pipe
        if load_active:
            self.target = stim["act_target"]
        elif switch_now or switch_hit:
            self.target = stim["pend_target"]

        if word:
            if switch_hit:
                self.tag_carry = int(count == position)
            elif takes[0]:
                self.tag_carry = 0
        if switch_hit:
            self.role = 1 - self.role
            self.tag_mode = self.mode

        self.ack = int(take)
        self.fe = int(fe_hit)
        self.fe_check = word
        if take:
            self.armed = 1
            self.boundary = stim["req_index"]
            self.mode = stim["req_mode"]
            self.fe_done = 0
        elif cancel or switch_hit:
            self.armed = 0
        if fe_hit:
            self.fe_done = 1

        if stim["freq_valid"]:
            self.freq = stim["freq"]
        self.kick_product, self.kick_sum, self.kick_applied = kick_product, kick_sum, kick_applied
        self.operands = chosen
        self.time, self.index, self.lanes = time_next, index_next, lanes
        self.clamp = int(bool(word and ops["clamped"]))
        self.word = word_out
        if self.last_count == 4 and not word:
            self.events["four instants then none"] += 1
        self.last_count = count if word else 0
        self.clock += 1
        return out


FIELDS = ["rst_n", "soft", "valid", "samples", "freq_valid", "freq", "kick_valid", "kick",
          "load_active", "switch_now", "act_period", "act_target", "pend_period", "pend_target",
          "req_valid", "req_index", "req_mode", "fresh"]


def blank(cfg):
    return {"rst_n": 1, "soft": 0, "valid": 0, "samples": [0, 0, 0, 0], "freq_valid": 0,
            "freq": 0, "kick_valid": 0, "kick": 0, "load_active": 0, "switch_now": 0,
            "act_period": cfg["act_period"], "act_target": cfg["act_target"],
            "pend_period": cfg["pend_period"], "pend_target": cfg["pend_target"],
            "req_valid": 0, "req_index": 0, "req_mode": 0, "fresh": 0}


def stim_line(s):
    parts = [hex_field(s["rst_n"], 1), hex_field(s["soft"], 1), hex_field(s["valid"], 1)]
    parts += [hex_field(v, 10) for v in s["samples"]]
    parts += [hex_field(s["freq_valid"], 1), hex_field(s["freq"], 21), hex_field(s["kick_valid"], 1),
              hex_field(s["kick"], 22), hex_field(s["load_active"], 1), hex_field(s["switch_now"], 1),
              hex_field(s["act_period"], 24), hex_field(s["act_target"], 1), hex_field(s["pend_period"], 24),
              hex_field(s["pend_target"], 1), hex_field(s["req_valid"], 1), hex_field(s["req_index"], 16),
              hex_field(s["req_mode"], 2), hex_field(s["fresh"], 4)]
    return " ".join(parts)


def exp_line(o):
    if o["word"] is None:
        word = [0, 0, 0, 0, 0, 0, 0, 0, 0, 0]
    else:
        index, values, tag, fresh = o["word"]
        word = [1, index] + values + list(tag) + [fresh]
    parts = [hex_field(word[0], 1), hex_field(word[1], 16)] + [hex_field(v, 10) for v in word[2:6]]
    parts += [hex_field(word[6], 1), hex_field(word[7], 2), hex_field(word[8], 2), hex_field(o["index"], 16),
              hex_field(o["ack"], 1), hex_field(o["fe"], 1), hex_field(o["clamp"], 1), hex_field(o["period"], 24),
              hex_field(word[9], 4)]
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


def project_cfg(period, target):
    return SimpleNamespace(nco=SimpleNamespace(period=period),
                           detect=SimpleNamespace(target=target))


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

    def clock(self, t, s):
        if not s["rst_n"]:
            self.flush(t - 1)
            self.unit = project_interp.Interp(None)
            self.requested = False
            return self.line(t)
        if s["soft"]:
            line = self.line(t)
            self.flush(t)
            self.unit.soft_reset(t)
            self.requested = False
            return line

        unit = self.unit
        pending = project_cfg(s["pend_period"], s["pend_target"])
        unit.set_pending(pending)
        if s["load_active"]:
            unit.load(t, project_cfg(s["act_period"], s["act_target"]))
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
            sample_word = SampleWord(valid=1, sample=tuple(s["samples"]), fresh=s["fresh"])
            for when, word in unit.push(t, sample_word):
                self.words[when] = word
        self.pulses |= {(when, name) for when, name, _ in unit.take_events()}
        return self.line(t)

    def line(self, t):
        out = {"index": self.unit.nco_index(t), "ack": int((t, "switch_ack") in self.pulses),
               "fe": int((t, "fe_switch") in self.pulses),
               "clamp": int((t, "clamp") in self.pulses), "period": self.unit.period(t),
               "word": None}
        word = self.words.get(t)
        if word is not None:
            tag = (word.tag.active, word.tag.lane, word.tag.mode)
            out["word"] = (word.index, list(word.sample), tag, word.fresh)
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

    def __init__(self, rng, act_period, act_target=ABA):
        self.rng = rng
        self.cfg = {"act_period": act_period, "act_target": act_target,
                    "pend_period": act_period, "pend_target": act_target}
        self.model = Model()
        self.stims = []
        self.exps = []
        self.signal_phase = 0.0
        self.request = None
        # Fresh flags as the front end sends them after a restart, plus a few stray ones, drawn
        # apart from the stimulus so that the samples stay those of the seed
        self.fresh_rng = random.Random(1)
        self.fresh_left = 0

    def fresh(self, s):
        if not s["rst_n"] or s["soft"] or s["load_active"] or s["switch_now"]:
            self.fresh_left = 14
        if not s["valid"] or s["soft"] or not s["rst_n"]:
            return 0
        mask = sum(1 << lane for lane in range(4) if lane < self.fresh_left)
        self.fresh_left = max(self.fresh_left - 4, 0)
        if self.fresh_rng.random() < 0.03:
            mask |= 1 << self.fresh_rng.randrange(4)
        return mask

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
        if "fresh" not in overrides:
            s["fresh"] = self.fresh(s)
        out = self.model.step(s)
        if out["ack"]:
            self.request = None
        self.stims.append(stim_line(s))
        self.exps.append(exp_line(out))
        return out

    def start(self):
        self.clock(rst_n=0)
        self.clock(load_active=1, valid=1)

    def run(self, clocks, period=1, density=1.0, freq=None, kick=None):
        for n in range(clocks):
            valid = int(n % period == 0 and self.rng.random() < density)
            extra = {}
            if freq is not None and self.rng.random() < freq[0]:
                extra["freq_valid"] = 1
                extra["freq"] = self.rng.randint(-freq[1], freq[1])
            if kick is not None and self.rng.random() < kick[0]:
                extra["kick_valid"] = 1
                low = kick[2] if len(kick) > 2 else -kick[1]
                extra["kick"] = self.rng.randint(low, kick[1])
            self.clock(valid=valid, **extra)

    def kick_after_advance(self, clocks, period, size):
        """Kicks that move the next instant earlier, timed so that the word applying them
        follows a word whose advance left t just above zero."""
        n = 0
        while n < clocks:
            valid = int(n % period == 0)
            extra = {}
            if valid and 0 <= self.model.time < ONE // 8 and self.rng.random() < 0.7:
                extra["kick_valid"] = 1
                extra["kick"] = self.rng.randint(size // 2, size)
            self.clock(valid=valid, **extra)
            n += 1

    def frame_switch(self, new_period, new_target, mode, lead=160, period=1, kick=None):
        self.cfg["pend_period"] = new_period
        self.cfg["pend_target"] = new_target
        for _ in range(10):
            self.clock(valid=0)
        boundary = (self.model.index + lead) & 0xFFFF
        self.request = (boundary, mode)
        n = 0
        while self.model.armed or self.request is not None:
            extra = {}
            if kick is not None and self.rng.random() < kick[0]:
                extra["kick_valid"] = 1
                extra["kick"] = self.rng.randint(-kick[1], kick[1])
            self.clock(valid=int(n % period == 0), **extra)
            n += 1
        self.cfg["act_period"] = new_period
        self.cfg["act_target"] = new_target
        return boundary


# Rate rows as bits per sample and decimation, from the channel generator's formats
ROWS = {"CD1": (0.10804, 8), "CD8": (0.86436, 8), "CD24": (0.64827, 2), "DVD1": (0.65400, 8),
        "DVD4": (0.65400, 2), "DVD8": (0.65400, 1), "BD1": (0.82500, 4), "BD2": (0.82500, 2),
        "BD4": (0.82500, 1), "ARC": (0.93750, 1)}
ROW_TARGET = {"CD": ABBA, "DVD": ABBA, "BD": ABA, "ARC": ABA}
CD2_RATIO = 0.21608


def target_of(row):
    return ROW_TARGET[row.rstrip("0123456789")]


def build(name, seed_value):
    rng = random.Random(seed_value)
    big = (1 << 21) - 1
    if name == "interp_burst":
        sc = Scenario(rng, PERIOD_MIN + 3000)
        sc.start()
        sc.run(3000)
        for _ in range(400):
            sc.run(3)
            sc.run(1 + rng.randint(0, 2), density=0.0)
        sc.run(2000, density=0.7)
        sc.run(2000, period=2)
        sc.run(1500, freq=(0.05, 300000))
        sc.run(1500, kick=(0.3, 400000))
        sc.cfg["act_period"] = period_of(0.22)
        sc.clock(load_active=1)
        sc.run(1500, kick=(0.2, 200000))
    elif name == "interp_rates":
        sc = Scenario(rng, period_of(ROWS["DVD8"][0]), ABBA)
        sc.start()
        for row, (ratio, decim) in ROWS.items():
            sc.cfg["act_period"] = period_of(ratio)
            sc.cfg["act_target"] = target_of(row)
            sc.clock(load_active=1)
            sc.run(400 * decim, period=decim, freq=(0.05, 200000), kick=(0.2, 300000))
            sc.clock(freq_valid=1, freq=(1 << 20) - 1)
            sc.run(60 * decim, period=decim)
            sc.clock(freq_valid=1, freq=-(1 << 20))
            sc.run(60 * decim, period=decim, kick=(0.5, big))
            sc.clock(freq_valid=1, freq=0)
        sc.cfg["act_period"] = PERIOD_MAX + 5000
        sc.clock(load_active=1)
        sc.run(400, period=8, kick=(0.3, big))
        sc.cfg["act_period"] = period_of(0.5)
        sc.clock(load_active=1)
        sc.run(600, period=1, kick=(0.3, big))
        sc.cfg["pend_period"] = period_of(0.864)
        sc.clock(switch_now=1, kick_valid=1, kick=5000)
        sc.cfg["act_period"] = sc.cfg["pend_period"]
        sc.run(1500, period=8, freq=(0.05, 20000))
        sc.frame_switch(period_of(ROWS["DVD1"][0]), ABBA, 2, period=8, kick=(0.2, 100000))
        sc.run(600, period=8, freq=(0.05, 20000))
    elif name == "interp_kick":
        sc = Scenario(rng, period_of(ROWS["ARC"][0]), ABA)
        sc.start()
        sc.run(200)
        sc.kick_after_advance(3000, 1, big)
        sc.run(300, kick=(0.5, big))
        sc.cfg["act_period"] = period_of(ROWS["CD1"][0])
        sc.cfg["act_target"] = ABBA
        sc.clock(load_active=1)
        sc.run(400, period=8)
        sc.kick_after_advance(12000, 8, big)
        sc.run(3000, period=8, kick=(0.5, big))
        for _ in range(20):
            sc.run(40, period=8, kick=(0.9, big, big // 2))
            sc.run(200, period=8, kick=(0.3, big))
        sc.cfg["act_period"] = PERIOD_MIN
        sc.clock(load_active=1)
        sc.kick_after_advance(2000, 1, big)
    elif name == "interp_switch":
        cd2 = period_of(CD2_RATIO)
        dvd1 = period_of(ROWS["DVD1"][0])
        sc = Scenario(rng, cd2, ABBA)
        sc.start()
        sc.run(800, period=8)
        sc.frame_switch(dvd1, ABBA, 1, period=8)
        sc.run(600, period=8)
        sc.frame_switch(cd2, ABBA, 2, period=8)
        sc.run(600, period=8)
        sc.cfg["act_target"] = sc.cfg["pend_target"] = ABA
        sc.clock(switch_now=1)
        sc.run(600, period=8)
        sc.frame_switch(dvd1, ABA, 3, period=8, kick=(0.1, 200000))
        sc.run(600, period=8)
        sc.frame_switch(cd2, ABA, 0, period=8, kick=(0.1, 200000))
        sc.run(600, period=8)
        top = period_of(ROWS["ARC"][0])
        sc.cfg["act_period"] = sc.cfg["pend_period"] = top
        sc.cfg["act_target"] = sc.cfg["pend_target"] = ABA
        sc.clock(switch_now=1)
        sc.run(400, freq=(0.05, 50000), kick=(0.2, 100000))
        for turn in range(16):
            target = ABBA if turn % 2 == 0 else ABA
            sc.frame_switch(top, target, turn % 4, lead=129 + 5 * turn, kick=(0.3, 100000))
            sc.run(150 + 13 * turn, freq=(0.05, 30000), kick=(0.2, 50000))
        sc.cfg["act_period"] = sc.cfg["pend_period"] = PERIOD_MIN
        sc.clock(load_active=1)
        sc.run(50)
        for turn in range(8):
            target = ABBA if turn % 2 == 0 else ABA
            sc.frame_switch(PERIOD_MIN, target, 3, lead=140 + turn)
            sc.run(80)
        for turn in range(24):
            target = ABA if turn % 3 == 0 else ABBA
            ratio = [0.108, 0.2, 0.3, 0.45, 0.7, 0.95][turn % 6]
            decim = [8, 4, 2, 1][turn % 4]
            sc.frame_switch(period_of(ratio), target, turn % 4, lead=129 + 3 * turn,
                            period=decim, kick=(0.1, 200000))
            sc.run(250, period=decim, freq=(0.05, 30000), kick=(0.2, 50000))
    elif name == "interp_reset":
        sc = Scenario(rng, period_of(0.9375))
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
            sc.cfg["pend_period"] = period_of(0.654)
            sc.cfg["pend_target"] = ABBA
            sc.request = ((sc.model.index + 150) & 0xFFFF, 1)
            sc.run(20 + 15 * turn)
            if turn % 2:
                sc.clock(valid=1, soft=1)
            else:
                sc.clock(valid=1, rst_n=0)
            sc.request = None
            sc.cfg["pend_period"] = sc.cfg["act_period"]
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
    sc = build(args.name, args.seed)
    write_vectors(args.out, sc.stims, sc.exps, stem=args.name)
    events = ", ".join(f"{key} {value}" for key, value in sorted(sc.model.events.items()))
    print(f"{args.name}: {events}")

    problems = compare(sc)
    for problem in problems[:REPORTED]:
        print(problem)
    if problems:
        sys.exit(f"{args.name}: the project model and the local implementation disagree "
                 f"({len(problems)} clocks)")
    print(f"{args.name}: every field of {len(sc.exps)} clocks agrees with the project model")


if __name__ == "__main__":
    main()
