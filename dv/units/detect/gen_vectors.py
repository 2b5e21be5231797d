#!/usr/bin/env python3
"""Stimulus and expected files for the sw_detect testbench, from an independent model of the detector."""

import argparse
import random
import sys
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))

from sw_model.detect import Detect  # noqa: E402
from sw_model.words import BitWord, SwitchTag  # noqa: E402
from unit_vectors import case_steps, control_fields, sample_hex, tag_field, write_vectors  # noqa: E402

LANES = 4
SAMPLE_MIN = -512
SAMPLE_MAX = 511
DELAY_WORDS = 12
DELAY_CLOCKS = 4
DECISION_CLOCKS = 2
LOCK_TRACK = 2
TARGETS = {"aba": 0, "abba": 1}


def slice_sign(x):
    return 1 if x >= 0 else 0


def clamp(x):
    return max(SAMPLE_MIN, min(SAMPLE_MAX, x))


class Mode:
    def __init__(self, target=0, d=1, enable=0):
        self.target = target
        self.d = d
        self.enable = enable

    def copy(self):
        return Mode(self.target, self.d, self.enable)

    def rll_field(self):
        return 1 if self.d == 2 else 0


class Stream:
    """Bit stream since the last reset, with the corrector walked in index order."""

    def __init__(self):
        self.y = []
        self.mode = []
        self.fresh = []
        self.raw = {}
        self.fa = {}
        self.out = []
        self.flipped = []
        self.walked = 0
        self.value = 0
        self.length = 0
        self.prev = 0

    def value_of(self, n):
        if self.mode[n].target == 1:
            return self.midpoint(n)
        return self.y[n]

    def midpoint(self, n):
        return (self.y[n] + self.y[n + 1]) >> 1

    def raw_bit(self, n):
        if n not in self.raw:
            self.raw[n] = slice_sign(self.value_of(n))
        return self.raw[n]

    def pair_flip(self, n):
        # fa[n] for the pair (n, n+1)
        if n < 0:
            return 0
        if n in self.fa:
            return self.fa[n]
        later = self.mode[n + 1]
        qualifies = False
        if later.enable and not self.fresh[n + 1]:
            if self.raw_bit(n) == self.raw_bit(n + 1):
                crossing = self.y[n + 1] if later.target == 1 else self.midpoint(n)
                qualifies = slice_sign(crossing) != self.raw_bit(n)
        self.fa[n] = 1 if (qualifies and not self.pair_flip(n - 1)) else 0
        return self.fa[n]

    def magnitude(self, n):
        return abs(self.value_of(n))

    def walk(self, n):
        flipped_a = self.pair_flip(n - 1) or self.pair_flip(n)
        x = self.raw_bit(n) ^ self.pair_flip(n - 1) ^ self.pair_flip(n)
        self.out.append(x)
        self.flipped.append(bool(flipped_a))
        mode = self.mode[n]
        if self.fresh[n]:
            self.value, self.length, self.prev = x, 1, 0
            return
        if x == self.value:
            self.length = min(self.length + 1, 7)
            return
        joined = False
        if mode.enable:
            while self.length < mode.d + 1:
                left = n - self.length - 1
                left_ok = self.prev >= mode.d + 2 and not self.flipped[left]
                right_ok = not self.flipped[n]
                if left_ok and (not right_ok or self.magnitude(left) < self.magnitude(n)):
                    self.out[left] = self.value
                    self.flipped[left] = True
                    self.prev -= 1
                    self.length += 1
                elif right_ok:
                    self.out[n] = self.value
                    self.flipped[n] = True
                    self.length += 1
                    joined = True
                    break
                else:
                    break
        if not joined:
            self.prev = self.length
            self.value = self.out[n]
            self.length = 1

    def add_word(self, samples, modes, fresh):
        self.y.extend(samples)
        self.mode.extend(modes)
        self.fresh.extend(fresh)
        # step n needs the sample two bits ahead
        while self.walked + 2 < len(self.y):
            self.walk(self.walked)
            self.walked += 1


def project_cfg(mode):
    return SimpleNamespace(detect=SimpleNamespace(target=mode.target, rll=mode.rll_field(), rll_enable=mode.enable))


class Model:
    """Clock-level wrapper. Decisions come from the project model and are checked
    against the local Stream, so a disagreement between the two stops generation."""

    def __init__(self):
        self.working = Mode()
        self.reset_state()

    def reset_state(self):
        self.working = Mode()
        self.crossing_target = 0
        self.first = True
        self.stream = Stream()
        self.project = Detect()
        self.words = []
        self.decision_due = {}
        self.delay_entries = []
        self.detect_due = {}

    def clock(self, cycle, stim):
        """Outputs seen during this cycle, then the state update at its end."""
        if not stim["rst_n"]:
            self.reset_state()
            return empty_outputs()

        outputs = empty_outputs()
        self.project.set_pending(project_cfg(stim["pending"]))
        if stim["load_active"]:
            self.project.load(cycle, project_cfg(stim["active"]))
        elif stim["switch_now"]:
            self.project.load(cycle, project_cfg(stim["pending"]))
        if stim["load_active"]:
            self.crossing_target = stim["active"].target
        elif stim["switch_now"]:
            self.crossing_target = stim["pending"].target
        if cycle in self.decision_due:
            outputs["decision"] = self.crossings(cycle, stim, self.decision_due.pop(cycle))
        if cycle in self.detect_due:
            outputs["detect"] = self.detect_due.pop(cycle)

        decision = outputs["decision"]
        if decision is not None:
            outputs["corrections"] = sum(decision["corrected"])

        if stim["soft_rst"]:
            self.reset_state()
            return outputs

        # Framer word enters the delay line
        if decision is not None:
            not_track = stim["lock"] != LOCK_TRACK
            entry = {
                "index": decision["index"],
                "bits": decision["bits"],
                "erase": [d or not_track for d in decision["defect"]],
                "tag": decision["tag"],
            }
            self.delay_entries.append(entry)
            if len(self.delay_entries) > DELAY_WORDS:
                self.detect_due[cycle + DELAY_CLOCKS] = self.delay_entries[-DELAY_WORDS - 1]

        # Arriving bit word
        if stim["valid"]:
            tag = stim["tag"]
            modes = []
            fresh = []
            for lane in range(LANES):
                after = tag["active"] and lane >= tag["lane"]
                modes.append(stim["pending"].copy() if after else self.working.copy())
                fresh.append((tag["active"] and lane == tag["lane"]) or (lane == 0 and self.first))
            self.first = False
            samples = [clamp(s - stim["baseline"]) for s in stim["samples"]]
            self.words.append({
                "index": stim["index"],
                "defect": stim["defect"],
                "tag": tag,
            })
            self.stream.add_word(samples, modes, fresh)
            bit_word = BitWord(
                valid=1,
                index=stim["index"],
                sample=tuple(stim["samples"]),
                defect=mask(stim["defect"]),
                tag=SwitchTag(active=tag["active"], lane=tag["lane"], mode=tag["mode"]),
            )
            project_out = self.project.push(cycle, bit_word, stim["baseline"])
            k = len(self.words) - 3
            if k >= 0:
                local = self.decision_word(k)
                if len(project_out) != 1 or project_out[0][0] != cycle + DECISION_CLOCKS:
                    sys.exit(f"clock {cycle}: the project model gives no decision for word {k}")
                self.decision_due[cycle + DECISION_CLOCKS] = agree(cycle, local, project_out[0][1])
            elif project_out:
                sys.exit(f"clock {cycle}: the project model gives an early decision")

        # Working copy
        if stim["load_active"]:
            self.working = stim["active"].copy()
        elif stim["switch_now"]:
            self.working = stim["pending"].copy()
        elif stim["valid"] and stim["tag"]["active"]:
            self.working = stim["pending"].copy()
        return outputs

    def crossings(self, cycle, stim, decision):
        """The crossing of each lane in the clock in which the word leaves: the sample on
        PR(a,b,b,a) and the mid-point before the bit on PR(a,b,a), on the target of the
        entry the word belongs to."""
        if decision["tag"]["active"] and not (stim["load_active"] or stim["switch_now"]):
            self.crossing_target = stim["pending"].target
        local = decision["sample"] if self.crossing_target == 1 else decision["midpoint_before"]
        project = self.project.crossings(cycle, decision["project"])
        if tuple(local) != tuple(project.crossing):
            sys.exit(f"clock {cycle}: crossing is {project.crossing} in the project model and "
                     f"{tuple(local)} locally")
        return {**decision, "crossing": list(project.crossing)}

    def decision_word(self, k):
        s = self.stream
        bits = range(LANES * k, LANES * k + LANES)
        word = self.words[k]
        raw = [s.raw_bit(n) for n in bits]
        out = [s.out[n] for n in bits]
        return {
            "index": word["index"],
            "sample": [s.y[n] for n in bits],
            "midpoint_before": [s.midpoint(n - 1) if n > 0 else 0 for n in bits],
            "raw": raw,
            "bits": out,
            "corrected": [r ^ b for r, b in zip(raw, out)],
            "defect": word["defect"],
            "tag": word["tag"],
        }


def agree(cycle, local, project):
    """The project model's decision, after checking it against the local one."""
    pairs = {
        "index": (local["index"], project.index),
        "sample": (tuple(local["sample"]), tuple(project.sample)),
        "crossing": (tuple(local["midpoint_before"]), tuple(project.crossing)),
        "raw": (mask(local["raw"]), project.raw),
        "bits": (mask(local["bits"]), project.bits),
        "corrected": (mask(local["corrected"]), project.corrected),
        "defect": (mask(local["defect"]), project.defect),
    }
    for name, (mine, theirs) in pairs.items():
        if mine != theirs:
            sys.exit(f"clock {cycle}: {name} is {theirs} in the project model and {mine} locally")
    return {
        "index": project.index,
        "sample": list(project.sample),
        "midpoint_before": list(local["midpoint_before"]),
        "project": project,
        "raw": [(project.raw >> lane) & 1 for lane in range(LANES)],
        "bits": [(project.bits >> lane) & 1 for lane in range(LANES)],
        "corrected": [(project.corrected >> lane) & 1 for lane in range(LANES)],
        "defect": [(project.defect >> lane) & 1 for lane in range(LANES)],
        "tag": local["tag"],
    }


def empty_outputs():
    return {"decision": None, "detect": None, "corrections": 0}


def mask(bits):
    return sum(int(b) << lane for lane, b in enumerate(bits))


def mode_field(mode):
    return (mode.enable << 2) | (mode.rll_field() << 1) | mode.target


# Case files
def parse_mode(tokens, base):
    mode = base.copy()
    for token in tokens:
        key, value = token.split("=")
        if key == "target":
            mode.target = TARGETS[value]
        elif key == "d":
            mode.d = int(value)
        elif key == "enable":
            mode.enable = int(value)
        else:
            raise ValueError(f"unknown mode field {key}")
    return mode


def expand_case(lines, seed):
    rng = random.Random(seed)
    state = {
        "index": 0,
        "active": Mode(),
        "pending": Mode(),
        "lock": LOCK_TRACK,
        "baseline": 0,
        "bubble_rate": 0.0,
        "tag_next": None,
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
            "samples": [0] * LANES,
            "defect": [0] * LANES,
            "tag": {"active": 0, "lane": 0, "mode": 0},
            "baseline": state["baseline"],
            "lock": state["lock"],
            "active": state["active"].copy(),
            "pending": state["pending"].copy(),
        }

    def bubbles():
        while state["bubble_rate"] and rng.random() < state["bubble_rate"]:
            stim = base_stim()
            stim["samples"] = [rng.randint(SAMPLE_MIN, SAMPLE_MAX) for _ in range(LANES)]
            clocks.append(stim)

    def word(samples, defect=None, tag=None):
        bubbles()
        stim = base_stim()
        stim["valid"] = 1
        stim["index"] = state["index"]
        stim["samples"] = samples
        if defect is not None:
            stim["defect"] = defect
        if tag is None and state["tag_next"] is not None:
            tag = {"active": 1, "lane": state["tag_next"], "mode": 1}
            state["tag_next"] = None
        if tag is not None:
            stim["tag"] = tag
        clocks.append(stim)
        state["index"] = (state["index"] + LANES) & 0xFFFF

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
        elif op == "tag_next":
            state["tag_next"] = int(args[0])
        elif op == "lock":
            state["lock"] = int(args[0])
        elif op == "baseline":
            state["baseline"] = int(args[0])
        elif op == "bubbles":
            state["bubble_rate"] = float(args[0])
        elif op == "idle":
            for _ in range(int(args[0])):
                clocks.append(base_stim())
        elif op == "word":
            samples = [int(v) for v in args[:LANES]]
            defect = None
            tag = None
            for extra in args[LANES:]:
                key, value = extra.split("=")
                if key == "defect":
                    defect = [(int(value, 2) >> lane) & 1 for lane in range(LANES)]
                elif key == "tag":
                    tag = {"active": 1, "lane": int(value), "mode": 1}
            word(samples, defect, tag)
        elif op == "random":
            count, amplitude = int(args[0]), int(args[1])
            for _ in range(count):
                word(random_word(rng, amplitude))
        elif op == "runs":
            count, amplitude, shortest = int(args[0]), int(args[1]), int(args[2])
            for samples in run_words(rng, count, amplitude, shortest):
                word(samples)
        elif op == "soft_reset" or op == "reset":
            for _ in range(int(args[0])):
                stim = base_stim()
                if op == "soft_reset":
                    stim["soft_rst"] = 1
                else:
                    stim["rst_n"] = 0
                stim["valid"] = 1
                stim["samples"] = random_word(rng, 200)
                clocks.append(stim)
            state["index"] = 0
        else:
            raise ValueError(f"line {number}: unknown command {op}")
    return clocks


def random_word(rng, amplitude):
    return [rng.randint(-amplitude, amplitude) for _ in range(LANES)]


def run_words(rng, count, amplitude, shortest):
    """Noisy run-length limited levels, with some runs cut to one or two bits."""
    samples = []
    level = 1
    while len(samples) < count * LANES:
        length = rng.choice([1, 1, 2] + list(range(shortest, shortest + 6)))
        for _ in range(length):
            samples.append(clamp(level * rng.randint(amplitude // 4, amplitude) + rng.randint(-amplitude // 3, amplitude // 3)))
        level = -level
    samples = samples[: count * LANES]
    return [samples[i : i + LANES] for i in range(0, len(samples), LANES)]


def write_files(clocks, out_dir):
    model = Model()
    stim_lines = []
    expect_lines = []
    for cycle, stim in enumerate(clocks):
        outputs = model.clock(cycle, stim)
        stim_lines.append(
            " ".join(
                [
                    *control_fields(stim),
                    f"{mode_field(stim['active']):x}",
                    f"{mode_field(stim['pending']):x}",
                    f"{stim['valid']:x}",
                    f"{stim['index']:04x}",
                    *[sample_hex(s) for s in stim["samples"]],
                    f"{mask(stim['defect']):x}",
                    f"{tag_field(stim['tag']):02x}",
                    sample_hex(stim["baseline"]),
                    f"{stim['lock']:x}",
                ]
            )
        )
        decision = outputs["decision"]
        detect = outputs["detect"]
        fields = []
        if decision is None:
            fields += ["0", "0000"] + ["000"] * 8 + ["0"] * 4 + ["00"]
        else:
            fields += ["1", f"{decision['index']:04x}"]
            fields += [sample_hex(s) for s in decision["sample"]]
            fields += [sample_hex(m) for m in decision["crossing"]]
            fields += [f"{mask(decision[k]):x}" for k in ("raw", "bits", "corrected", "defect")]
            fields += [f"{tag_field(decision['tag']):02x}"]
        if detect is None:
            fields += ["0", "0000", "0", "0", "00"]
        else:
            fields += ["1", f"{detect['index']:04x}", f"{mask(detect['bits']):x}", f"{mask(detect['erase']):x}", f"{tag_field(detect['tag']):02x}"]
        fields.append(f"{outputs['corrections']:x}")
        expect_lines.append(" ".join(fields))
    write_vectors(out_dir, stim_lines, expect_lines)
    return len(clocks)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", type=Path)
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    clocks = expand_case(args.case.read_text().splitlines(), args.seed)
    count = write_files(clocks, args.out_dir)
    print(f"{args.case.name}: {count} clocks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
