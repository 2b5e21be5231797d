#!/usr/bin/env python3
"""Stimulus and expected files for the sw_defect testbench, from a local model checked against the project model.

The local model follows the unit page clock by clock for the defect state. Erasures are
computed per bit from the union of the defect intervals, not from the mark line, and
the detect words are the bit words delayed by 15 words plus 8 clocks, as at the top level.
Every defect state and every marked word is also run through sw_model.defect, and any
disagreement stops generation.
"""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))

from sw_model import defect as project_defect  # noqa: E402
from sw_model import fields, regs  # noqa: E402
from sw_model.words import BitWord, DetectWord, SwitchTag  # noqa: E402
from unit_vectors import case_steps, control_fields, sample_hex, tag_field, write_vectors  # noqa: E402

LANES = 4
SAMPLE_MIN = -512
SAMPLE_MAX = 511
ENV_FRAC = 8
PEAK_RESET = SAMPLE_MAX << ENV_FRAC
BOTTOM_RESET = SAMPLE_MIN << ENV_FRAC
PRE_GUARD_MAX = 60
PIPE_CLOCKS = 4
PATH_WORDS = 15
PATH_CLOCKS = 8
# The erasure must reach this many bits ahead of a defect's first bit (the unit page's 56-bit
# pre-guard against its largest detection latency of 39 bits)
LEAD_BITS = 17
# Word test and noise gate of the defect page
REFERENCE_SHIFT = 6
QUIET_BASE = 128
MISS_OFFSET = 2
NEAR_EXTRA = 8
LOW_LYING_EXTRA = 40
FLAT_LIMIT = 16
JUMP_EXTRA = 256
HIGH_EXTRA = 224
RESET_FRESH_BITS = 15  # bits 0 to 14 after a reset reach the zero history at every rate
GATE_STEP = 1024
GATE_LIMIT = 1536
GATE_LEAK = 9
GATE_MAX = 1 << 19

def clamp(x):
    return max(SAMPLE_MIN, min(SAMPLE_MAX, x))


class Mode:
    FIELDS = ("attack", "decay", "dropout", "bright", "pre", "post", "dhyst", "bhyst")

    def __init__(self, **values):
        for name in self.FIELDS:
            setattr(self, name, values.get(name, 0))

    def copy(self):
        return Mode(**{name: getattr(self, name) for name in self.FIELDS})

    def words(self):
        env = (self.attack & 0x1F) | ((self.decay & 0x1F) << 8)
        level = (self.dropout & 0x3FF) | ((self.bright & 0x3FF) << 16)
        guard = (self.pre & 0xFF) | ((self.post & 0xFFF) << 8)
        hyst = (self.dhyst & 0x3FF) | ((self.bhyst & 0x3FF) << 16)
        return env, level, guard, hyst

    def working(self):
        """Working copy as loaded: pre-guard clamped, bright level a signed sample."""
        mode = self.copy()
        mode.pre = min(self.pre, PRE_GUARD_MAX)
        bright = self.bright & 0x3FF
        mode.bright = bright - 1024 if bright >= 512 else bright
        return mode


def asr(x, shift):
    return x >> shift


def envelope_step(peak, bottom, samples, mode):
    """Both envelopes after one word, as the defect page gives them."""
    top = max(samples) << ENV_FRAC
    low = min(samples) << ENV_FRAC
    diff = top - peak
    peak += asr(diff, mode.attack if diff > 0 else mode.decay)
    diff = low - bottom
    bottom += asr(diff, mode.attack if diff < 0 else mode.decay)
    return peak, bottom


def mid_point(peak, bottom):
    """(peak + bottom) / 2 in sample units, rounded half up."""
    return (peak + bottom + (1 << ENV_FRAC)) >> (ENV_FRAC + 1)


class NoiseGate:
    """G counts a near miss one word later, unless the word before or after it is a hit, and
    leaks by 1/512 per word."""

    def __init__(self):
        self.level = 0
        self.armed = False
        self.hit_before = False

    def word(self, hit, miss):
        passed = hit and self.level < GATE_LIMIT
        self.level -= self.level >> GATE_LEAK
        if self.armed and not hit:
            self.level += GATE_STEP
        if self.level > GATE_MAX:
            raise SystemExit(f"noise gate at {self.level}, above its bound of {GATE_MAX}")
        self.armed = miss and not self.hit_before
        self.hit_before = hit
        return passed


class Detector:
    """Envelopes, defect condition and defect state, one valid word at a time."""

    def __init__(self):
        self.peak = PEAK_RESET
        self.bottom = BOTTOM_RESET
        self.dropout = False
        self.bright = False
        self.active = 0
        self.first = 0
        self.last = 0
        self.remain = 0
        self.freeze = 0
        self.reference = 0
        self.tail = None  # flags and last sample of the previous word, none after a reset
        self.gate = NoiseGate()

    def word_test(self, samples, mode, fresh):
        """Hit of this word against the reference before it, passed through the gate."""
        reference = self.reference
        scaled = [x << ENV_FRAC for x in samples]
        quiet_limit = (mode.dropout - QUIET_BASE) << ENV_FRAC
        near_limit = (mode.dropout - QUIET_BASE + NEAR_EXTRA) << ENV_FRAC
        lying_limit = (mode.dropout - QUIET_BASE + LOW_LYING_EXTRA) << ENV_FRAC
        # The near-miss band grows by a quarter of Q less MISS_OFFSET, empty for Q up to 2
        q = mode.dropout - QUIET_BASE
        close_limit = (q + (q >> 2) - MISS_OFFSET) << ENV_FRAC

        # Flags as bit vectors, bit 0 the oldest sample: x-1 to x3 quiet and close, x-2 to x3
        # near and low-lying
        quiet = near = lying = close = 0
        for lane, value in enumerate(scaled):
            distance = abs(value - reference)
            if distance < quiet_limit:
                quiet |= 1 << lane
            if distance < near_limit:
                near |= 1 << lane
            if distance < lying_limit:
                lying |= 1 << lane
            if distance < close_limit:
                close |= 1 << lane

        # Bit j of steady is set when positions j and j + 1 of x-2 to x3 differ by less than
        # the flat limit, and the steps to x-2 and x-1 exist only with a word before
        steady = 0
        for lane in range(1, LANES):
            if abs(samples[lane] - samples[lane - 1]) < FLAT_LIMIT:
                steady |= 1 << (lane + 1)
        if self.tail is None:
            quiet_seq = quiet << 1
            close_seq = close << 1
            near_seq = near << 2
            lying_seq = lying << 2
            pairs = list(zip(samples, samples[1:]))
            low_before = high_before = False
        else:
            quiet_seq = (quiet << 1) | (self.tail["quiet"] >> 1)
            close_seq = (close << 1) | (self.tail["close"] >> 1)
            near_seq = (near << 2) | self.tail["near"]
            lying_seq = (lying << 2) | self.tail["lying"]
            if abs(self.tail["x3"] - self.tail["x2"]) < FLAT_LIMIT:
                steady |= 1
            if abs(samples[0] - self.tail["x3"]) < FLAT_LIMIT:
                steady |= 2
            pairs = list(zip((self.tail["x3"],) + tuple(samples), samples))
            low_before, high_before = self.tail["low"], self.tail["high"]
        flat = lying_seq & (lying_seq >> 1) & (lying_seq >> 2) & steady & (steady >> 1)
        quiet_hit = mode.dropout > QUIET_BASE and (
            (quiet_seq & (quiet_seq >> 1)) != 0 or (near_seq & (near_seq >> 1) & (near_seq >> 2)) != 0
            or flat != 0)

        lift_limit = mode.bright + JUMP_EXTRA
        lifted = mode.bright != 0 and (
            max(scaled) > reference + (lift_limit << ENV_FRAC)
            or any(abs(b - a) > lift_limit for a, b in pairs))
        low = min(scaled) - reference > (mode.bright + mode.bhyst) << ENV_FRAC
        high = max(scaled) - reference > (mode.bright + HIGH_EXTRA) << ENV_FRAC
        lifted_pair = mode.bright != 0 and low and low_before and (high or high_before)
        hit = quiet_hit or lifted or lifted_pair

        # Near misses feed the gate: two close samples in a row among x-1 to x3, or a sample as
        # deep below S as a lifted one lies above it
        close_pair = (close_seq & (close_seq >> 1)) != 0
        deep = min(scaled) - reference < -(lift_limit << ENV_FRAC)
        miss = not hit and ((mode.dropout > QUIET_BASE and close_pair) or (mode.bright != 0 and deep))

        # A word with a fresh lane may hold samples of the zero history, so it is not judged
        # and the word after it has no word before
        if fresh:
            hit = miss = False
            self.tail = None
        else:
            self.tail = {"quiet": quiet >> 2, "near": near >> 2, "lying": lying >> 2,
                         "close": close >> 2, "x2": samples[2], "x3": samples[3], "low": low,
                         "high": high}
        # Reference frozen while the envelopes before the word lie past a level
        inside_dropout = mode.dropout != 0 and self.peak - self.bottom < (mode.dropout << ENV_FRAC)
        inside_bright = mode.bright != 0 and self.bottom > (mode.bright << ENV_FRAC)
        if not (inside_dropout or inside_bright):
            middle = (self.peak + self.bottom) // 2
            self.reference = reference + (middle - reference) // (1 << REFERENCE_SHIFT)
        return self.gate.word(hit, miss)

    def word(self, samples, mode, index, fresh=0):
        short = self.word_test(samples, mode, fresh)
        top = max(samples) << ENV_FRAC
        low = min(samples) << ENV_FRAC
        diff = top - self.peak
        self.peak += asr(diff, mode.attack if diff > 0 else mode.decay)
        diff = low - self.bottom
        self.bottom += asr(diff, mode.attack if diff < 0 else mode.decay)
        # Each flag rises at its level and falls past the level plus or minus its band
        amplitude = self.peak - self.bottom
        rise = amplitude < (mode.dropout << ENV_FRAC)
        hold = self.dropout and amplitude < ((mode.dropout + mode.dhyst) << ENV_FRAC)
        self.dropout = mode.dropout != 0 and (rise or hold)
        rise = self.bottom > (mode.bright << ENV_FRAC)
        hold = self.bright and self.bottom > ((mode.bright - mode.bhyst) << ENV_FRAC)
        self.bright = mode.bright != 0 and (rise or hold)
        defective = self.dropout or self.bright or short

        start = stop = 0
        # The post-guard still owed counts down through every word, and a stop keeps the
        # larger of it and the stop word's own guard
        if defective:
            marks = [1] * LANES
            if not self.active:
                start = 1
                self.active = 1
                self.first = index
        else:
            if self.active:
                self.remain = max(self.remain, mode.post)
                stop = 1
                self.active = 0
                self.last = index - 1
            marks = [1 if lane < self.remain else 0 for lane in range(LANES)]
        self.remain = max(self.remain - LANES, 0)
        self.freeze = 1 if any(marks) else 0
        return defective, start, stop


def parse_mode(args, base):
    mode = base.copy()
    for item in args:
        key, value = item.split("=")
        if key not in Mode.FIELDS:
            raise ValueError(f"unknown field {key}")
        setattr(mode, key, int(value, 0))
    return mode


def rll_levels(rng, count, shortest=2, longest=8):
    levels = []
    level = 1
    while len(levels) < count:
        levels += [level] * rng.randint(shortest, longest)
        level = -level
    return levels[:count]


def expand_case(lines, seed, starts=None):
    rng = random.Random(seed)
    state = {
        "index": 0,
        "active": Mode(),
        "pending": Mode(),
        "bubble_rate": 0.0,
        "tag_next": None,
        "noise": 6,
        "fresh": RESET_FRESH_BITS,
        "fresh_from": 0,
    }
    clocks = []

    def base_stim():
        return {
            "rst_n": 1,
            "soft_rst": 0,
            "load_active": 0,
            "switch_now": 0,
            "valid": 0,
            "index": 0,
            "samples": [rng.randint(SAMPLE_MIN, SAMPLE_MAX) for _ in range(LANES)],
            "fresh": 0,
            "tag": {"active": 0, "lane": 0, "mode": 0},
            "active": state["active"].copy(),
            "pending": state["pending"].copy(),
        }

    def bubbles():
        while state["bubble_rate"] and rng.random() < state["bubble_rate"]:
            clocks.append(base_stim())

    def word(samples, tag=None):
        bubbles()
        stim = base_stim()
        stim["valid"] = 1
        stim["index"] = state["index"]
        stim["samples"] = [clamp(s) for s in samples]
        stim["fresh"] = sum(1 << lane for lane in range(LANES)
                            if state["fresh_from"] <= lane < state["fresh"])
        state["fresh"] = max(state["fresh"] - LANES, 0)
        state["fresh_from"] = max(state["fresh_from"] - LANES, 0)
        if tag is None and state["tag_next"] is not None:
            tag = {"active": 1, "lane": state["tag_next"], "mode": 1}
            state["tag_next"] = None
        if tag is not None:
            stim["tag"] = tag
        clocks.append(stim)
        state["index"] = (state["index"] + LANES) & 0xFFFF

    def signal(count, amplitude, offset):
        levels = rll_levels(rng, count * LANES + 2)
        for k in range(count):
            samples = []
            for lane in range(LANES):
                n = k * LANES + lane + 1
                shaped = (levels[n - 1] + 2 * levels[n] + levels[n + 1]) * amplitude / 4
                noise = rng.randint(-state["noise"], state["noise"])
                samples.append(int(round(shaped)) + offset + noise)
            word(samples)

    for number, op, args in case_steps(lines):
        if op == "active":
            state["active"] = parse_mode(args, state["active"])
        elif op == "pending":
            state["pending"] = parse_mode(args, state["pending"])
        elif op == "load":
            stim = base_stim()
            stim["load_active"] = 1
            clocks.append(stim)
        elif op == "switch_now":
            stim = base_stim()
            stim["switch_now"] = 1
            clocks.append(stim)
        elif op == "starts":
            if starts is not None:
                starts.append(state["index"] + int(args[0]))
        elif op == "fresh":
            # Bits from the next one on that a restart builds from zero history, counted from
            # lane int(args[1]) of the next word
            first = int(args[1]) if len(args) > 1 else 0
            state["fresh"] = int(args[0]) + first
            state["fresh_from"] = first
        elif op == "tag_next":
            state["tag_next"] = int(args[0])
        elif op == "bubbles":
            state["bubble_rate"] = float(args[0])
        elif op == "noise":
            state["noise"] = int(args[0])
        elif op == "index":
            state["index"] = int(args[0], 0) & 0xFFFF
        elif op == "idle":
            for _ in range(int(args[0])):
                clocks.append(base_stim())
        elif op == "word":
            word([int(v) for v in args[:LANES]])
        elif op == "signal":
            count, amplitude = int(args[0]), int(args[1])
            offset = int(args[2]) if len(args) > 2 else 0
            signal(count, amplitude, offset)
        elif op == "soft_reset" or op == "reset":
            for _ in range(int(args[0])):
                stim = base_stim()
                if op == "soft_reset":
                    stim["soft_rst"] = 1
                else:
                    stim["rst_n"] = 0
                stim["valid"] = 1
                clocks.append(stim)
            state["index"] = 0
            state["fresh"] = RESET_FRESH_BITS
            state["fresh_from"] = 0
        else:
            raise ValueError(f"line {number}: unknown command {op}")
    return clocks


class DetectPath:
    """Word-gated delay of the bit words to the detector select, cleared by resets."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.slots = []
        self.stages = [None] * PATH_CLOCKS

    def clock(self, entering):
        leaving = None
        if entering is not None:
            if len(self.slots) == PATH_WORDS:
                leaving = self.slots.pop(0)
            self.slots.append(entering)
        out = self.stages[-1]
        self.stages = [leaving] + self.stages[:-1]
        return out


def simulate(clocks, seed):
    """Return per clock the detect word driven into the unit and the expected outputs."""
    rng = random.Random(seed + 1000)
    count = len(clocks)
    resets = [c for c, stim in enumerate(clocks) if stim["rst_n"] == 0 or stim["soft_rst"]]
    reset_set = set(resets)

    # Words that reach the defect state: no reset from arrival to the state update
    def effective(c):
        return all(c + k not in reset_set for k in range(PIPE_CLOCKS))

    detector = Detector()
    working = Mode().working()
    epoch = 0
    unwrapped = 0
    last_index = None
    intervals = {}
    updates = {}
    defect_out = {"freeze": 0, "active": 0, "start": 0, "stop": 0, "first": 0, "last": 0}

    # Pass 1: defect state and intervals, and the envelope mid-point after every word
    bit_words = []
    mids = []
    envelope = (PEAK_RESET, BOTTOM_RESET)
    mid_at = []
    for c, stim in enumerate(clocks):
        if stim["rst_n"] == 0:
            mid_at.append(0)
        else:
            mid_at.append(mids[-2] if len(mids) >= 2 else mid_point(PEAK_RESET, BOTTOM_RESET))
        if c in reset_set:
            mids = []
            envelope = (PEAK_RESET, BOTTOM_RESET)
            detector = Detector()
            working = Mode().working()
            epoch += 1
            last_index = None
            bit_words.append(None)
            continue
        valid = stim["valid"]
        mode = stim["pending"].working() if (valid and stim["tag"]["active"]) else working
        if stim["load_active"]:
            working = stim["active"].working()
        elif stim["switch_now"]:
            working = stim["pending"].working()
        elif valid and stim["tag"]["active"]:
            working = stim["pending"].working()
        if not valid:
            bit_words.append(None)
            continue
        index = stim["index"]
        if last_index is None:
            unwrapped = index
        else:
            unwrapped += (index - last_index) & 0xFFFF
        last_index = index
        bit_words.append({"epoch": epoch, "index": index, "bit": unwrapped, "tag": stim["tag"]})
        envelope = envelope_step(*envelope, stim["samples"], mode)
        mids.append(mid_point(*envelope))
        if not effective(c):
            continue
        defective, start, stop = detector.word(stim["samples"], mode, unwrapped, stim["fresh"])
        spans = intervals.setdefault(epoch, [])
        if start:
            spans.append([unwrapped - mode.pre, None])
        if stop:
            spans[-1][1] = unwrapped - 1 + mode.post
        updates[c + PIPE_CLOCKS] = {
            "freeze": detector.freeze,
            "active": detector.active,
            "start": start,
            "stop": stop,
            "first": detector.first & 0xFFFF,
            "last": detector.last & 0xFFFF,
        }

    def erased(word_epoch, bit):
        for low, high in intervals.get(word_epoch, []):
            if bit >= low and (high is None or bit <= high):
                return 1
        return 0

    # Pass 2: outputs clock by clock
    path = DetectPath()
    detect_reg = None
    rows = []
    for c, stim in enumerate(clocks):
        # Registered outputs seen in this clock
        if stim["rst_n"] == 0:
            out_defect = dict.fromkeys(defect_out, 0)
            out_detect = None
        else:
            if c in updates:
                defect_out.update(updates[c])
            else:
                defect_out["start"] = 0
                defect_out["stop"] = 0
            out_defect = dict(defect_out)
            out_detect = detect_reg

        # Detect word arriving from the select in this clock
        detect_in = path.clock(bit_words[c])
        if detect_in is not None:
            detect_in = dict(detect_in)
            detect_in["bits"] = rng.randrange(16)
            detect_in["erase"] = rng.randrange(16) if rng.random() < 0.1 else 0
        if c in reset_set:
            path.clear()
            defect_out = dict.fromkeys(defect_out, 0)
            detect_reg = None
        elif detect_in is not None:
            marks = 0
            for lane in range(LANES):
                marks |= erased(detect_in["epoch"], detect_in["bit"] + lane) << lane
            detect_reg = dict(detect_in)
            detect_reg["erase"] = detect_in["erase"] | marks
            detect_reg["mark"] = int(marks != 0)
        else:
            detect_reg = None
        out_defect["mid"] = mid_at[c]
        rows.append((detect_in, out_defect, out_detect))
    return rows, intervals


def project_cfg(mode):
    words = [0] * fields.MODE_WORDS
    (words[fields.MW_DEF_ENV], words[fields.MW_DEF_LEVEL], words[fields.MW_DEF_GUARD],
     words[fields.MW_DEF_HYST]) = mode.words()
    return regs.decode(words)


def cross_check(clocks, rows):
    """Replay the clocks through the project model and compare with the local one."""
    reset_set = {c for c, stim in enumerate(clocks) if stim["rst_n"] == 0 or stim["soft_rst"]}
    unit = project_defect.Defect(None)
    states = {}
    marked = {}
    mids = {}
    for c, stim in enumerate(clocks):
        unit.set_pending(project_cfg(stim["pending"]))

        # envelope_mid_o seen in this clock: the mid-point after the word before last
        mids[c] = (unit.mids[-2] if len(unit.mids) >= 2 else 0) if stim["rst_n"] else 0
        if c in reset_set:
            unit.soft_reset(c)
            continue
        if stim["load_active"]:
            unit.load(c, project_cfg(stim["active"]))
        elif stim["switch_now"]:
            unit.load(c, project_cfg(stim["pending"]), restart=True)

        # A word that a reset overtakes still moves the envelopes but gives no state
        if stim["valid"]:
            tag = stim["tag"]
            word = BitWord(1, stim["index"], tuple(stim["samples"]), 0,
                           SwitchTag(tag["active"], tag["lane"], tag["mode"]), stim["fresh"])
            pushed = unit.push(c, word)
            if unit.envelope_mid() != mids[c]:
                raise SystemExit(f"clock {c}: the project model's mid-point accessor gives "
                                 f"{unit.envelope_mid()} against {mids[c]}")
            if all(c + k not in reset_set for k in range(PIPE_CLOCKS)):
                for when, state in pushed:
                    states[when] = state
        detect_in = rows[c][0]
        if detect_in is not None:
            tag = detect_in["tag"]
            word = DetectWord(1, detect_in["index"], detect_in["bits"], detect_in["erase"],
                              SwitchTag(tag["active"], tag["lane"], tag["mode"]))
            for when, out in unit.mark(c, word):
                marked[when] = out.erase

    problems = 0
    for c, (_, defect, detect) in enumerate(rows):
        if c in states and clocks[c]["rst_n"]:
            state = states[c]
            theirs = (state.freeze, state.active, state.start, state.stop, state.first, state.last)
            ours = tuple(defect[k] for k in ("freeze", "active", "start", "stop", "first", "last"))
            if theirs != ours:
                problems += 1
                print(f"clock {c}: defect state {ours} against the project model's {theirs}")
        if detect is not None and marked.get(c) != detect["erase"]:
            problems += 1
            print(f"clock {c}: erase {detect['erase']:x} against the project model's {marked.get(c)}")
        if defect["mid"] != mids[c]:
            problems += 1
            print(f"clock {c}: envelope mid-point {defect['mid']} against the project model's {mids[c]}")
    return problems


def check_lead(starts, intervals):
    """Every marked defect start is erased from LEAD_BITS ahead of it, within one epoch."""
    spans = [span for epoch in intervals.values() for span in epoch]
    problems = 0
    for start in starts:
        covered = any(low <= start - LEAD_BITS and (high is None or high >= start)
                      for low, high in spans)
        if not covered:
            problems += 1
            print(f"defect starting at bit {start} is not erased from {LEAD_BITS} bits ahead")
    return problems


def write_files(clocks, rows, out_dir):
    stim_lines = []
    expect_lines = []
    for stim, (detect_in, defect, detect) in zip(clocks, rows):
        fields = control_fields(stim)
        for mode in (stim["active"], stim["pending"]):
            fields += [f"{w:08x}" for w in mode.words()]
        fields += [f"{stim['valid']:x}", f"{stim['index']:04x}"]
        fields += [sample_hex(s) for s in stim["samples"]]
        fields.append(f"{tag_field(stim['tag']):02x}")
        if detect_in is None:
            fields += ["0", "0000", "0", "0", "00"]
        else:
            fields += ["1", f"{detect_in['index']:04x}", f"{detect_in['bits']:x}",
                       f"{detect_in['erase']:x}", f"{tag_field(detect_in['tag']):02x}"]
        fields.append(f"{stim['fresh']:x}")
        stim_lines.append(" ".join(fields))

        fields = [f"{defect[k]:x}" for k in ("freeze", "active", "start", "stop")]
        fields += [f"{defect['first']:04x}", f"{defect['last']:04x}"]
        if detect is None:
            fields += ["0", "0000", "0", "0", "00"]
        else:
            fields += ["1", f"{detect['index']:04x}", f"{detect['bits']:x}", f"{detect['erase']:x}",
                       f"{tag_field(detect['tag']):02x}"]
        fields.append(sample_hex(defect["mid"]))
        fields.append(f"{detect['mark'] if detect is not None else 0:x}")
        expect_lines.append(" ".join(fields))
    write_vectors(out_dir, stim_lines, expect_lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", type=Path)
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    starts = []
    clocks = expand_case(args.case.read_text().splitlines(), args.seed, starts)
    rows, intervals = simulate(clocks, args.seed)
    problems = cross_check(clocks, rows)
    problems += check_lead(starts, intervals)
    if problems:
        print(f"FAIL {args.case.name}: {problems} disagreements with the project model")
        return 1
    write_files(clocks, rows, args.out_dir)
    print(f"{args.case.name}: {len(clocks)} clocks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
