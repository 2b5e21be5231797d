#!/usr/bin/env python3
"""Stimulus and expected files for the sw_framer unit tests, from doc/units/framer.rst."""

import argparse
import copy
import random
import sys
from collections import deque
from dataclasses import dataclass, replace
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sw_model import framer as project_framer  # noqa: E402
from sw_model.lqc import QualityVerdict  # noqa: E402
from sw_model.regs import ModeCtrl  # noqa: E402
from sw_model.words import DetectWord, SwitchTag  # noqa: E402

MASK16 = 0xFFFF
DELAY_WORDS = 72
OUT_CLOCKS = 8
EVENT_CLOCKS = 4
SWITCH_LEAD_BITS = 128
GUARD_BITS = 8
NCO_AHEAD = 80
FLUSH_MARGIN = 2


def signed16(value):
    value &= MASK16
    return value - 0x10000 if value & 0x8000 else value


# The CD sync alone (0x00400801) matches itself at a shift of 11 within a distance of 1,
# so the tests use longer patterns with the same first runs.
@dataclass
class FramerCfg:
    pattern: int = 0x24400801
    mask: int = 0xFFFFFFFF
    sync_len: int = 32
    tolerance: int = 2
    window: int = 8
    miss_limit: int = 3
    frame_len: int = 588
    acq_a: int = 0
    acq_b: int = 0
    acq_tol: int = 0
    acq_offset: int = 0

    def line(self):
        return (f"{self.pattern:08x} {self.mask:08x} {self.sync_len:02x} {self.tolerance:x} "
                f"{self.window:02x} {self.miss_limit:x} {self.frame_len:04x} "
                f"{self.acq_a:02x} {self.acq_b:02x} {self.acq_tol:x} {self.acq_offset:02x}")


CD = FramerCfg()
DVD = FramerCfg(pattern=0x02244001, mask=0x0FFFFFFF, sync_len=28, tolerance=1, window=12,
                miss_limit=4, frame_len=1488)
ZERO = FramerCfg(0, 0, 0, 0, 0, 0, 0)
RUN_SAT = 63

# Kinds on the stimulus lines as lock states, by the word kind the tests ask for. A word
# sent with None has no kind, as right after a reset.
LOCK_OF_KIND = {0: 1, 1: 2, "acq": 1, "track": 2, "hold": 3, "expired": 4}
KIND_OF_LOCK = {0: "acq", 1: "acq", 2: "track", 3: "hold", 4: "acq"}


# Reference model, written from the unit page

class Front:
    """Transitions, correlators and framing rules, one word at a time."""

    def __init__(self):
        self.sync_copy = ZERO
        self.frame_copy = ZERO
        self.flush()

    def flush(self):
        self.b_prev = 0
        self.e_prev = 1
        self.history = [0] * 32
        self.seen = 0
        self.framed = False
        self.confirmed = False
        self.aligned = False
        self.expect = 0
        self.misses = 0
        self.guard_valid = False
        self.guard = 0
        self.have_prev = False
        self.prev = 0
        self.run_cur = RUN_SAT
        self.run_prev = RUN_SAT
        self.last_match = None
        self.pend = None
        self.held = None
        self.resolved = []
        self.inserted = []
        self.held_in = []
        self.frame_starts = []

    @staticmethod
    def correlate(cfg, window, end_index, seen):
        length = min(cfg.sync_len, 32)
        start = (end_index - length + 1) & MASK16
        if length == 0 or seen < length:
            return False, start
        recent = window[len(window) - length:]
        distance = 0
        for i in range(length):
            if (cfg.mask >> i) & 1 and ((cfg.pattern >> i) & 1) != recent[i]:
                distance += 1
        return distance <= cfg.tolerance, start

    def word(self, index, bits, erase, tag, kind, pending):
        trans = []
        trans_erase = []
        for lane in range(4):
            previous = self.b_prev if lane == 0 else bits[lane - 1]
            previous_erase = self.e_prev if lane == 0 else erase[lane - 1]
            trans.append(bits[lane] ^ previous)
            trans_erase.append(erase[lane] | previous_erase)
        self.b_prev = bits[3]
        self.e_prev = erase[3]

        match = []
        start = []
        length = []
        run_on = []
        run_match = []
        run_start = []
        for lane in range(4):
            cfg = pending if tag is not None and lane >= tag else self.sync_copy
            window = self.history + trans[:lane + 1]
            hit, first = self.correlate(cfg, window, (index + lane) & MASK16,
                                        self.seen + lane + 1)
            match.append(hit)
            start.append(first)
            length.append(min(cfg.sync_len, 32))
            run_on.append(cfg.acq_a != 0)
            run_hit = False
            if trans[lane]:
                run_hit = (cfg.acq_a != 0 and abs(self.run_prev - cfg.acq_a) <= cfg.acq_tol
                           and abs(self.run_cur - cfg.acq_b) <= cfg.acq_tol)
                run_start.append((index + lane - self.run_cur - cfg.acq_offset) & MASK16)
                self.run_prev = self.run_cur
                self.run_cur = 1
            else:
                run_start.append(0)
                self.run_cur = min(self.run_cur + 1, RUN_SAT)
            run_match.append(run_hit)
        self.history = (self.history + trans)[-32:]
        self.seen += 4
        if tag is not None:
            self.sync_copy = pending
            self.frame_copy = pending
        frame = self.frame_copy

        # Match stream and the pending match
        acq_rules = kind == "acq" or (kind == "hold" and not self.framed)
        stream = []
        for lane in range(4):
            if acq_rules and run_on[lane]:
                if run_match[lane]:
                    stream.append((run_start[lane], length[lane]))
            elif match[lane]:
                stream.append((start[lane], length[lane]))
        resolved = None
        prior_last = self.last_match
        if self.pend is not None:
            if stream and signed16(stream[0][0] - self.pend["start"]) < self.pend["len"]:
                self.pend["near"] = True
            if stream or signed16(index + 3 - self.pend["start"]) >= 2 * self.pend["len"] - 2:
                resolved = self.pend
                self.pend = None
        if stream:
            s_new, len_new = stream[-1]
            previous = stream[-2][0] if len(stream) > 1 else self.last_match
            near = previous is not None and signed16(s_new - previous) < len_new
            if acq_rules:
                pend_kind = "report"
            elif kind == "track" and not self.framed:
                pend_kind = "frame"
            else:
                pend_kind = "none"
            eligible = not self.framed and (not self.guard_valid
                                            or signed16(s_new - self.guard) >= 0)
            self.pend = {"start": s_new, "len": len_new, "near": near, "kind": pend_kind,
                         "eligible": eligible}
            self.last_match = s_new
        acts = resolved is not None and not resolved["near"]

        events = []
        record = None
        was_confirmed = self.confirmed
        if self.guard_valid and signed16(start[3] - self.guard) >= 0:
            self.guard_valid = False
        lost = False
        if kind == "acq":
            if acts and resolved["kind"] == "report":
                events.append(("S", resolved["start"]))
            if self.framed:
                lost = True
        elif not self.framed:
            # A match from acquisition words frames once it resolves in a tracking word
            if (acts and resolved["kind"] in ("frame", "report") and kind == "track"
                    and resolved["eligible"]):
                s = resolved["start"]
                self.frame_starts.append(s)
                events += [("S", s), ("F",)]
                self.framed = True
                self.aligned = False
                self.expect = (s + frame.frame_len) & MASK16
                self.misses = 0
                self.guard_valid = False
                record = (s, s, 0, 0, 1, 1, 0, 0)
            elif acts and resolved["kind"] == "report":
                events.append(("S", resolved["start"]))
        elif self.held is not None:
            if stream and signed16(stream[0][0] - self.expect) < self.held["len"]:
                self.held["near"] = True
            if stream or signed16(index + 3 - self.expect) >= 2 * self.held["len"] - 2:
                near = self.held["near"]
                self.held = None
                self.resolved.append((kind, self.misses, near, self.expect))
                s = self.expect
                events += [("S", s), ("F",)]
                if not near:
                    self.confirmed = True
                record = (s, s, 0, 0, 1, 1, int(near or not self.aligned), int(self.confirmed))
                self.aligned = not near
                self.expect = (s + frame.frame_len) & MASK16
                self.misses = 0
        else:
            offsets = [signed16(start[lane] - self.expect) for lane in range(4)]
            candidate = [match[lane] and -frame.window <= offsets[lane] <= frame.window
                         for lane in range(4)]
            if any(candidate) and offsets[candidate.index(True)] == 0:
                # Tracking and holding words alike hold a sync at d = 0
                lane = candidate.index(True)
                before = [start[k] for k in range(lane) if match[k]]
                after = [start[k] for k in range(lane + 1, 4) if match[k]]
                if prior_last is not None:
                    before.append(prior_last)
                near = any(signed16(start[lane] - k) < length[lane] for k in before)
                near = near or any(signed16(k - start[lane]) < length[lane] for k in after)
                self.held = {"len": length[lane], "near": near}
                self.held_in.append(kind)
            elif kind == "hold":
                if offsets[3] >= frame.window:
                    self.inserted.append((kind, self.misses))
                    events.append(("I",))
                    record = (self.expect, self.expect, 0, 0, 1, 0, 1, int(self.confirmed))
                    self.expect = (self.expect + frame.frame_len) & MASK16
            elif any(candidate):
                lane = candidate.index(True)
                s, d = start[lane], offsets[lane]
                events += [("S", s), ("F",), ("P",)]
                confirmed = int(self.confirmed)
                if d < 0:
                    record = (s, s, -d, 1, 1, 1, 1, confirmed)
                else:
                    record = (self.expect, s, 0, 1, 1, 1, 1, confirmed)
                self.aligned = False
                self.expect = (s + frame.frame_len) & MASK16
                self.misses = 0
            elif offsets[3] >= frame.window:
                self.misses = min(self.misses + 1, 15)
                if frame.miss_limit != 0 and self.misses >= frame.miss_limit:
                    lost = True
                else:
                    self.inserted.append((kind, self.misses))
                    events.append(("I",))
                    record = (self.expect, self.expect, 0, 0, 1, 0, 1, int(self.confirmed))
                    self.aligned = False
                    self.expect = (self.expect + frame.frame_len) & MASK16
        if lost:
            events.append(("L",))
            record = (self.expect, self.expect, 0, 0, 0, 0, 1, 0)
            self.framed = False
            self.confirmed = False
            self.aligned = False
            self.held = None
            self.misses = 0
            self.guard_valid = True
            self.guard = (self.expect + GUARD_BITS) & MASK16

        if self.confirmed and not was_confirmed:
            events.append(("C",))
        reported = []
        for event in events:
            if event[0] == "S":
                s = event[1]
                reported.append(("S", s, (s - self.prev) & MASK16, 0 if self.have_prev else 1))
                self.have_prev = True
                self.prev = s
            else:
                reported.append(event)
        return trans, trans_erase, reported, record


class Back:
    """Record marks and packer, one delayed word at a time."""

    def __init__(self):
        self.flush(disc=False)

    def flush(self, disc):
        self.records = deque()
        self.verdicts = deque()
        self.confirmed = False
        self.bits = []
        self.framed = False
        self.found = False
        self.first = True
        self.disc = disc
        self.words = []

    def emit(self, last, slip, error, time):
        count = len(self.bits)
        data = sum(bit[0] << pos for pos, bit in enumerate(self.bits))
        erase = sum(bit[1] << pos for pos, bit in enumerate(self.bits))
        frame_start = int(self.framed and self.first)
        sync_found = int(self.framed and self.first and self.found)
        if self.words:
            time = max(time, self.words[-1][1] + 1)
        self.words.append(((int(last), count, int(self.disc), int(slip), int(error),
                            sync_found, frame_start, erase, data), time))
        self.disc = False
        self.first = False
        self.bits = []

    def word(self, index, trans, trans_erase, time):
        retired = False
        verdict = self.verdicts[0] if self.verdicts else None
        for lane in range(4):
            i = (index + lane) & MASK16
            covered = verdict is not None and signed16(verdict[0] - i) >= 0
            verdict_erase = int(not covered or verdict[1])
            last = drop = start = False
            head = self.records[0] if self.records and not retired else None
            if head is not None:
                first_out, next_start = head[0], head[1]
                last = i == ((first_out - 1) & MASK16)
                drop = ((i - first_out) & MASK16) < ((next_start - first_out) & MASK16)
                start = i == next_start
            if drop:
                continue
            if start:
                assert not self.bits, "start with an open word"
                self.framed, self.found, self.first = bool(head[4]), bool(head[5]), True
                self.confirmed = bool(head[7])
                self.records.popleft()
                retired = True
            self.bits.append((trans[lane],
                              trans_erase[lane] | verdict_erase | int(not self.confirmed)))
            fill, slip, error = (head[2], head[3], head[6]) if last else (0, 0, 0)
            if len(self.bits) == 32:
                closes = last and fill == 0
                self.emit(closes, slip and closes, error and closes, time)
            if last:
                for remaining in range(fill, 0, -1):
                    time += 1
                    self.bits.append((0, 1))
                    if len(self.bits) == 32:
                        self.emit(remaining == 1, slip and remaining == 1,
                                  error and remaining == 1, time)
                if self.bits:
                    self.emit(True, slip, error, time + (1 if fill else 0))
        if verdict is not None and signed16(verdict[0] - (index + 3)) <= 0:
            self.verdicts.popleft()


class Model:
    def __init__(self):
        self.front = Front()
        self.back = Back()
        self.segment = []
        self.events = []
        self.outputs = []
        self.timeline = []
        self.record_count = 0

    def reset(self, clock, soft):
        """rst_ni (soft=False) or soft reset / command switch (soft=True) at clock."""
        keep_until = clock if soft else clock - 1
        for word, time in self.back.words:
            assert not keep_until - FLUSH_MARGIN <= time <= keep_until + FLUSH_MARGIN, \
                f"flush at {clock} too close to an output word at {time}"
            if time <= keep_until:
                self.outputs.append(word)
        self.events = [e for e in self.events if e[0] <= keep_until]
        self.back.words = []
        self.back.flush(disc=soft)
        self.front.flush()
        if not soft:
            self.front.sync_copy = ZERO
            self.front.frame_copy = ZERO
        self.segment = []
        self.timeline.append((clock + 1, False, 0))

    def accept(self, clock, index, bits, erase, tag, kind, pending):
        trans, trans_erase, events, record = self.front.word(index, bits, erase, tag, kind,
                                                             pending)
        for event in events:
            self.events.append((clock + EVENT_CLOCKS, event))
        if record is not None:
            self.back.records.append(record)
            self.record_count += 1
        self.timeline.append((clock + EVENT_CLOCKS, self.front.framed, self.front.expect))
        self.segment.append((index, trans, trans_erase))
        if len(self.segment) > DELAY_WORDS:
            index0, trans0, erase0 = self.segment[-DELAY_WORDS - 1]
            self.back.word(index0, trans0, erase0, clock + OUT_CLOCKS)

    def state_at(self, clock):
        framed, expect = False, 0
        for time, is_framed, value in self.timeline:
            if time <= clock:
                framed, expect = is_framed, value
        return framed, expect

    def finish(self):
        self.outputs += [word for word, _ in self.back.words]
        self.back.words = []


# Cross-check against the project model

EVENT_NAMES = {"sync": "S", "sync_found": "F", "slip": "P", "sync_inserted": "I",
               "frame_lost": "L"}
EVENT_ORDER = "SFPILC"
PENDING_MODE = 1
REPORTED = 5


def project_cfg(cfg):
    return SimpleNamespace(framer=SimpleNamespace(
        pattern=cfg.pattern, mask=cfg.mask, sync_len=cfg.sync_len, tolerance=cfg.tolerance,
        window=cfg.window, miss_limit=cfg.miss_limit, frame_len=cfg.frame_len,
        acq_run_a=cfg.acq_a, acq_run_b=cfg.acq_b, acq_run_tol=cfg.acq_tol,
        acq_run_offset=cfg.acq_offset))


class ProjectRun:
    """Replays the stimulus lines through sw_model.framer as the testbench drives them."""

    def __init__(self, active, pending):
        self.active = project_cfg(active)
        self.pending = project_cfg(pending)
        self.words = []
        self.events = []
        self.requests = []
        self.done = []
        self.armed = False
        self.arm_last = False
        self._new_unit()

    def _new_unit(self):
        self.unit = project_framer.Framer(None, verdicts=True)
        self.unit.set_pending(self.pending)

    def _flush(self, keep_until):
        self.words = [item for item in self.words if item[0] <= keep_until]
        self.events = [item for item in self.events if item[0] <= keep_until]
        self.requests = [item for item in self.requests if item[0] <= keep_until]
        self.done = [item for item in self.done if item <= keep_until]

    def _collect(self):
        for when, name, value in self.unit.take_events():
            if name == "frame_confirmed":
                if value:
                    self.events.append((when, "C", ()))
            elif name in EVENT_NAMES:
                kind = EVENT_NAMES[name]
                detail = (value.index, value.distance, value.first) if kind == "S" else ()
                self.events.append((when, kind, detail))
            elif name == "switch_req":
                self.requests.append((when, value.index, value.mode))
            elif name == "switch_done":
                self.done.append(when)

    def clock(self, clock, line):
        (rst_n, soft, switch_now, load_active, arm, valid, index, bits, erase, tag_active,
         tag_lane, lock, nco, verdict_valid, verdict_last, verdict_erase,
         kind_valid) = (int(field, 16) for field in line.split()[:17])
        # A word without a kind is an acquisition word
        if not kind_valid:
            lock = 0

        # Armed flag as the testbench raises and drops it
        if clock - 1 in self.done:
            self.armed = False
        elif self.arm_last:
            self.armed = True
        self.arm_last = bool(arm)

        if not rst_n:
            self._flush(clock - 1)
            self._new_unit()
            return
        if soft or switch_now:
            self._flush(clock)
            if soft:
                self.unit.soft_reset(clock)
            else:
                self.unit.load(clock, self.pending, restart=True)
            return
        if load_active:
            self.unit.load(clock, self.active)

        # The testbench acknowledges a request in its first clock
        for when, _, _ in self.requests:
            if when == clock:
                self.unit.switch_ack(clock)

        if verdict_valid:
            self.unit.verdict(clock, QualityVerdict(1, verdict_last, verdict_erase))
        if valid:
            word = DetectWord(valid=1, index=index, bits=bits, erase=erase,
                              tag=SwitchTag(active=tag_active, lane=tag_lane,
                                            mode=PENDING_MODE))
            mode_ctrl = ModeCtrl(frame_switch_armed=self.armed, pending_mode=PENDING_MODE)
            self.words += self.unit.push(clock, word, lock, nco, mode_ctrl)
        self._collect()

    def run(self, lines):
        for clock, line in enumerate(lines):
            self.clock(clock, line)
            # A request due later must be acknowledged in its own clock
            self._collect()
        return self


def word_fields(word):
    user = word.user
    return (word.last, user.count, user.discontinuity, user.slip,
            getattr(user, "frame_error", 0), user.sync_found, user.frame_start, user.erase,
            word.data)


def compare(schedule):
    """Differences between the local expected streams and the project model's."""
    project = ProjectRun(schedule.active, schedule.pending).run(schedule.lines)
    problems = []

    local_words = schedule.model.outputs
    project_words = [word_fields(word) for _, word in sorted(project.words,
                                                             key=lambda item: item[0])]
    for number, (mine, theirs) in enumerate(zip(local_words, project_words)):
        if mine != theirs:
            problems.append(f"word {number + 1}: local {mine}, project model {theirs}")
    if len(local_words) != len(project_words):
        problems.append(f"{len(local_words)} words locally, {len(project_words)} in the "
                        f"project model")

    def event_key(item):
        return item[0], EVENT_ORDER.index(item[1])

    local_events = []
    for when, event in schedule.model.events:
        detail = tuple(event[1:]) if event[0] == "S" else ()
        local_events.append((when, event[0], detail))
    local_events.sort(key=event_key)
    project_events = sorted(project.events, key=event_key)
    for number, (mine, theirs) in enumerate(zip(local_events, project_events)):
        if mine != theirs:
            problems.append(f"event {number + 1}: local {mine}, project model {theirs}")
    if len(local_events) != len(project_events):
        problems.append(f"{len(local_events)} events locally, {len(project_events)} in the "
                        f"project model")

    expected = [] if schedule.expected_request is None else [schedule.expected_request]
    expected += schedule.later_requests
    seen = [index for _, index, _ in project.requests]
    if seen != expected:
        problems.append(f"switch requests at {expected} locally, {seen} in the project model")
    if len(project.done) != schedule.switch_done:
        problems.append(f"{schedule.switch_done} switch_done pulses locally, "
                        f"{len(project.done)} in the project model")
    return problems


# Stream construction

def rll_transitions(rng, length, run_min=2, run_max=8):
    trans = []
    while len(trans) < length:
        trans.append(1)
        trans += [0] * rng.randint(run_min, run_max)
    return trans[:length]


def place_sync(trans, position, cfg, errors=0, rng=None):
    length = min(cfg.sync_len, 32)
    flips = set()
    if errors:
        cared = [i for i in range(length) if (cfg.mask >> i) & 1]
        flips = set(rng.sample(cared, errors))
    for i in range(length):
        if position + i < len(trans):
            trans[position + i] = ((cfg.pattern >> i) & 1) ^ (1 if i in flips else 0)


def levels(trans, polarity=0):
    out = []
    level = polarity
    for t in trans:
        level ^= t
        out.append(level)
    return out


class Schedule:
    """Clock-by-clock stimulus with the model run alongside."""

    def __init__(self, name, active, pending, seed):
        self.name = name
        self.active = active
        self.pending = pending
        self.rng = random.Random(seed)
        self.model = Model()
        self.lines = []
        self.index = 0
        self.nco = 0
        self.bubble_rate = 0.04
        self.expected_request = None
        self.later_requests = []
        self.switch_done = 0
        self.truth = None
        self.checks = []

        # Quality windows of whole words, one verdict each on the clock after the window
        self.window_rng = random.Random(seed + 1000)
        self.window_sizes = (8, 16, 32)
        self.erase_windows = set()
        self.window_number = 0
        self.window_fill = 0
        self.window_size = self.window_rng.choice(self.window_sizes)
        self.pending_verdict = None
        self.verdict_in_flush = False
        self.reset_pulse()

    def clock(self, valid=0, bits=(0, 0, 0, 0), erase=(0, 0, 0, 0), tag=None, track=1,
              soft=0, switch_now=0, load_active=0, arm=0, rst=0):
        clock = len(self.lines)
        word_bits = sum(b << lane for lane, b in enumerate(bits))
        word_erase = sum(e << lane for lane, e in enumerate(erase))
        tag_active = 1 if tag is not None else 0
        tag_lane = tag if tag is not None else 0
        flush = rst or soft or switch_now
        verdict_valid, verdict_last, verdict_erase = 0, 0, 0
        # A verdict shown in a flush clock is dropped by the framer
        if self.pending_verdict is not None and (self.verdict_in_flush or not flush):
            verdict_valid = 1
            verdict_last, verdict_erase = self.pending_verdict
            if not flush:
                self.model.back.verdicts.append(self.pending_verdict)
        self.pending_verdict = None
        kind_valid = int(bool(valid) and track is not None)
        lock = LOCK_OF_KIND[track] if kind_valid else 0
        self.lines.append(f"{int(not rst):x} {soft:x} {switch_now:x} {load_active:x} {arm:x} "
                          f"{valid:x} {self.index if valid else 0:04x} {word_bits:x} "
                          f"{word_erase:x} {tag_active:x} {tag_lane:x} "
                          f"{lock:x} {self.nco:04x} "
                          f"{verdict_valid:x} {verdict_last:04x} {verdict_erase:x} "
                          f"{kind_valid:x}")
        if flush:
            self.window_fill = 0
        if rst:
            self.model.reset(clock, soft=False)
            self.index = 0
            return
        if soft or switch_now:
            self.model.reset(clock, soft=True)
            if switch_now:
                self.model.front.sync_copy = self.pending
                self.model.front.frame_copy = self.pending
            self.index = 0
            return
        if load_active:
            self.model.front.sync_copy = self.active
            self.model.front.frame_copy = self.active
        if valid:
            self.model.accept(clock, self.index, list(bits), list(erase), tag,
                              KIND_OF_LOCK[lock], self.pending)
            self.window_fill += 1
            if self.window_fill == self.window_size:
                erase_window = int(self.window_number in self.erase_windows)
                self.pending_verdict = ((self.index + 3) & MASK16, erase_window)
                self.window_number += 1
                self.window_fill = 0
                self.window_size = self.window_rng.choice(self.window_sizes)
            self.index = (self.index + 4) & MASK16
            self.nco = (self.index + NCO_AHEAD) & MASK16

    def reset_pulse(self):
        for _ in range(3):
            self.clock(rst=1)
        self.clock()
        self.clock(load_active=1)
        self.clock()

    def send(self, level_bits, erase_bits=None, track=None, tags=None, bubbles=True):
        """Send NRZ levels word by word. track and tags are indexed by word."""
        words = len(level_bits) // 4
        for word in range(words):
            while bubbles and self.rng.random() < self.bubble_rate:
                self.clock()
            bits = level_bits[4 * word:4 * word + 4]
            erase = erase_bits[4 * word:4 * word + 4] if erase_bits else [0, 0, 0, 0]
            lane = tags.get(self.index) if tags else None
            word_track = track[word] if track is not None else 1
            self.clock(valid=1, bits=bits, erase=erase, tag=lane, track=word_track)

    def tail(self, words=DELAY_WORDS + 8, track=1):
        zeros = [0] * (4 * words)
        self.send(zeros, track=[track] * words, bubbles=False)
        for _ in range(24):
            self.clock()

    def write(self, out_dir):
        self.model.finish()
        out = Path(out_dir)
        out.mkdir(parents=True, exist_ok=True)
        with open(out / f"{self.name}.cfg", "w") as f:
            f.write(self.active.line() + "\n")
            f.write(self.pending.line() + "\n")
            if self.expected_request is None:
                f.write("0 0000 0\n")
            else:
                f.write(f"1 {self.expected_request:04x} {self.switch_done:x}\n")
                for boundary in self.later_requests:
                    f.write(f"{boundary:04x}\n")
        with open(out / f"{self.name}.stim", "w") as f:
            f.write("\n".join(self.lines) + "\n")
        with open(out / f"{self.name}.out", "w") as f:
            for word in self.model.outputs:
                last, count, disc, slip, error, found, start, erase, data = word
                f.write(f"{last:x} {count:02x} {disc:x} {slip:x} {error:x} {found:x} {start:x} "
                        f"{erase:08x} {data:08x}\n")
        with open(out / f"{self.name}.evt", "w") as f:
            for _, event in self.model.events:
                if event[0] == "S":
                    f.write(f"S {event[1]:04x} {event[2]:04x} {event[3]:x}\n")
                else:
                    f.write(f"{event[0]} 0000 0000 0\n")
        return len(self.model.outputs), len(self.model.events)


def frames(rng, cfg, count, first=64, offsets=None, errors=None, missing=(), lead=None,
           run_min=2, run_max=8):
    """Transitions holding count frames. offsets moves sync k by the given bits and the
    following frames with it, errors flips bits in sync k, missing leaves sync k out."""
    offsets = offsets or {}
    errors = errors or {}
    starts = []
    position = first
    for k in range(count):
        position += offsets.get(k, 0)
        starts.append(position)
        position += cfg.frame_len
    trans = lead if lead is not None else []
    trans = trans + rll_transitions(rng, position + 64 - len(trans), run_min, run_max)
    for k, start in enumerate(starts):
        if k not in missing:
            place_sync(trans, start, cfg, errors.get(k, 0), rng)
    return trans, starts


# Test cases

# The real CD sync matches 11 bits off beside an 11T data run. The DVD-like entry has the
# run detector on for its 14T run followed by a 4T run.
CD_REAL = FramerCfg(pattern=0x00400801, mask=0x00FFFFFF, sync_len=24, tolerance=0, window=4,
                    miss_limit=3, frame_len=588)
DVD_RUNS = FramerCfg(pattern=0x88800211, mask=0xFFFFFFFF, sync_len=32, tolerance=1, window=4,
                     miss_limit=3, frame_len=1488, acq_a=14, acq_b=4, acq_tol=1, acq_offset=23)

def case_tol(s):
    trans, _ = frames(s.rng, CD, 8, errors={2: 2, 3: 3, 5: 2, 6: 1})
    s.send(levels(trans))


def case_polarity(s):
    trans, _ = frames(s.rng, CD, 6, errors={3: 2, 4: 3})
    s.send(levels(trans, polarity=1))
    s.tail()
    s.clock(soft=1)
    s.clock()
    trans, _ = frames(s.rng, CD, 5, first=20)
    s.send([1 - b for b in levels(trans)])


def case_flywheel(s):
    trans, _ = frames(s.rng, CD, 14, missing={2, 5, 6, 9, 10, 11})
    s.send(levels(trans))


def case_slip(s):
    window = CD.window
    offsets = {2: 1, 4: -1, 6: window, 8: -window, 10: window + 1, 12: -(window + 1)}
    trans, _ = frames(s.rng, CD, 15, offsets=offsets)
    s.send(levels(trans))


def case_acq(s):
    trans, _ = frames(s.rng, CD, 12, offsets={3: 5, 4: -3})
    words = len(trans) // 4
    track = [0 if w < 600 or 1500 <= w < 1560 else 1 for w in range(words)]
    erase = []
    for w in range(words):
        erase += [1 - track[w]] * 4
    s.send(levels(trans), erase_bits=erase, track=track)


def case_defect(s):
    trans, starts = frames(s.rng, CD, 8)
    erase = [0] * len(trans)
    for n in range(starts[2] + 10, starts[2] + 300):
        erase[n] = 1
    for n in range(starts[4] - 40, starts[4] + 12):
        erase[n] = 1
    # A dropout that also wipes the second half of sync 5
    for n in range(starts[5] + 5, starts[5] + 200):
        erase[n] = 1
        trans[n] = 0
    s.send(levels(trans), erase_bits=erase)


def case_neighbour(s):
    cfg = CD_REAL
    trans, starts = frames(s.rng, cfg, 14)
    for k in (1, 4, 5, 9, 10):
        start = starts[k]
        trans[start - 11:start] = [1] + [0] * 10
    for k in (2, 7, 11):
        start = starts[k]
        trans[start + 23:start + 35] = [0] * 10 + [1, 0]
    words = len(trans) // 4
    track = [0 if w < (starts[6] + 40) // 4 else 1 for w in range(words)]
    erase = []
    for w in range(words):
        erase += [1 - track[w]] * 4
    s.send(levels(trans), erase_bits=erase, track=track)


def dvd_frame(rng, cfg, long_extra=0, short_extra=0):
    runs = [4, 5, 14 + long_extra, 4 + short_extra, 4]
    trans = []
    for run in runs:
        trans += [1] + [0] * (run - 1)
    return trans + rll_transitions(rng, cfg.frame_len - 31, 3, 11)


def case_runs(s):
    cfg = DVD_RUNS
    rng = s.rng
    trans = rll_transitions(rng, 100, 3, 11)
    kinds = []
    stretch = [(0, 0), (1, 0), (-1, 1), (0, -1), (2, 0), (1, 1), (-1, -1), (0, 2)]
    for long_extra, short_extra in stretch:
        frame = dvd_frame(rng, cfg, long_extra, short_extra)
        trans += frame
        kinds += ["acq"] * len(frame)
    for k in range(3):
        frame = dvd_frame(rng, cfg, 1 if k == 1 else 0)
        trans += frame
        kinds += ["hold"] * len(frame)
    for _ in range(4):
        frame = dvd_frame(rng, cfg)
        trans += frame
        kinds += ["track"] * len(frame)
    trans = (trans + [1] + [0] * 7)[:len(trans) + 8]
    kinds = ["acq"] * 100 + kinds + ["track"] * 8
    words = len(trans) // 4
    track = [kinds[4 * w + 3] for w in range(words)]
    erase = []
    for w in range(words):
        erase += [0 if track[w] == "track" else 1] * 4
    s.send(levels(trans[:4 * words]), erase_bits=erase, track=track)


def case_hold(s):
    cfg = CD
    trans, starts = frames(s.rng, cfg, 16, missing={2, 5, 12}, offsets={7: 3})
    erase = [0] * len(trans)
    words = len(trans) // 4
    track = ["track"] * words

    # A defect over syncs 3 and 4, ending inside the window of sync 7's slip after it
    def defect(first, last, kind="hold"):
        for n in range(first, last):
            erase[n] = 1
            trans[n] = 0
        for w in range(first // 4, last // 4 + 1):
            track[w] = kind

    defect(starts[3] - 20, starts[4] + 40)
    defect(starts[6] - 2, starts[6] + 2)
    defect(starts[9] - 100, starts[9] - 30)
    defect(starts[9] - 30, starts[9] - 20, "expired")
    s.send(levels(trans), erase_bits=erase, track=track)


def case_bigslip(s):
    cfg = replace(CD, window=200, frame_len=600)
    s.active = cfg
    s.model.front.sync_copy = cfg
    s.model.front.frame_copy = cfg
    s.bubble_rate = 0.0
    trans, _ = frames(s.rng, cfg, 8, offsets={2: -200, 4: 200, 5: -37})
    s.send(levels(trans), bubbles=False)


def arm_switch(s, arm_index):
    """Arm when the input reaches arm_index and predict the boundary the framer must pick."""
    old = s.active
    while s.index != arm_index:
        s.clock()
    clock = len(s.lines)
    # The registers raise armed one clock after the arm pulse, IDLE moves to PREDICT one
    # clock later, and PREDICT tries one boundary per clock.
    framed, expect = s.model.state_at(clock + 2)
    assert framed
    for probe in range(clock - 4, clock + 8):
        assert s.model.state_at(probe + 2) == (framed, expect), "framing moves near the arm"
    boundary = expect
    while True:
        nco = (s.index + NCO_AHEAD) & MASK16
        lead = signed16(boundary - nco)
        if SWITCH_LEAD_BITS <= lead:
            assert lead >= SWITCH_LEAD_BITS + 16, "boundary too close to the lead limit"
            break
        boundary = (boundary + old.frame_len) & MASK16
    s.clock(arm=1)
    return boundary


def switch_stream(s):
    """Four frames of the old mode, long enough to hold the switch boundary."""
    old, new = s.active, s.pending
    first = 64
    starts = [first + k * old.frame_len for k in range(4)]
    length = starts[-1] + old.frame_len + 4 * new.frame_len + 64
    trans = rll_transitions(s.rng, length)
    for start in starts:
        place_sync(trans, start, old)
    return trans, starts


def case_switch(s, late=False):
    old, new = s.active, s.pending
    trans, starts = switch_stream(s)
    # Arm inside frame 1, early (bit 100) or late (bit 560) in the frame
    arm_bit = starts[1] + (560 if late else 100)
    arm_word = arm_bit // 4
    lead_levels = levels(trans)
    s.send(lead_levels[:4 * arm_word], bubbles=False)
    boundary = arm_switch(s, (4 * arm_word) & MASK16)
    # Rebuild the rest so that the new frames start at the boundary
    position = starts[0]
    old_starts = []
    while position < boundary:
        old_starts.append(position)
        position += old.frame_len
    assert position == boundary, "boundary is not a predicted frame start"
    total = boundary + 4 * new.frame_len + 64
    trans = trans[:4 * arm_word] + rll_transitions(s.rng, total - 4 * arm_word)
    for start in old_starts:
        place_sync(trans, start, old)
    for k in range(4):
        place_sync(trans, boundary + k * new.frame_len, new)
    rest = levels(trans)[4 * arm_word:]
    # Keep the level history continuous
    if lead_levels[4 * arm_word - 1] != levels(trans)[4 * arm_word - 1]:
        rest = [1 - b for b in rest]
    tags = {(boundary & ~3) & MASK16: boundary & 3}
    s.send(rest, tags=tags)
    s.expected_request = boundary
    s.switch_done = 1


def case_reset(s):
    trans, _ = frames(s.rng, CD, 6)
    lv = levels(trans)
    cut = safe_cut(s, lv, 500)
    s.send(lv[:4 * cut], bubbles=False)
    s.clock(soft=1, valid=1, bits=(1, 0, 1, 0))
    s.clock(soft=1)
    trans, _ = frames(s.rng, CD, 6, first=30)
    lv = levels(trans)
    # Words in the first two clocks after the soft reset, with load_active in the second,
    # without a kind because the timing loop's kind line is empty then
    s.clock(valid=1, bits=tuple(lv[0:4]), track=None)
    s.clock(valid=1, bits=tuple(lv[4:8]), load_active=1, track=None)
    lv = lv[8:]
    cut = safe_cut(s, lv, 450)
    s.send(lv[:4 * cut], bubbles=False)
    s.clock(rst=1)
    s.clock(rst=1)
    trans, _ = frames(s.rng, CD, 6, first=10)
    lv = levels(trans)
    # Words in the first two clocks after rst_ni, before and with load_active, without a kind
    s.clock(valid=1, bits=tuple(lv[0:4]), track=None)
    s.clock(valid=1, bits=tuple(lv[4:8]), load_active=1, track=None)
    lv = lv[8:]
    cut = safe_cut(s, lv, 400)
    s.send(lv[:4 * cut], bubbles=False)
    s.clock(switch_now=1, valid=1, bits=(0, 1, 1, 0))
    trans, _ = frames(s.rng, s.pending, 4, first=50)
    s.send(levels(trans))


def safe_cut(s, lv, target_word):
    """Word count near target_word after which a flush meets no output word in flight."""
    for cut in range(target_word, min(target_word + 40, len(lv) // 4)):
        trial = Schedule("probe", s.active, s.pending, 0)
        trial.lines = list(s.lines)
        trial.model = copy_model(s)
        trial.index = s.index
        trial.nco = s.nco
        trial.bubble_rate = 0.0
        trial.send(lv[:4 * cut], bubbles=False)
        clock = len(trial.lines)
        times = [time for _, time in trial.model.back.words]
        if all(abs(time - clock) > FLUSH_MARGIN + 1 for time in times):
            return cut
    raise RuntimeError("no safe flush point")


def copy_model(s):
    return copy.deepcopy(s.model)


def flush_on(s, lv, first_word, ready, idle, **flush):
    """Send lv from its start up to the first word from first_word on after which
    ready(schedule, records before the word) holds, and flush idle clocks after it. Ten
    empty clocks ahead of that word keep the output words away from the flush."""

    def lead_in(schedule, cut):
        schedule.send(lv[:4 * (cut - 1)], bubbles=False)
        for _ in range(10):
            schedule.clock()
        records = schedule.model.record_count
        schedule.send(lv[4 * (cut - 1):4 * cut], bubbles=False)
        return ready(schedule, records)

    for cut in range(first_word, len(lv) // 4):
        if not lead_in(copy.deepcopy(s), cut):
            continue
        lead_in(s, cut)
        for _ in range(idle):
            s.clock()
        s.clock(**flush)
        return
    raise RuntimeError("no flush point")


def case_flush(s):
    # A soft reset in the clock in which a boundary record reaches the mark stage, then a
    # command switch in the clock in which a verdict is presented
    s.verdict_in_flush = True
    trans, _ = frames(s.rng, CD, 8)
    flush_on(s, levels(trans), 250, lambda trial, records: trial.model.record_count > records,
             EVENT_CLOCKS - 1, soft=1)
    trans, _ = frames(s.rng, CD, 8, first=30)
    flush_on(s, levels(trans), 250, lambda trial, records: trial.pending_verdict is not None,
             0, switch_now=1)
    trans, _ = frames(s.rng, s.pending, 4, first=50)
    s.send(levels(trans))


def case_random(s):
    rng = s.rng
    cfg = s.active
    count = 40
    offsets = {}
    errors = {}
    missing = set()
    for k in range(3, count):
        roll = rng.random()
        if roll < 0.1:
            offsets[k] = rng.choice([-1, 1, -cfg.window, cfg.window, rng.randint(-3, 3)])
        elif roll < 0.2:
            errors[k] = rng.randint(0, cfg.tolerance + 1)
        elif roll < 0.27:
            missing.add(k)
    trans, starts = frames(rng, cfg, count, offsets=offsets, errors=errors, missing=missing)
    words = len(trans) // 4
    track = [1] * words
    for _ in range(3):
        begin = rng.randrange(50, words - 200)
        for w in range(begin, begin + rng.randint(5, 150)):
            track[w] = 0
    erase = []
    for w in range(words):
        erase += [1 - track[w]] * 4
    for _ in range(6):
        begin = rng.randrange(0, len(erase) - 600)
        for n in range(begin, begin + rng.randint(1, 500)):
            erase[n] = 1
    s.bubble_rate = 0.08
    s.send(levels(trans, polarity=rng.randint(0, 1)), erase_bits=erase, track=track)


def case_short(s):
    cfg = replace(CD, window=16, frame_len=160, miss_limit=2)
    s.active = cfg
    s.model.front.sync_copy = cfg
    s.model.front.frame_copy = cfg
    rng = s.rng
    count = 60
    offsets = {k: rng.randint(-16, 16) for k in range(3, count) if rng.random() < 0.3}
    missing = {k for k in range(3, count) if rng.random() < 0.15}
    trans, _ = frames(rng, cfg, count, offsets=offsets, missing=missing)
    s.bubble_rate = 0.02
    s.send(levels(trans))


def predicted_boundary(s, arm_clock, frame_len):
    """Step the request states from the arm line: armed rises one clock later, IDLE takes E
    at the end of that clock, and PREDICT compares B with the NCO index of each later clock.
    Returns B and the lead seen at the first comparison."""
    framed, boundary = s.model.state_at(arm_clock + 1)
    assert framed
    clock = arm_clock + 2
    first_lead = None
    while True:
        nco = int(s.lines[clock].split()[12], 16)
        lead = signed16(boundary - nco)
        if first_lead is None:
            first_lead = lead
        if SWITCH_LEAD_BITS <= lead:
            return boundary, first_lead
        boundary = (boundary + frame_len) & MASK16
        clock += 1


def old_then_new(s, arm_frame, arm_offset, new_frames):
    """Old-mode frames up to an arm arm_offset bits into frame arm_frame, then new-mode
    frames from the boundary the framer must pick. Returns the boundary, the new frame
    starts and the levels still to send."""
    old, new = s.active, s.pending
    starts = [64 + k * old.frame_len for k in range(arm_frame + 2)]
    trans = rll_transitions(s.rng, starts[-1] + 64)
    for start in starts:
        place_sync(trans, start, old)
    arm_word = (starts[arm_frame] + arm_offset) // 4
    s.send(levels(trans)[:4 * arm_word])
    boundary = arm_switch(s, (4 * arm_word) & MASK16)
    assert 4 * arm_word < boundary and (boundary - starts[0]) % old.frame_len == 0

    # The levels before the arm stay as sent, because the transitions there do not change
    new_starts = [boundary + k * new.frame_len for k in range(new_frames)]
    total = new_starts[-1] + new.frame_len + 64
    trans = trans[:4 * arm_word] + rll_transitions(s.rng, total - 4 * arm_word)
    for start in range(starts[0], boundary, old.frame_len):
        place_sync(trans, start, old)
    for start in new_starts:
        place_sync(trans, start, new)
    return boundary, new_starts, levels(trans)[4 * arm_word:]


def case_highindex(s):
    # Arm in the frame that holds index 2^15, so that B lies above it and the NCO below
    frame = (0x8000 - 64) // s.active.frame_len
    boundary, _, rest = old_then_new(s, frame, 100, 4)
    assert boundary >= 0x8000 > s.nco
    s.send(rest, tags={boundary & ~3: boundary & 3})
    s.expected_request = boundary
    s.switch_done = 1


def case_rearm(s):
    first, new_starts, rest = old_then_new(s, 1, 100, 6)

    # Re-arm well after the first switch is done, timed so that the second boundary is
    # exactly SWITCH_LEAD_BITS ahead of the NCO at the first PREDICT step. The three words
    # from the arm on carry no bubble, because the NCO index must move by 4 each clock.
    second = new_starts[3]
    arm_index = (second - SWITCH_LEAD_BITS - NCO_AHEAD - 8) & MASK16
    tags = {first & ~3: first & 3, second & ~3: second & 3}
    arm_clock = None
    for word in range(len(rest) // 4):
        near = 0 <= signed16(s.index - arm_index) <= 8
        while not near and s.rng.random() < s.bubble_rate:
            s.clock()
        arm = int(s.index == arm_index)
        if arm:
            arm_clock = len(s.lines)
        s.clock(valid=1, bits=rest[4 * word:4 * word + 4], tag=tags.get(s.index), arm=arm)

    boundary, lead = predicted_boundary(s, arm_clock, s.pending.frame_len)
    assert boundary == second and lead == SWITCH_LEAD_BITS
    s.expected_request = first
    s.later_requests = [second]
    s.switch_done = 2


def case_falsematch(s):
    # Data that matches the sync 300 bits before every real frame start, in TRACK from the
    # start. The false framing misses three syncs and is lost, then the real one confirms.
    cfg = s.active
    trans, starts = frames(s.rng, cfg, 10, first=400)
    place_sync(trans, 100, cfg)
    s.send(levels(trans))


def case_confirm(s):
    # A slip and a miss before the first sync at d = 0, a slip after it, three misses that
    # lose frame lock, reframing, and HOLD over a sync while confirmed
    cfg = s.active
    trans, starts = frames(s.rng, cfg, 17, offsets={1: -2, 6: 3}, missing={2, 9, 10, 11})
    erase = [0] * len(trans)
    words = len(trans) // 4
    track = ["track"] * words
    for n in range(starts[14] - 30, starts[14] + 40):
        erase[n] = 1
        trans[n] = 0
    for w in range((starts[14] - 30) // 4, (starts[14] + 40) // 4 + 1):
        track[w] = "hold"
    s.send(levels(trans), erase_bits=erase, track=track)


def case_verdict(s):
    # Windows of 8 to 32 words, some failing, over framed and unframed bits
    s.window_sizes = (8, 9, 12, 16, 32)
    s.erase_windows = {2, 3, 7, 11, 12, 13, 20, 27}
    trans, _ = frames(s.rng, s.active, 10, offsets={5: -3})
    s.send(levels(trans))


def case_window255(s):
    # The widest window with a 32-bit sync: a miss and slips of 255 decided as late as the
    # delay line allows
    cfg = replace(CD, window=255, frame_len=700)
    s.active = cfg
    s.model.front.sync_copy = cfg
    s.model.front.frame_copy = cfg
    s.bubble_rate = 0.0
    trans, _ = frames(s.rng, cfg, 10, offsets={3: 255, 5: -255}, missing={7})
    s.send(levels(trans), bubbles=False)


def case_misalign(s):
    # Three ways for a frame to leave misaligned: a one-bit slip just before a defect over
    # the closing sync, a frame 8 bits long then 8 bits short, and a frame 8 bits long
    # with a defect over the next expected sync
    cfg = s.active
    offsets = {3: -1, 8: 8, 10: -8, 14: 8}
    trans, starts = frames(s.rng, cfg, 24, offsets=offsets)
    erase = [0] * len(trans)
    words = len(trans) // 4
    track = ["track"] * words

    def defect(first, last):
        for n in range(first, last):
            erase[n] = 1
            trans[n] = 0
        for w in range(first // 4, last // 4 + 1):
            track[w] = "hold"

    defect(starts[3] + 21, starts[3] + 221)
    defect(starts[15] - 150, starts[15] + 150)
    s.truth = (list(trans), starts)
    s.send(levels(trans), erase_bits=erase, track=track)


def misaligned_frames(schedule):
    """Unflagged frames that do not hold one transmitted frame, judged from the data sent."""
    trans, starts = schedule.truth
    frame_len = schedule.active.frame_len
    proper = {t for t in starts if t + frame_len in starts}
    problems = []
    packet = []
    framed = False
    for word in schedule.model.outputs:
        last, count, _, _, error, _, frame_start, erase, data = word
        if frame_start:
            framed = True
        for position in range(count):
            packet.append(((data >> position) & 1, (erase >> position) & 1))
        if not last:
            continue
        kept = [(i, bit) for i, (bit, flag) in enumerate(packet) if not flag]
        if kept and not framed:
            problems.append(f"unframed packet of {len(packet)} bits with unerased bits")
        elif kept and not error:
            if not any(all(trans[t + i] == bit for i, bit in kept) for t in proper):
                problems.append(f"frame of {len(packet)} bits with {len(kept)} unerased bits "
                                "matches no transmitted frame and has no frame_error")
        packet = []
        framed = False
    return problems


def case_ambiguous(s):
    # The CD sync beside 11T data runs: early slips of 11 and 7 bits before a frame that
    # opens with an 11T run, a late slip of 11 after a frame that ends with one, and syncs
    # in place with an 11T run after and before them
    cfg = s.active
    offsets = {3: -11, 9: -7, 15: 11}
    trans, starts = frames(s.rng, cfg, 28, offsets=offsets, run_min=3, run_max=9)
    for k in (3, 9, 21):
        start = starts[k]
        trans[start + 23:start + 35] = [0] * 10 + [1, 0]
    for k in (15, 24):
        start = starts[k]
        trans[start - 11:start] = [1] + [0] * 10
    s.truth = (list(trans), starts)
    s.send(levels(trans))


def defect_over(trans, erase, track, first, last, hold_first=None, hold_last=None):
    """A dropout over bits first to last - 1, erased, and holding words over hold_first to
    hold_last - 1 (the dropout itself unless given)."""
    for n in range(first, last):
        erase[n] = 1
        trans[n] = 0
    hold_first = first if hold_first is None else hold_first
    hold_last = last if hold_last is None else hold_last
    for n in range(hold_first, hold_last):
        erase[n] = 1
    for w in range(hold_first // 4, (hold_last - 1) // 4 + 1):
        track[w] = "hold"


def case_holdmiss(s):
    # Missed syncs, then a sync at d = 0 that is held in a tracking word and resolved in the
    # holding word of an 85-bit dropout 40 bits after its start. The accepted sync clears the
    # miss count, so with a miss limit of 3 the two misses before it and the one after it
    # keep the frame.
    cfg = s.active
    trans, starts = frames(s.rng, cfg, 16, errors={4: 3, 9: 3, 10: 3, 12: 3})
    erase = [0] * len(trans)
    track = ["track"] * (len(trans) // 4)
    for k in (5, 11):
        defect_over(trans, erase, track, starts[k] + 40, starts[k] + 125)
    s.send(levels(trans), erase_bits=erase, track=track)

    def resolved_in_hold(schedule):
        front = schedule.model.front
        held = [misses for kind, misses, _, _ in front.resolved if kind == "hold"]
        assert held == [1, 2], f"held syncs resolved in holding words after misses: {held}"
        assert [misses for _, misses in front.inserted[:4]] == [1, 1, 2, 1], front.inserted
        assert not any(event[0] == "L" for _, event in schedule.model.events), "frame lock lost"
    s.checks.append(resolved_in_hold)


def case_holdwindow(s):
    # A missed sync whose window ends in the first holding word after TRACK words, and
    # dropouts that end 23 and 18 bits into a sync with the hold running on through a
    # post-guard of 64 bits. The first two syncs are inserted in holding words with the miss
    # count kept, and the frames after them close clean at the next syncs found at d = 0.
    # The sync cut by 18 bits loses two transitions, so it still matches with a tolerance of
    # 2 and is held and accepted in the holding words, and the frame it closes is clean.
    cfg = s.active
    trans, starts = frames(s.rng, cfg, 12, errors={3: 3})
    erase = [0] * len(trans)
    track = ["track"] * (len(trans) // 4)
    window_end = starts[3] + cfg.window + min(cfg.sync_len, 32) - 1
    defect_over(trans, erase, track, window_end & ~3, (window_end & ~3) + 60)
    for k, cut in ((9, 23), (7, 18)):
        defect_over(trans, erase, track, starts[k] - 180, starts[k] + cut,
                    hold_last=starts[k] + cut + 64)
    s.truth = (list(trans), starts)
    s.send(levels(trans), erase_bits=erase, track=track)

    def inserted_in_hold(schedule):
        front = schedule.model.front
        assert front.inserted[:2] == [("hold", 0), ("hold", 0)], front.inserted
        assert front.held_in.count("hold") == 1, front.held_in
        # Frame k starts at sync k, and the packet before frame 0 is unframed. The frame after
        # each insertion is clean unless a data match lies beside its closing sync.
        errors = [word[4] for word in schedule.model.outputs if word[0]][1:]
        near = {start: close_near for _, _, close_near, start in front.resolved}
        for k in (3, 9):
            assert errors[k - 1] == 1, f"frame {k - 1} closed by an insertion without frame_error"
            assert errors[k] == int(near[starts[k + 1] & MASK16]), f"frame_error of frame {k}"
        for k in (6, 7):
            assert errors[k] == int(near[starts[k + 1] & MASK16]), f"frame_error of frame {k}"
    s.checks.append(inserted_in_hold)


def case_holdsync(s):
    # Holding words that start over the clean end of a sync, as when the loop holds a few
    # words before a dropout. After a missed sync the sync at d = 0 is held and accepted in
    # holding words, so the frame it opens closes clean. A sync one bit late in such words
    # is no slip, and its frame must still leave flagged.
    cfg = s.active
    trans, starts = frames(s.rng, cfg, 12, errors={3: 3}, offsets={8: 1})
    erase = [0] * len(trans)
    track = ["track"] * (len(trans) // 4)
    for k in (4, 8):
        defect_over(trans, erase, track, starts[k] + 40, starts[k] + 125,
                    hold_first=starts[k] + 20)
    s.truth = (list(trans), starts)
    s.send(levels(trans), erase_bits=erase, track=track)

    def held_in_hold(schedule):
        front = schedule.model.front
        assert front.held_in.count("hold") == 1, front.held_in
        assert ("hold", 0) in front.inserted, front.inserted
        # Frame k starts at sync k, and the packet before frame 0 is unframed
        errors = [word[4] for word in schedule.model.outputs if word[0]][1:]
        near = {start: close_near for _, _, close_near, start in front.resolved}
        assert errors[3] == 1, "frame 3 closed by a sync after a miss without frame_error"
        assert errors[4] == int(near[starts[5] & MASK16]), "frame_error of frame 4"
        assert errors[7] == 1 and errors[8] == 1, "frames beside the late sync not flagged"
    s.checks.append(held_in_hold)


def case_acqframe(s):
    # TRACK begins after the last bit of sync 1 but before the word that resolves it, so a
    # match from acquisition words starts framing and sync 2 confirms it. Later one word of
    # acquisition holds the end of sync 6, 2 bits early. Its match comes before the guard
    # of the lost frame, so framing waits for sync 7.
    cfg = s.active
    trans, starts = frames(s.rng, cfg, 10, offsets={6: -2})
    words = len(trans) // 4
    track = ["track"] * words
    for w in range((starts[1] + 36) // 4):
        track[w] = "acq"
    track[(starts[6] + cfg.sync_len - 1) // 4] = "acq"
    erase = []
    for w in range(words):
        erase += [int(track[w] == "acq")] * 4
    s.truth = (list(trans), starts)
    s.send(levels(trans), erase_bits=erase, track=track)

    def framed_after_acquisition(schedule):
        front = schedule.model.front
        assert front.frame_starts == [starts[1], starts[7]], front.frame_starts
        problems = misaligned_frames(schedule)
        assert not problems, problems
        # Packets: unframed, frames 1 to 5, the frame cut by the lost lock, unframed, 7 on
        closes = [(word[4], word[7]) for word in schedule.model.outputs if word[0]]
        assert closes[1][0] == 1 and closes[2][0] == 0, closes[:3]
    s.checks.append(framed_after_acquisition)


MISALIGN = replace(CD, window=4, miss_limit=4)
EXACT = replace(CD, tolerance=0)

CASES = {
    "framer_misalign": (case_misalign, MISALIGN, MISALIGN),
    "framer_ambiguous": (case_ambiguous, CD_REAL, CD_REAL),
    "framer_falsematch": (case_falsematch, CD, DVD),
    "framer_confirm": (case_confirm, CD, DVD),
    "framer_verdict": (case_verdict, CD, DVD),
    "framer_window255": (case_window255, CD, DVD),
    "framer_neighbour": (case_neighbour, CD_REAL, CD_REAL),
    "framer_runs": (case_runs, DVD_RUNS, DVD_RUNS),
    "framer_hold": (case_hold, CD, DVD),
    "framer_tol": (case_tol, CD, DVD),
    "framer_polarity": (case_polarity, CD, DVD),
    "framer_flywheel": (case_flywheel, CD, DVD),
    "framer_slip": (case_slip, CD, DVD),
    "framer_acq": (case_acq, CD, DVD),
    "framer_defect": (case_defect, CD, DVD),
    "framer_bigslip": (case_bigslip, CD, DVD),
    "framer_switch": (lambda s: case_switch(s, late=False), CD, DVD),
    "framer_latearm": (lambda s: case_switch(s, late=True), CD, DVD),
    "framer_reset": (case_reset, CD, DVD),
    "framer_flush": (case_flush, CD, DVD),
    "framer_random": (case_random, CD, DVD),
    "framer_short": (case_short, CD, DVD),
    "framer_highindex": (case_highindex, CD, DVD),
    "framer_rearm": (case_rearm, CD, DVD),
    "framer_holdmiss": (case_holdmiss, CD, DVD),
    "framer_holdwindow": (case_holdwindow, CD, DVD),
    "framer_holdsync": (case_holdsync, CD, DVD),
    "framer_acqframe": (case_acqframe, EXACT, DVD),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    build, active, pending = CASES[args.case]
    schedule = Schedule(args.case, active, pending, args.seed)
    build(schedule)
    schedule.tail()
    words, events = schedule.write(args.out)
    print(f"{args.case}: {len(schedule.lines)} clocks, {words} words, {events} events")

    for check in schedule.checks:
        check(schedule)
    problems = compare(schedule)
    if schedule.truth is not None:
        problems += misaligned_frames(schedule)
    for problem in problems[:REPORTED]:
        print(problem)
    if problems:
        sys.exit(f"{args.case}: the project model and the local implementation disagree "
                 f"({len(problems)} differences)")
    print(f"{args.case}: every output word, event, request and switch_done agrees with the "
          "project model")


if __name__ == "__main__":
    main()
