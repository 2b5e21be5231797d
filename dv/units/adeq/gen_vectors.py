#!/usr/bin/env python3
"""Stimulus and expected files for the sw_adeq testbench, checked against the bit-true model."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))

from sw_model.adeq import replay  # noqa: E402
from unit_vectors import case_steps, hex_line, tag_field, write_vectors  # noqa: E402

LANES = 4
TAPS = 11
SAMPLE_MIN = -512
SAMPLE_MAX = 511
TAP_MIN = -32768
TAP_MAX = 32767
INDEX_MASK = 0xFFFF
OUT_CLOCKS = 4
DECISION_WORDS = 2
DECISION_CLOCKS = 2
UPDATE_WORDS = 7
ADAPT_START = 3
INIT_SHIFT = 6
ERROR_MIN = -1024
ERROR_MAX = 1023
TARGETS = {"aba": 0, "abba": 1}
REINIT_FLAGS = {"baseline": 1, "taps": 2, "levels": 4}


def clamp(value, low, high):
    return max(low, min(high, value))


class Mode:
    """Equalizer fields of one mode entry, with the detector's target and levels."""

    FIELDS = ("mu", "leak", "target", "a", "b")

    def __init__(self):
        self.mu = 0
        self.leak = 0
        self.target = 0
        self.a = 0
        self.b = 0
        self.init = [0] * TAPS

    def copy(self):
        other = Mode()
        for name in self.FIELDS:
            setattr(other, name, getattr(self, name))
        other.init = list(self.init)
        return other

    def fields(self):
        ctrl = self.mu | (self.leak << 8) | (self.target << 16)
        levels = self.a | (self.b << 16)
        return [ctrl, levels] + [v & 0x3FF for v in self.init]


def reference(mode, bits):
    """r[n] from the corrected bits n - 7 .. n - 4 (oldest first)."""
    s = [2 * b - 1 for b in bits]
    if mode.target == 1:
        return mode.a * (s[0] + s[3]) + mode.b * (s[1] + s[2])
    return mode.a * (s[1] + s[3]) + mode.b * s[2]


def signed_distance(a, b):
    """sd(a, b): (a - b) mod 2^16 read as a 16-bit two's complement number."""
    d = (a - b) & INDEX_MASK
    return d - (1 << 16) if d & 0x8000 else d


def quantize(error):
    """Sign g and exponent p of the page's quantizer, g = 0 for a zero error."""
    if error == 0:
        return 0, 0
    return (-1 if error > 0 else 1), abs(error).bit_length() - 1


class Model:
    """A second implementation of the unit page, stepped once per clock. It gives the
    expected file, and generation stops where the project model disagrees with it."""

    def __init__(self):
        self.trace = []
        self.applied = 0
        self.reset()

    def reset(self):
        self.working = Mode()
        self.taps = [0] * TAPS
        self.samples = []
        self.words = []
        self.decisions = []
        self.new_words = 0
        self.last_load = -1
        self.due = {}
        self.held = None
        self.exports = {}
        self.reinit_taps = False
        self.reinit_index = 0

    def filter(self, word, coef):
        base = LANES * len(self.words)
        out = []
        for lane in range(LANES):
            n = base + lane
            acc = 0
            for k in range(TAPS):
                if n - k >= 0:
                    acc += coef[k] * self.samples[n - k]
            out.append(clamp((acc + 512) >> 10, SAMPLE_MIN, SAMPLE_MAX))
        return out

    def step(self, i):
        """D(i), the step of output word i, or None when it gives none."""
        if i < 0:
            return None
        word = self.words[i]
        if not word["adapt"] or self.last_load > word["clock"]:
            return None
        bits = [b for d in self.decisions for b in d]
        total = [0] * TAPS
        for lane in range(LANES):
            n = LANES * i + lane
            error = word["y"][lane] - reference(self.working, bits[n - 7:n - 3])
            self.trace.append(error * error)
            sign, exponent = quantize(error)
            if word["defect"] >> lane & 1:
                sign = 0
            for k in range(TAPS):
                x = self.samples[n - k] if n - k >= 0 else 0
                total[k] += sign * (x << exponent)
        mu = self.working.mu
        if mu == 0:
            return total
        return [(s + (1 << (mu - 1))) >> mu for s in total]

    def export(self, out, restart):
        """Error word of the held output word, formed when the next one leaves the filter."""
        i = out["number"]
        word = self.words[i]
        used = word["adapt"] and self.last_load < word["clock"] and not restart
        bits = [b for d in self.decisions for b in d]
        errors = [0] * LANES
        mask = 0
        for lane in range(LANES):
            if used and not word["defect"] >> lane & 1:
                n = LANES * i + lane
                error = word["y"][lane] - reference(self.working, bits[n - 7:n - 3])
                errors[lane] = clamp(error, ERROR_MIN, ERROR_MAX)
                mask |= 1 << lane
        return {"index": (out["index"] - LANES) & INDEX_MASK, "error": errors, "used": mask}

    def clock(self, cycle, stim):
        if not stim["rst_n"]:
            self.reset()
            return {"word": None, "taps": [0] * TAPS, "error": None}

        outputs = {"word": self.due.pop(cycle, None), "taps": list(self.taps),
                   "error": self.exports.pop(cycle, None)}
        if stim["soft_rst"]:
            self.reset()
            return outputs

        if stim["dec_valid"]:
            self.decisions.append([(stim["dec_bits"] >> lane) & 1 for lane in range(LANES)])

        valid = stim["valid"]
        tag = valid and stim["tag"]["active"]
        command = stim["load_active"] or stim["switch_now"]
        freeze = stim["tap_freeze"] or stim["defect_freeze"]
        apply = (valid and self.reinit_taps and not command
                 and signed_distance(stim["index"], self.reinit_index) >= 0)

        # Arriving word, filtered with the taps before this clock's update
        if valid:
            self.samples.extend(stim["samples"])
            if tag:
                coef = [4 * v for v in stim["pending"].init]
            elif apply:
                coef = [4 * v for v in self.working.init]
            else:
                coef = [t >> 4 for t in self.taps]
            y = self.filter(stim, coef)
            adapt = not tag and not command and not apply and self.new_words == ADAPT_START
            self.words.append({"y": y, "adapt": adapt, "defect": stim["defect"], "clock": cycle})
            self.due[cycle + OUT_CLOCKS] = {
                "index": stim["index"],
                "sample": y,
                "defect": stim["defect"],
                "tag": stim["tag"],
                "number": len(self.words) - 1,
            }

        # Error export of the word before the one leaving the filter
        load = command or tag
        if outputs["word"] is not None:
            if self.held is not None:
                self.exports[cycle + 1] = self.export(self.held, load or apply)
            self.held = outputs["word"]

        # Taps
        if load:
            copy = stim["active"] if stim["load_active"] else stim["pending"]
            self.taps = [v << INIT_SHIFT for v in copy.init]
        elif apply:
            self.taps = [v << INIT_SHIFT for v in self.working.init]
        elif valid and not freeze:
            m = len(self.words) - 1
            step = self.step(m - UPDATE_WORDS) or [0] * TAPS
            lk = self.working.leak
            for k in range(TAPS):
                leak = 0
                if lk:
                    leak = ((self.working.init[k] << INIT_SHIFT) - self.taps[k] + (1 << (lk - 1))) >> lk
                self.taps[k] = clamp(self.taps[k] + step[k] + leak, TAP_MIN, TAP_MAX)

        # Working copy and the words of the new copy
        if load:
            self.working = (stim["active"] if stim["load_active"] else stim["pending"]).copy()
        if load or apply:
            self.last_load = cycle
        self.applied += int(apply)
        if command:
            self.new_words = 0
        elif tag or apply:
            self.new_words = 1
        elif valid:
            self.new_words = min(self.new_words + 1, ADAPT_START)

        # Re-init request, pending from the next clock
        request = stim["reinit"]
        if stim["switch_now"]:
            self.reinit_taps = False
            self.reinit_index = 0
        elif request["valid"]:
            self.reinit_taps = (self.reinit_taps and not apply) or bool(request["flags"] & REINIT_FLAGS["taps"])
            self.reinit_index = request["index"]
        elif apply:
            self.reinit_taps = False
        return outputs


class Channel:
    """NRZ bits with minimum run two and a pulse response sampled on the target's phase."""

    def __init__(self, rng):
        self.rng = rng
        self.target = 0
        self.pulse = {0: 200, -1: 100, 1: 100}
        self.noise = 0.0
        self.bits = []
        self.run_left = 0
        self.value = 0

    def next_bit(self):
        if self.run_left == 0:
            self.value ^= 1
            self.run_left = self.rng.randint(2, 7)
        self.run_left -= 1
        return self.value

    def extend(self, count):
        while len(self.bits) < count:
            self.bits.append(self.next_bit())

    def sample(self, n):
        """x[n]: for PR(a,b,a) centred on bit n, for PR(a,b,b,a) on the edge before it."""
        self.extend(n + 8)
        total = 0.0
        for offset, weight in self.pulse.items():
            position = n + offset
            bit = self.bits[position] if position >= 0 else 0
            total += weight * (2 * bit - 1)
        total += self.rng.gauss(0.0, self.noise)
        return clamp(int(round(total)), SAMPLE_MIN, SAMPLE_MAX)


def parse_pulse(text):
    pulse = {}
    for item in text.split(","):
        offset, weight = item.split(":")
        pulse[int(offset)] = float(weight)
    return pulse


def parse_mode(tokens, base):
    mode = base.copy()
    for token in tokens:
        key, value = token.split("=")
        if key == "target":
            mode.target = TARGETS[value]
        elif key == "init":
            mode.init = [int(v) for v in value.split(",")]
            if len(mode.init) != TAPS:
                raise ValueError("init needs eleven values")
        elif key in Mode.FIELDS:
            setattr(mode, key, int(value))
        else:
            raise ValueError(f"unknown mode field {key}")
    return mode


def blank_stim(state):
    return {
        "rst_n": 1,
        "soft_rst": 0,
        "load_active": 0,
        "switch_now": 0,
        "tap_freeze": state["tap_freeze"],
        "defect_freeze": 0,
        "active": state["active"],
        "pending": state["pending"],
        "valid": 0,
        "index": 0,
        "samples": [0] * LANES,
        "defect": 0,
        "tag": {"active": 0, "lane": 0, "mode": 0},
        "dec_valid": 0,
        "dec_index": 0,
        "dec_bits": 0,
        "reinit": {"valid": 0, "flags": 0, "index": 0},
    }


def expand_case(lines, seed):
    """Case lines to one stimulus dict per clock, with the decisions placed as the page states."""
    rng = random.Random(seed)
    state = {
        "active": Mode(),
        "pending": Mode(),
        "modes": {},
        "tap_freeze": 0,
        "bubble_rate": 0.0,
        "defect_rate": 0.0,
        "freeze_rate": 0.0,
        "index": 0,
        "epoch_words": [],
        "expect_gain": None,
        "reinit_used": False,
    }
    channel = Channel(rng)
    clocks = []
    bit_count = [0]

    def new_epoch():
        state["epoch_words"] = []
        state["index"] = state.get("index_start", 0)

    def emit(stim):
        clocks.append(stim)

    def word(stim, tag_lane=None):
        base = bit_count[0]
        bit_count[0] += LANES
        stim["valid"] = 1
        stim["index"] = state["index"]
        stim["samples"] = [channel.sample(base + lane) for lane in range(LANES)]
        stim["defect"] = sum(1 << lane for lane in range(LANES) if rng.random() < state["defect_rate"])
        if tag_lane is not None:
            stim["tag"] = {"active": 1, "lane": tag_lane, "mode": rng.randint(0, 3)}
        state["epoch_words"].append((len(clocks), stim["index"], channel.bits[base:base + LANES]))
        state["index"] = (state["index"] + LANES) & INDEX_MASK
        emit(stim)

    new_epoch()
    for _, op, args in case_steps(lines):
        if op == "mode":
            state["modes"][args[0]] = parse_mode(args[1:], state["modes"].get(args[0], Mode()))
        elif op == "active":
            state["active"] = state["modes"][args[0]]
        elif op == "pending":
            state["pending"] = state["modes"][args[0]]
        elif op == "channel":
            for token in args:
                key, value = token.split("=")
                if key == "pulse":
                    channel.pulse = parse_pulse(value)
                elif key == "noise":
                    channel.noise = float(value)
                else:
                    raise ValueError(f"unknown channel field {key}")
        elif op == "index":
            state["index_start"] = int(args[0], 0)
            state["index"] = state["index_start"]
        elif op == "expect_gain":
            state["expect_gain"] = float(args[0])
        elif op == "bubbles":
            state["bubble_rate"] = float(args[0])
        elif op == "defects":
            state["defect_rate"] = float(args[0])
        elif op == "freeze_rate":
            state["freeze_rate"] = float(args[0])
        elif op == "tap_freeze":
            state["tap_freeze"] = int(args[0])
        elif op == "words":
            for _ in range(int(args[0])):
                while rng.random() < state["bubble_rate"]:
                    emit(blank_stim(state))
                stim = blank_stim(state)
                stim["defect_freeze"] = int(rng.random() < state["freeze_rate"])
                word(stim)
        elif op == "idle":
            for _ in range(int(args[0])):
                emit(blank_stim(state))
        elif op in ("load", "switch_now"):
            stim = blank_stim(state)
            stim["load_active" if op == "load" else "switch_now"] = 1
            if "with_word" in args:
                word(stim, int(args[args.index("with_tag") + 1]) if "with_tag" in args else None)
            else:
                emit(stim)
        elif op == "tag":
            word(blank_stim(state), int(args[0]))
        elif op == "reinit":
            # Request for the next word's index plus an offset, with the flags named
            stim = blank_stim(state)
            flags = sum(REINIT_FLAGS[name] for name in args[1:] if name in REINIT_FLAGS)
            index = (state["index"] + int(args[0])) & INDEX_MASK
            stim["reinit"] = {"valid": 1, "flags": flags, "index": index}
            stim["switch_now"] = int("switch_now" in args)
            stim["load_active"] = int("load" in args)
            state["reinit_used"] = True
            if "with_word" in args:
                word(stim, int(args[args.index("with_tag") + 1]) if "with_tag" in args else None)
            else:
                emit(stim)
        elif op in ("soft_reset", "reset"):
            for _ in range(int(args[0])):
                stim = blank_stim(state)
                if op == "soft_reset":
                    stim["soft_rst"] = 1
                    if rng.random() < 0.5:
                        # A word presented during the soft reset is ignored
                        stim["valid"] = 1
                        stim["samples"] = [rng.randint(SAMPLE_MIN, SAMPLE_MAX) for _ in range(LANES)]
                else:
                    stim["rst_n"] = 0
                emit(stim)
            place_decisions(clocks, state["epoch_words"], len(clocks) - int(args[0]))
            new_epoch()
        else:
            raise ValueError(f"unknown case step {op}")
    place_decisions(clocks, state["epoch_words"], None)
    return clocks, state["expect_gain"], state["reinit_used"]


def place_decisions(clocks, epoch_words, reset_clock):
    """Decision word of word j, 2 clocks after word j + 2 arrived, up to the next reset."""
    for j in range(len(epoch_words) - DECISION_WORDS):
        arrival, index, bits = epoch_words[j]
        due = epoch_words[j + DECISION_WORDS][0] + DECISION_CLOCKS
        if reset_clock is not None and due > reset_clock:
            break
        while due >= len(clocks):
            clocks.append(blank_stim(clocks[-1]))
        clocks[due]["dec_valid"] = 1
        clocks[due]["dec_index"] = index
        clocks[due]["dec_bits"] = sum(b << lane for lane, b in enumerate(bits))


def stim_line(stim):
    fields = [stim["rst_n"], stim["soft_rst"], stim["load_active"], stim["switch_now"],
              stim["tap_freeze"], stim["defect_freeze"]]
    fields += stim["active"].fields() + stim["pending"].fields()
    fields += [stim["valid"], stim["index"]] + [s & 0x3FF for s in stim["samples"]]
    fields += [stim["defect"], tag_field(stim["tag"]), stim["dec_valid"], stim["dec_index"], stim["dec_bits"]]
    request = stim["reinit"]
    fields += [request["valid"], request["flags"], request["index"]]
    return hex_line(fields)


def expect_line(out):
    word = out["word"]
    if word is None:
        fields = [0, 0, 0, 0, 0, 0, 0, 0]
    else:
        fields = [1, word["index"]] + [s & 0x3FF for s in word["sample"]] + [word["defect"], tag_field(word["tag"])]
    fields += [t & 0xFFFF for t in out["taps"]]
    error = out["error"]
    if error is None:
        fields += [0] * (3 + LANES)
    else:
        fields += [1, error["index"]] + [e & 0x7FF for e in error["error"]] + [error["used"]]
    return hex_line(fields)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    with open(args.case) as handle:
        clocks, expect_gain, reinit_used = expand_case(handle.readlines(), args.seed)
    clocks += [blank_stim(clocks[-1]) for _ in range(8)]

    model = Model()
    stim_lines = [stim_line(stim) for stim in clocks]
    local_lines = [expect_line(model.clock(cycle, stim)) for cycle, stim in enumerate(clocks)]

    # Every field, the re-init and the error export included, must agree with the project model
    project_lines = replay(stim_lines)
    if len(project_lines) != len(stim_lines):
        sys.exit("the project model gives a different number of clocks")
    for cycle, (local, project) in enumerate(zip(local_lines, project_lines)):
        if local.split() != project.split():
            sys.exit(f"clock {cycle}: the project model gives {project}, the local one {local}")
    print("replayed every field through the project model"
          + (f", {model.applied} re-inits applied" if reinit_used else ""))
    write_vectors(args.out, stim_lines, local_lines)
    print(f"{len(clocks)} clocks")

    # A convergence case must actually converge, or it checks little
    if expect_gain is not None:
        span = len(model.trace) // 5
        if span == 0:
            sys.exit("no errors were formed")
        first = sum(model.trace[:span]) / span
        last = sum(model.trace[-span:]) / span
        print(f"mean squared error {first:.1f} over the first fifth, {last:.1f} over the last")
        if first < expect_gain * last:
            sys.exit(f"the equalizer did not converge by a factor of {expect_gain}")


if __name__ == "__main__":
    sys.exit(main())
