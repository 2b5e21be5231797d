#!/usr/bin/env python3
"""Stimulus and expected files for the sw_viterbi and sw_detect_select testbench.

The expected streams come from the bit-true model (dv/model/sw_model/viterbi.py). The
generator also holds its own reference written from the Viterbi unit page, with exact
integer path metrics, and stops when the two disagree on any column of any line,
level re-init requests included.
"""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))

from sw_model import viterbi as project_model  # noqa: E402
from unit_vectors import case_steps, hex_line, write_vectors  # noqa: E402

LANES = 4
STATES = ((0, 0, 0), (0, 0, 1), (0, 1, 1), (1, 1, 1), (1, 1, 0), (1, 0, 0))
BRANCHES = ((0, 0, 0, 0), (0, 0, 0, 1), (0, 0, 1, 1), (0, 1, 1, 1), (1, 1, 1, 1),
            (1, 1, 1, 0), (1, 1, 0, 0), (1, 0, 0, 0), (1, 0, 0, 1), (0, 1, 1, 0))
BRANCH_OF = {pattern: number for number, pattern in enumerate(BRANCHES)}
LEVEL_MIN = -512
LEVEL_MAX = 511
MAG_MAX = 511
MARGIN_MAX = 4095
SURVIVOR_WORDS = 12
META_WORDS = 15
SAMPLE_LINE_WORDS = 15
SAMPLE_MIN = -512
SAMPLE_MAX = 511
SPREAD_MAX = 5 * ((MAG_MAX * MAG_MAX) >> 6)
EXPECT_FIELDS = 23
INDEX_MASK = 0xFFFF


# Switch tag as packed in switch_tag_t: active, lane, mode
TAG_ACTIVE = 1 << 4
TAG_LANE_SHIFT = 2


def tag_active(tag):
    return bool(tag & TAG_ACTIVE)


def tag_lane(tag):
    return (tag >> TAG_LANE_SHIFT) & 3


def clamp(value, low, high):
    return max(low, min(high, value))


def index_before(index, limit):
    """sd(index, limit) < 0 on the 16-bit index circle."""
    return bool(((index - limit) & INDEX_MASK) & 0x8000)


def initial_levels(target, a, b):
    """Level table of a mode load, from the branch table of the unit page."""
    levels = []
    for pattern in BRANCHES:
        s = [2 * bit - 1 for bit in pattern]
        if target == 1:
            value = a * s[0] + b * s[1] + b * s[2] + a * s[3]
        else:
            value = a * s[1] + b * s[2] + a * s[3]
        levels.append(clamp(value, LEVEL_MIN, LEVEL_MAX))
    return levels


def branch_metric(sample, level):
    magnitude = min(abs(sample - level), MAG_MAX)
    return (magnitude * magnitude) >> 6


def merged_paths():
    """Four-step paths of the merged trellis: {(from, to): [(free_bit, branches)]}."""
    paths = {}
    for i, start in enumerate(STATES):
        for j, end in enumerate(STATES):
            for free_bit in (0, 1):
                bits = start + (free_bit,) + end
                branches = [BRANCH_OF.get(bits[step:step + 4]) for step in range(4)]
                if None not in branches:
                    paths.setdefault((i, j), []).append((free_bit, branches))
    return paths


PATHS = merged_paths()


class Mode:
    def __init__(self, target=0, a=0, b=0, threshold=0, detector=0):
        self.target = target
        self.a = a
        self.b = b
        self.threshold = threshold
        self.detector = detector

    def copy(self):
        return Mode(self.target, self.a, self.b, self.threshold, self.detector)


class Viterbi:
    """Clock-level reference of sw_viterbi and sw_detect_select from the unit page."""

    def __init__(self):
        self.applied = 0
        self.reset()

    def reset(self):
        self.levels = [0] * 10
        self.home = [0] * 10
        self.acc = [0] * 10
        self.threshold = 0
        self.request = False
        self.request_index = 0
        self.known = False
        self.next_index = 0
        self.due = False
        self.metric = [0] * 6
        self.survivor = [self.reset_survivor(state) for state in range(6)]
        self.waiting = False
        self.second = False
        self.switch_lane = 0
        self.words = 0
        self.meta = {}
        self.decided = {}
        self.margin = {}
        self.samples = {}
        self.ok = {}
        self.captured = []
        self.pending_sum = None
        self.detect_at = {}
        self.margin_at = {}
        self.select_working = 0

    @staticmethod
    def reset_survivor(state):
        bits = STATES[state]
        fill = bits[0]
        flat = [fill] * (SURVIVOR_WORDS * LANES - 3) + list(bits)
        return [flat[word * LANES:(word + 1) * LANES] for word in range(SURVIVOR_WORDS)]

    def best_state(self):
        return min(range(6), key=lambda state: (self.metric[state], state))

    def acs(self, metrics):
        """One merged step; metrics[step][branch]. Returns the margin at the best state."""
        new_metric = [0] * 6
        new_survivor = [None] * 6
        runner = [0] * 6
        gap = [0] * 6
        for j in range(6):
            candidates = []
            for i in range(6):
                if (i, j) not in PATHS:
                    continue
                sums = [(sum(metrics[step][branches[step]] for step in range(4)), free_bit)
                        for free_bit, branches in PATHS[(i, j)]]
                best_sum, free_bit = min(sums, key=lambda item: (item[0], item[1]))
                pair_gap = MARGIN_MAX
                if len(sums) == 2:
                    pair_gap = min(abs(sums[0][0] - sums[1][0]), MARGIN_MAX)
                candidates.append((self.metric[i] + best_sum, i, free_bit, pair_gap))
            candidates.sort(key=lambda item: (item[0], item[1]))
            value, i, free_bit, pair_gap = candidates[0]
            new_metric[j] = value
            runner[j] = candidates[1][0]
            gap[j] = pair_gap
            new_survivor[j] = self.survivor[i][1:] + [[free_bit] + list(STATES[j])]
        self.metric = new_metric
        self.survivor = new_survivor
        low = min(self.metric)
        assert max(self.metric) - low <= SPREAD_MAX, "spread bound broken"
        best = self.best_state()
        return min(min(runner[best] - self.metric[best], MARGIN_MAX), gap[best])

    def oldest_word(self):
        return self.survivor[self.best_state()][0]

    def clock(self, line, inputs):
        """Outputs seen in this clock, then the state change at its end."""
        if not inputs["rst_n"]:
            self.reset()
            return self.outputs(line, inputs, in_reset=True)
        out = self.outputs(line, inputs)

        # Detector select working copy
        thr = inputs["thr"]
        if inputs["soft"]:
            self.select_working = 0
        elif inputs["load_active"]:
            self.select_working = inputs["active"].detector
        elif inputs["switch_now"]:
            self.select_working = inputs["pending"].detector
        elif thr["valid"] and tag_active(thr["tag"]):
            self.select_working = inputs["pending"].detector

        if inputs["soft"]:
            working = self.select_working
            self.reset()
            self.select_working = working
            return out

        command = inputs["load_active"] or inputs["switch_now"]
        advance = inputs["valid"]
        switch_word = advance and self.waiting and not self.second
        reload = command or switch_word
        due = self.due
        reinit_word = advance and due and not reload

        if advance:
            self.word(line, inputs, command, switch_word, due)

        if reload or reinit_word:
            if reload:
                entry = inputs["active"] if inputs["load_active"] else inputs["pending"]
                self.levels = initial_levels(entry.target, entry.a, entry.b)
                self.home = list(self.levels)
                self.threshold = entry.threshold
            else:
                self.levels = list(self.home)
            self.acc = [0] * 10
            self.pending_sum = None
            newest = self.words - 1 if advance else None
            for word in self.ok:
                if word != newest:
                    self.ok[word] = [0] * LANES
        if command:
            self.waiting = False
            self.second = False

        # Re-init request, taken at the end of the clock after this clock's word
        request = inputs["reinit"]
        applied = advance and due
        self.applied += int(applied)
        self.request = (self.request and not applied) or (request["valid"] and request["levels"])
        if request["valid"]:
            self.request_index = request["index"]
        self.known = self.known or advance
        if advance:
            self.next_index = (inputs["index"] + LANES) & INDEX_MASK
        self.due = self.request and self.known and not index_before(self.next_index,
                                                                   self.request_index)
        if inputs["switch_now"]:
            self.request = False
            self.due = False
        return out

    def word(self, line, inputs, command, switch_word, due):
        m = self.words
        self.words += 1
        tag = inputs["tag"]

        # Branch metrics and the lanes that meet the new table
        pending = inputs["pending"]
        new_table = initial_levels(pending.target, pending.a, pending.b)
        metrics = []
        ok = []
        for lane in range(LANES):
            after = switch_word and lane >= self.switch_lane
            table = new_table if after else self.home if due else self.levels
            metrics.append([branch_metric(inputs["sample"][lane], level) for level in table])
            ok.append(int(not command and (not switch_word or after)))
        self.samples[m] = list(inputs["sample"])
        self.ok[m] = ok
        self.meta[m] = (inputs["index"], inputs["defect"], tag)
        self.margin[m] = self.acs(metrics)
        if m >= 12:
            self.decided[m - 12] = self.oldest_word()

        # Adaptation: the sums of word m - 15 from the table before this clock's update
        due = self.pending_sum
        self.pending_sum = None
        word = m - 15
        if len(self.captured) >= 2 and word in self.samples:
            bits = self.captured[-2] + self.captured[-1]
            sums = {}
            for lane in range(LANES):
                if not self.ok[word][lane]:
                    continue
                branch = BRANCH_OF.get(tuple(bits[lane + 1:lane + 5]))
                if branch is None:
                    continue
                error = self.samples[word][lane] - self.levels[branch]
                sums[branch] = sums.get(branch, 0) + error
            self.pending_sum = sums or None
        # The update of word m - 16, after the sums of word m - 15 saw the old table
        if due is not None:
            freeze = inputs["freeze_levels"] or inputs["defect_freeze"]
            limit = 16 * self.threshold
            for branch, total in due.items():
                if freeze or self.threshold == 0:
                    continue
                s = self.acc[branch] + total
                if s >= limit:
                    self.acc[branch] = 0
                    self.levels[branch] = min(self.levels[branch] + 1, LEVEL_MAX)
                elif s <= -limit:
                    self.acc[branch] = 0
                    self.levels[branch] = max(self.levels[branch] - 1, LEVEL_MIN)
                else:
                    self.acc[branch] = s
        if m - 15 >= 0:
            self.captured = (self.captured + [self.decided[m - 15]])[-2:]
        self.samples.pop(m - SAMPLE_LINE_WORDS, None)
        self.ok.pop(m - SAMPLE_LINE_WORDS, None)

        # Outputs this advance releases
        if m - 14 >= 0:
            index, defect, word_tag = self.meta.pop(m - 14)
            self.detect_at[line + 2] = (index, self.decided[m - 14], defect, word_tag)
        if m - 2 >= 0:
            self.margin_at[line + 3] = self.margin.pop(m - 2)

        # Switch bookkeeping
        if tag_active(tag):
            lane = tag_lane(tag)
            self.waiting = True
            self.second = lane == 3
            self.switch_lane = (lane + 1) & 3
        elif self.second:
            self.second = False
        else:
            self.waiting = False

    def outputs(self, line, inputs, in_reset=False):
        detect = None if in_reset else self.detect_at.pop(line, None)
        margin = None if in_reset else self.margin_at.pop(line, None)
        for table in (self.detect_at, self.margin_at):
            for old in [key for key in table if key <= line]:
                del table[old]
        levels = list(self.levels)
        thr = inputs["thr"]
        if thr["valid"]:
            vit_bits = sum(bit << lane for lane, bit in enumerate(detect[1])) if detect else 0
            bits = 0
            for lane in range(LANES):
                after = tag_active(thr["tag"]) and lane >= tag_lane(thr["tag"])
                detector = inputs["pending"].detector if after else self.select_working
                source = vit_bits if detector else thr["bits"]
                bits |= source & (1 << lane)
            select = (thr["index"], bits, thr["erase"], thr["tag"], (thr["bits"] ^ vit_bits) & 0xF)
        else:
            select = None
        return detect, margin, levels, select


class Channel:
    """Equalized samples with the equalizer's five-bit cursor."""

    def __init__(self, rng):
        self.rng = rng
        self.bits = []
        self.target = 0
        self.a = 100
        self.b = 200
        self.asym = 0.0
        self.noise = 0.0
        self.switch = None
        self.next_index = 0
        self.level = rng.randint(0, 1)

    def shape(self, n, target, a, b):
        def s(k):
            return 2 * self.bits[k] - 1 if 0 <= k < len(self.bits) else -1

        if target == 1:
            return a * (s(n - 7) + s(n - 4)) + b * (s(n - 6) + s(n - 5))
        return a * (s(n - 6) + s(n - 4)) + b * s(n - 5)

    def sample(self, n):
        target, a, b = self.target, self.a, self.b
        if self.switch is not None and n - 5 >= self.switch[0]:
            target, a, b = self.switch[1:]
        value = self.shape(n, target, a, b)
        value *= (1 + self.asym) if value > 0 else (1 - self.asym)
        value += self.rng.gauss(0.0, self.noise) if self.noise else 0.0
        return clamp(int(round(value)), SAMPLE_MIN, SAMPLE_MAX)

    def word(self, d):
        index = self.next_index
        # Whole runs of d + 1 to d + 7 bits, so the stream keeps its constraint
        while len(self.bits) < index + 8:
            self.bits.extend([self.level] * self.rng.randint(d + 1, d + 7))
            self.level ^= 1
        samples = [self.sample(index + lane) for lane in range(LANES)]
        self.next_index += LANES
        return index & 0xFFFF, samples


def parse_mode(fields):
    mode = Mode()
    for item in fields:
        key, value = item.split("=")
        value = {"aba": 0, "abba": 1}.get(value, value)
        setattr(mode, {"a": "a", "b": "b", "target": "target", "threshold": "threshold",
                       "detector": "detector"}[key], int(value))
    return mode


def generate(case_path, seed):
    rng = random.Random(seed)
    model = Viterbi()
    channel = Channel(rng)
    state = {"rst_n": 1, "active": Mode(), "pending": Mode(), "freeze_levels": 0,
             "defect_freeze": 0}
    stim = []
    expect = []
    stats = {"words": 0, "errors": 0, "checked": 0, "requests": 0}
    sent = {}
    pending_tag = [None]

    def emit(valid=0, index=0, samples=(0, 0, 0, 0), defect=0, tag=0, soft=0, load_active=0,
             switch_now=0, rst_n=None, reinit=None):
        line = len(stim)
        request = reinit or {"valid": 0, "levels": 0, "baseline": 0, "index": 0}
        inputs = {
            "rst_n": state["rst_n"] if rst_n is None else rst_n,
            "soft": soft,
            "load_active": load_active,
            "switch_now": switch_now,
            "active": state["active"].copy(),
            "pending": state["pending"].copy(),
            "freeze_levels": state["freeze_levels"],
            "defect_freeze": state["defect_freeze"],
            "valid": valid,
            "index": index,
            "sample": list(samples),
            "defect": defect,
            "tag": tag,
            "reinit": request,
        }
        # Threshold copy in step with the Viterbi word, with a few flipped bits
        due = model.detect_at.get(line) if inputs["rst_n"] else None
        thr = {"valid": 0, "index": 0, "bits": 0, "erase": 0, "tag": 0}
        if due is not None:
            index_due, bits_due, _, tag_due = due
            true_bits = sum(bit << lane for lane, bit in enumerate(bits_due))
            thr = {"valid": 1, "index": index_due, "bits": true_bits ^ (rng.random() < 0.2) * rng.randint(1, 15),
                   "erase": rng.randint(0, 15) if rng.random() < 0.1 else 0, "tag": tag_due}
        inputs["thr"] = thr
        detect, margin, levels, select = model.clock(line, inputs)
        act, pend = inputs["active"], inputs["pending"]
        stim.append([inputs["rst_n"], soft, load_active, switch_now, act.target, act.a, act.b,
                     act.threshold, act.detector, pend.target, pend.a, pend.b, pend.threshold,
                     pend.detector, inputs["freeze_levels"], inputs["defect_freeze"], valid,
                     index, *[value & 0x3FF for value in samples], defect, tag, thr["valid"],
                     thr["index"], thr["bits"], thr["erase"], thr["tag"], request["valid"],
                     request["levels"], request["baseline"], request["index"]])
        row = []
        if detect:
            index_out, bits_out, defect_out, tag_out = detect
            packed = sum(bit << lane for lane, bit in enumerate(bits_out))
            row += [1, index_out, packed, defect_out, tag_out]
            if index_out in sent:
                for lane in range(LANES):
                    stats["checked"] += 1
                    if bits_out[lane] != sent[index_out][lane]:
                        stats["errors"] += 1
                        stats.setdefault("where", []).append(index_out + lane)
        else:
            row += [0, 0, 0, 0, 0]
        row += [1, margin] if margin is not None else [0, 0]
        row += [level & 0x3FF for level in levels]
        if select:
            row += [1, *select]
        else:
            row += [0, 0, 0, 0, 0, 0]
        if request["valid"]:
            stats["requests"] += 1
        expect.append(row)

    def random_request(base):
        return {"valid": 1, "levels": int(rng.random() < 0.7), "baseline": rng.randint(0, 1),
                "index": (base + rng.randint(-16, 96)) & INDEX_MASK}

    def send_word(samples_index, samples, bubbles, tag=0, reinit_rate=0.0):
        while rng.random() < bubbles:
            emit(reinit=random_request(samples_index) if reinit_rate and rng.random() < reinit_rate
                 else None)
        emit(valid=1, index=samples_index, samples=samples, tag=tag,
             defect=rng.randint(0, 15) if rng.random() < 0.05 else 0,
             reinit=random_request(samples_index) if reinit_rate and rng.random() < reinit_rate
             else None)
        stats["words"] += 1

    for _, command, args in case_steps(Path(case_path).read_text().splitlines()):
        options = dict(item.split("=") for item in args if "=" in item)
        if command == "active":
            state["active"] = parse_mode(args)
        elif command == "pending":
            state["pending"] = parse_mode(args)
        elif command == "reset":
            for _ in range(int(args[0]) if args else 2):
                emit(rst_n=0)
            state["rst_n"] = 1
        elif command == "soft":
            for _ in range(int(args[0]) if args else 2):
                emit(soft=1)
        elif command == "load":
            emit(load_active=1)
        elif command == "switch_now":
            emit(switch_now=1, reinit=random_request(channel.next_index) if "reinit" in args else None)
        elif command == "reinit":
            request = {"valid": 1, "levels": int(options.get("levels", 1)),
                       "baseline": int(options.get("baseline", 0)),
                       "index": (channel.next_index + int(options.get("ahead", 0))) & INDEX_MASK}
            emit(reinit=request, soft=int(options.get("soft", 0)))
        elif command == "freeze":
            state["freeze_levels"] = int(options.get("levels", state["freeze_levels"]))
            state["defect_freeze"] = int(options.get("defect", state["defect_freeze"]))
        elif command == "idle":
            for _ in range(int(args[0])):
                emit()
        elif command == "channel":
            channel.target = {"aba": 0, "abba": 1}[options.get("target", "aba")]
            channel.a = float(options.get("a", channel.a))
            channel.b = float(options.get("b", channel.b))
            channel.asym = float(options.get("asym", channel.asym))
            channel.noise = float(options.get("noise", channel.noise))
        elif command == "tag":
            pending_tag[0] = int(options["lane"])
            new = options.get("target", "aba")
            channel_switch = ({"aba": 0, "abba": 1}[new], float(options.get("a", channel.a)),
                              float(options.get("b", channel.b)))
            pending_tag.append(channel_switch)
        elif command == "stream":
            count = int(options["words"])
            d = int(options.get("d", 1))
            bubbles = float(options.get("bubbles", 0.0))
            pinned = options.get("pinned")
            reinit_rate = float(options.get("reinit", 0.0))
            for _ in range(count):
                index, samples = channel.word(d)
                if pinned is not None:
                    samples = [int(pinned)] * LANES
                tag = 0
                if pending_tag[0] is not None:
                    lane = pending_tag[0]
                    tag = TAG_ACTIVE | (lane << TAG_LANE_SHIFT) | 1
                    channel.switch = (index + lane,) + pending_tag[1]
                    pending_tag[:] = [None]
                sent[index] = channel.bits[index:index + LANES]
                send_word(index, samples, bubbles, tag, reinit_rate)
                if channel.switch is not None and channel.next_index - 5 > channel.switch[0] + 8:
                    channel.target, channel.a, channel.b = channel.switch[1:]
                    channel.switch = None
        else:
            raise SystemExit(f"unknown command {command}")
    stats["model"] = model
    return stim, expect, stats


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()
    stim, expect, stats = generate(options.case, options.seed)
    stim_lines = [hex_line(row) for row in stim]
    local_lines = [hex_line(row) for row in expect]
    model_lines = project_model.replay(stim_lines)
    if len(model_lines) != len(local_lines):
        raise SystemExit(f"model gave {len(model_lines)} lines for {len(local_lines)} clocks")
    for number, (model_line, local_line) in enumerate(zip(model_lines, local_lines)):
        if len(model_line.split()) != EXPECT_FIELDS or model_line.split() != local_line.split():
            raise SystemExit(f"line {number + 1}: model {model_line} and reference {local_line} disagree")
    print("replayed every column through the project model")
    write_vectors(options.out, stim_lines, local_lines)
    rate = stats["errors"] / stats["checked"] if stats["checked"] else 0.0
    print(f"{len(stim)} clocks, {stats['words']} words, "
          f"{stats['requests']} re-init requests ({stats['model'].applied} applied), reference bit errors "
          f"{stats['errors']} of {stats['checked']} ({rate:.2e})")


if __name__ == "__main__":
    main()
