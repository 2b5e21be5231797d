#!/usr/bin/env python3
"""Stimulus and expected files for the sw_asym testbench, from a local model checked against the project model.

The loop is closed as at the top level: the limited output is sliced at zero, on the
samples for PR(a,b,a) and on the mid-points for PR(a,b,b,a), and the decisions come back
with their samples and mid-points 2 words plus 2 clocks after the limited word, like the
threshold detector's undelayed decision word. The lock state is TRACK unless the case says
otherwise. A settling target or a held stretch given in the case is checked on the model's
baseline, which the testbench compares with the RTL clock by clock. The same clocks are
replayed through sw_model.asym, and any disagreement stops generation. A case that sets
CROSS_SHIFT is replayed only once the project model decodes that field, and a case that
leaves TRACK only once the project model takes the lock state. A case that sends baseline
re-init requests is not replayed, because the project model has no re-init yet.
"""

import argparse
import inspect
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))

from sw_model import asym as project_asym  # noqa: E402
from sw_model import fields, regs  # noqa: E402
from sw_model.words import BitWord, DecisionWord, SwitchTag  # noqa: E402
from unit_vectors import case_steps, control_fields, sample_hex, tag_field, write_vectors  # noqa: E402

LANES = 4
SAMPLE_MIN = -512
SAMPLE_MAX = 511
BASE_FRAC = 16
ACC_MAX = (1 << 25) - 1
ACC_MIN = -(1 << 25)
BOOST_FRAC = 9
OUT_CLOCKS = 2
DECISION_WORDS = 2
DECISION_CLOCKS = 2
MID_AVERAGE_SHIFT = 4
INDEX_MASK = 0xFFFF
LOCK_STATES = {"freq_acq": 0, "phase_acq": 1, "track": 2, "hold": 3, "hold_expired": 4}
TRACK = LOCK_STATES["track"]
FREQ_ACQ = LOCK_STATES["freq_acq"]


def clamp(x, low=SAMPLE_MIN, high=SAMPLE_MAX):
    return max(low, min(high, x))


def index_before(index, limit):
    """sd(index, limit) < 0 on the 16-bit index circle."""
    return bool(((index - limit) & INDEX_MASK) & 0x8000)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Mode:
    FIELDS = ("shift", "cross", "target", "level", "boost", "bypass", "acq_shift", "acq_words")

    def __init__(self, **values):
        for name in self.FIELDS:
            setattr(self, name, values.get(name, 0))

    def copy(self):
        return Mode(**{name: getattr(self, name) for name in self.FIELDS})

    def words(self):
        asym_ctrl = (self.shift & 0x1F) | ((self.cross & 0x1F) << 8) | ((self.level & 0x3FF) << 16)
        limit_eq = self.boost & 0x3FF
        detect_ctrl = (self.target & 1) | ((self.bypass & 1) << 4)
        return asym_ctrl, limit_eq, detect_ctrl

    def acq_word(self):
        return (self.acq_shift & 0x1F) | ((self.acq_words & 0xFF) << 8)

    def working(self):
        mode = self.copy()
        mode.shift &= 0x1F
        mode.cross &= 0x1F
        mode.target &= 1
        mode.level &= 0x3FF
        mode.boost = signed(self.boost, 10)
        mode.bypass &= 1
        mode.acq_shift &= 0x1F
        mode.acq_words &= 0xFF
        return mode


def parse_mode(args, base):
    mode = base.copy()
    for item in args:
        key, value = item.split("=")
        if key not in Mode.FIELDS:
            raise ValueError(f"unknown field {key}")
        setattr(mode, key, int(value, 0))
    return mode


def dc_free_levels(rng, count, shortest, longest):
    """Mark and space runs in equal pairs, so the running digital sum stays bounded."""
    levels = []
    level = 1
    while len(levels) < count:
        length = rng.randint(shortest, longest)
        levels += [level] * length + [-level] * length
    return levels[:count]


def expand_case(lines, seed):
    rng = random.Random(seed)
    # A second generator for the re-init inputs leaves the streams of the other cases as they were
    extra = random.Random(seed + 1)
    state = {
        "index": 0,
        "active": Mode(),
        "pending": Mode(),
        "bubble_rate": 0.0,
        "tag_next": None,
        "noise": 6,
        "offset": 0,
        "asym": 0.0,
        "soft_freeze": 0,
        "defect_freeze": 0,
        "runs": (2, 8),
        "shape": "abba",
        "lock": "track",
        "checks": [],
        "holds": [],
        "windows": [],
        "envelope": 0,
        "envelope_walk": True,
        "reinit_rate": 0.0,
    }
    clocks = []

    def lock_state():
        if state["lock"] == "random":
            return rng.randint(0, len(LOCK_STATES) - 1)
        return LOCK_STATES[state["lock"]]

    def envelope_mid():
        # A slow random walk stands in for the defect detector's mid-point
        if state["envelope_walk"]:
            state["envelope"] = clamp(state["envelope"] + extra.randint(-3, 3), -100, 100)
        return state["envelope"]

    def request(ahead):
        return {"valid": 1, "baseline": 1 if extra.random() < 0.7 else 0, "other": extra.randint(0, 3),
                "index": (state["index"] + ahead) & INDEX_MASK}

    def random_request():
        if state["reinit_rate"] and extra.random() < state["reinit_rate"]:
            return request(extra.randint(-16, 64))
        return None

    def base_stim():
        return {
            "rst_n": 1,
            "soft_rst": 0,
            "load_active": 0,
            "switch_now": 0,
            "soft_freeze": state["soft_freeze"],
            "defect_freeze": state["defect_freeze"],
            "lock": lock_state(),
            "valid": 0,
            "index": 0,
            "samples": [rng.randint(SAMPLE_MIN, SAMPLE_MAX) for _ in range(LANES)],
            "tag": {"active": 0, "lane": 0, "mode": 0},
            "active": state["active"].copy(),
            "pending": state["pending"].copy(),
            "envelope_mid": envelope_mid(),
            "reinit": random_request(),
        }

    def bubbles():
        while state["bubble_rate"] and rng.random() < state["bubble_rate"]:
            clocks.append(base_stim())

    def word(samples):
        bubbles()
        stim = base_stim()
        stim["valid"] = 1
        stim["index"] = state["index"]
        stim["samples"] = [clamp(int(round(s))) for s in samples]
        if state["tag_next"] is not None:
            stim["tag"] = {"active": 1, "lane": state["tag_next"], "mode": 1}
            state["tag_next"] = None
        clocks.append(stim)
        state["index"] = (state["index"] + LANES) & 0xFFFF

    def signal(count, amplitude):
        shortest, longest = state["runs"]
        levels = dc_free_levels(rng, count * LANES + 3, shortest, longest)
        for k in range(count):
            samples = []
            for lane in range(LANES):
                n = k * LANES + lane + 1
                if state["shape"] == "abba":
                    # PR(1,3,3,1) puts the sample between the two bits of every transition on zero
                    shaped = (levels[n - 1] + 3 * levels[n] + 3 * levels[n + 1] + levels[n + 2]) * amplitude / 8
                else:
                    # PR(1,2,1) puts the mid-point of the two samples of every transition on zero
                    shaped = (levels[n - 1] + 2 * levels[n] + levels[n + 1]) * amplitude / 4
                shaped *= (1 + state["asym"]) if shaped > 0 else (1 - state["asym"])
                noise = rng.randint(-state["noise"], state["noise"])
                samples.append(shaped + state["offset"] + noise)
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
        elif op == "reinit":
            # reinit AHEAD [baseline=0|1]: one request for the bit AHEAD bits past the next word
            stim = base_stim()
            stim["reinit"] = request(int(args[0]))
            for item in args[1:]:
                key, value = item.split("=")
                stim["reinit"][key] = int(value)
            clocks.append(stim)
        elif op == "envelope":
            # envelope VALUE, or walk for a slow random walk
            state["envelope_walk"] = args[0] == "walk"
            if not state["envelope_walk"]:
                state["envelope"] = int(args[0])
        elif op == "reinits":
            # reinits RATE: random requests in that share of the clocks
            state["reinit_rate"] = float(args[0])
        elif op == "tag_next":
            state["tag_next"] = int(args[0])
        elif op == "bubbles":
            state["bubble_rate"] = float(args[0])
        elif op == "noise":
            state["noise"] = int(args[0])
        elif op == "offset":
            state["offset"] = int(args[0])
        elif op == "asym":
            state["asym"] = float(args[0])
        elif op == "shape":
            if args[0] not in ("aba", "abba"):
                raise ValueError(f"line {number}: unknown shape {args[0]}")
            state["shape"] = args[0]
        elif op == "runs":
            state["runs"] = (int(args[0]), int(args[1]))
        elif op == "freeze":
            state["soft_freeze"] = int(args[0])
        elif op == "defect":
            state["defect_freeze"] = int(args[0])
        elif op == "lock":
            # lock STATE, or random for a new state in every clock
            if args[0] not in LOCK_STATES and args[0] != "random":
                raise ValueError(f"line {number}: unknown lock state {args[0]}")
            state["lock"] = args[0]
        elif op == "idle":
            for _ in range(int(args[0])):
                clocks.append(base_stim())
        elif op == "word":
            word([int(v) for v in args[:LANES]])
        elif op == "signal":
            signal(int(args[0]), int(args[1]))
        elif op == "settle":
            # settle BITS TARGET LIMIT: |baseline - TARGET| <= LIMIT once BITS bits have passed
            state["checks"].append((len(clocks), int(args[0]), int(args[1]), int(args[2])))
        elif op == "within":
            # within FROM TO TARGET LIMIT: |baseline - TARGET| <= LIMIT from bit FROM to bit TO after here
            state["windows"].append((len(clocks), int(args[0]), int(args[1]), int(args[2]), int(args[3])))
        elif op == "hold":
            # hold BITS: the baseline does not move while the next BITS bits arrive
            state["holds"].append((len(clocks), int(args[0])))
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
        else:
            raise ValueError(f"line {number}: unknown command {op}")
    return clocks, state["checks"], state["holds"], state["windows"]


class WordDelay:
    """Word-gated delay: a word leaves CLOCKS clocks after word k + WORDS entered, together
    with the word that followed it."""

    def __init__(self, words, clocks):
        self.words = words
        self.clocks = clocks
        self.clear()

    def clear(self):
        self.slots = []
        self.stages = [None] * self.clocks

    def clock(self, entering):
        leaving = None
        if entering is not None:
            if len(self.slots) == self.words:
                leaving = self.slots.pop(0)
                leaving = (leaving, self.slots[0] if self.slots else entering)
            self.slots.append(entering)
        out = self.stages[-1]
        self.stages = [leaving] + self.stages[:-1]
        return out


def decide(word, following, last_midpoint):
    """Threshold decisions of a limited word, with the samples, the lane-3 mid-point and the
    zero-crossing values the detector sends on the target the word was limited with: the
    samples on PR(a,b,b,a), the mid-point before each bit on PR(a,b,a)."""
    y = word["samples"] + [following["samples"][0]]
    midpoint = [(y[i] + y[i + 1]) >> 1 for i in range(LANES)]
    value = midpoint if word["target"] else y[:LANES]
    bits = [1 if v >= 0 else 0 for v in value]
    crossing = y[:LANES] if word["target"] else [last_midpoint] + midpoint[:LANES - 1]
    return {"bits": bits, "samples": y[:LANES], "last_midpoint": midpoint[LANES - 1],
            "crossing": crossing, "index": word["index"]}


def crossing_sum(decision, history):
    """Zero-crossing values of the word's transitions, summed without their direction."""
    ok, last_bit, _ = history
    bits = [last_bit] + decision["bits"]
    return sum(decision["crossing"][i] for i in range(LANES)
               if bits[i + 1] != bits[i] and (i > 0 or ok))


def simulate(clocks):
    """Closed-loop model, clock by clock. Returns the decision stimulus and the outputs."""
    acc = 0
    history = (False, 0, 0)
    working = Mode().working()
    held = None
    prev_clip = [0, 0]
    scheduled = {}
    detector = WordDelay(DECISION_WORDS, DECISION_CLOCKS)
    rows = []
    baselines = []
    pending, target = False, 0
    waiting, restart_at, left = False, 0, 0
    mid_sum = 0
    stats = {"requests": 0, "applied": 0, "restarts": 0}

    for c, stim in enumerate(clocks):
        reset = stim["rst_n"] == 0 or stim["soft_rst"]
        mode_off = working.shift == 0 and working.cross == 0
        apply = (not reset and stim["valid"] and pending
                 and not index_before(stim["index"], target))
        restart = apply and not mode_off
        # A restart loads the mid-point averaged over the words, its own word included
        mid_next = mid_sum
        if not reset and stim["valid"]:
            mid_next = mid_sum + stim["envelope_mid"] - (mid_sum >> MID_AVERAGE_SHIFT)
        mid_sum = 0 if reset else mid_next
        baseline = mid_next >> MID_AVERAGE_SHIFT if restart else acc >> BASE_FRAC

        # Registered outputs seen in this clock
        if stim["rst_n"] == 0:
            out = None
            shown_baseline = 0
        else:
            out = scheduled.pop(c, None)
            shown_baseline = baseline
        baselines.append(shown_baseline)

        # Decision word from the threshold detector in this clock
        leaving = detector.clock(out["limited"] if out else None)
        decision = decide(*leaving, history[2]) if leaving is not None else None

        request = stim["reinit"]
        stats["requests"] += int(request is not None)
        if reset:
            pending, target = False, 0
            waiting, restart_at, left = False, 0, 0
            acc = 0
            history = (False, 0, 0)
            working = Mode().working()
            held = None
            prev_clip = [0, 0]
            scheduled = {}
            detector.clear()
            rows.append((decision, out, shown_baseline))
            continue

        # Baseline loop, with the working copy of this clock and the shift of its phase
        shift = working.acq_shift if left else working.shift
        counted = decision is not None and not (waiting and index_before(decision["index"], restart_at))
        if restart:
            acc = baseline << BASE_FRAC
            waiting, restart_at, left = True, stim["index"], working.acq_words
            stats["restarts"] += 1
        else:
            if mode_off or (shift == 0 and working.cross == 0):
                acc = 0
            elif counted and not (stim["soft_freeze"] or stim["defect_freeze"]):
                step = 0
                if shift and stim["lock"] != FREQ_ACQ:
                    imbalance = sum(2 * b - 1 for b in decision["bits"])
                    step += imbalance << (BASE_FRAC - min(shift, 16))
                if working.cross and stim["lock"] == TRACK:
                    step += crossing_sum(decision, history) << (BASE_FRAC - min(working.cross, 16))
                acc = clamp(acc + step, ACC_MIN, ACC_MAX)
            if counted:
                waiting = False
                left = max(left - 1, 0)
        stats["applied"] += int(apply)
        pending = (not stim["switch_now"]
                   and ((pending and not apply) or (request is not None and bool(request["baseline"]))))
        if request is not None:
            target = request["index"]
        if decision is not None:
            history = (True, decision["bits"][LANES - 1], decision["last_midpoint"])

        # Arriving word
        if stim["valid"]:
            mode = stim["pending"].working() if stim["tag"]["active"] else working
            y = [clamp(x - baseline) for x in stim["samples"]]
            clip = [clamp(v, -mode.level, mode.level) for v in y]
            word = {"index": stim["index"], "tag": stim["tag"], "y": y, "clip": clip, "mode": mode}
            if held is not None:
                window = prev_clip + held["clip"] + clip[:2]
                limited = []
                for lane in range(LANES):
                    s = window[lane + 1] + window[lane + 3] - window[lane] - window[lane + 4]
                    boosted = held["y"][lane] + ((s * held["mode"].boost + (1 << (BOOST_FRAC - 1))) >> BOOST_FRAC)
                    limited.append(held["y"][lane] if held["mode"].bypass else clamp(boosted))
                scheduled[c + OUT_CLOCKS] = {
                    "index": held["index"],
                    "tag": held["tag"],
                    "corrected": held["y"],
                    "limited": {"samples": limited, "target": held["mode"].target,
                                "index": held["index"]},
                }
                prev_clip = held["clip"][2:]
            else:
                prev_clip = [0, 0]
            held = word

        # Working copy for later clocks
        if stim["load_active"]:
            working = stim["active"].working()
        elif stim["switch_now"]:
            working = stim["pending"].working()
        elif stim["valid"] and stim["tag"]["active"]:
            working = stim["pending"].working()

        rows.append((decision, out, shown_baseline))
    return rows, baselines, stats


def check_settling(clocks, baselines, checks):
    """Each check counts bits from its position in the case."""
    failures = []
    for position, bits, target, limit in checks:
        seen = 0
        for c in range(position, len(clocks)):
            if clocks[c]["valid"] and clocks[c]["rst_n"] and not clocks[c]["soft_rst"]:
                seen += LANES
            if seen >= bits:
                worst = max(abs(b - target) for b in baselines[c:])
                if worst > limit:
                    failures.append(f"baseline {worst} away from {target} after {bits} bits, limit {limit}")
                else:
                    print(f"settled: baseline within {worst} of {target} after {bits} bits (limit {limit})")
                break
        else:
            failures.append(f"settling check at clock {position} ran out of stimulus")
    return failures


def check_windows(clocks, baselines, windows):
    """The baseline stays near its target over a stretch of bits counted from the check."""
    failures = []
    for position, first, last, target, limit in windows:
        seen = 0
        worst = None
        for c in range(position, len(clocks)):
            if first <= seen < last:
                distance = abs(baselines[c] - target)
                worst = distance if worst is None else max(worst, distance)
            if clocks[c]["valid"] and clocks[c]["rst_n"] and not clocks[c]["soft_rst"]:
                seen += LANES
            if seen >= last:
                break
        if worst is None or seen < last:
            failures.append(f"window check at clock {position} ran out of stimulus")
        elif worst > limit:
            failures.append(f"baseline {worst} away from {target} from bit {first} to {last}, limit {limit}")
        else:
            print(f"window: baseline within {worst} of {target} from bit {first} to {last} (limit {limit})")
    return failures


def check_holds(clocks, baselines, holds):
    """The baseline stays at its value of the check's position until BITS bits have arrived."""
    failures = []
    for position, bits in holds:
        seen = 0
        for c in range(position, len(clocks)):
            if baselines[c] != baselines[position]:
                failures.append(f"baseline moved from {baselines[position]} to {baselines[c]} after {seen} "
                                f"of {bits} held bits")
                break
            if clocks[c]["valid"] and clocks[c]["rst_n"] and not clocks[c]["soft_rst"]:
                seen += LANES
            if seen >= bits:
                print(f"held: baseline at {baselines[position]} over {bits} bits")
                break
        else:
            failures.append(f"hold check at clock {position} ran out of stimulus")
    return failures


def project_cfg(mode):
    words = [0] * fields.MODE_WORDS
    words[fields.MW_ASYM_CTRL], words[fields.MW_LIMIT_EQ], words[fields.MW_DETECT_CTRL] = mode.words()
    return regs.decode(words)


def model_takes_lock_state():
    return "track" in inspect.signature(project_asym.Asym.decision).parameters


def lock_arguments(lock):
    """The lock state in whichever keywords the project model's decision() accepts."""
    offered = {"track": lock == TRACK, "freq_acq": lock == FREQ_ACQ, "lock_state": lock}
    accepted = inspect.signature(project_asym.Asym.decision).parameters
    return {name: value for name, value in offered.items() if name in accepted}


def cross_check(clocks, rows):
    """Replay the clocks and decisions through the project model and compare."""
    unit = project_asym.Asym(None)
    outputs = {}
    baselines = {}
    for c, stim in enumerate(clocks):
        baselines[c] = unit.baseline(c)
        unit.set_pending(project_cfg(stim["pending"]))
        if stim["rst_n"] == 0 or stim["soft_rst"]:
            # A reset empties the output pipeline, which the project model leaves to its caller
            outputs = {when: item for when, item in outputs.items() if when <= c}
            unit.soft_reset(c)
            continue
        if stim["load_active"]:
            unit.load(c, project_cfg(stim["active"]))
        elif stim["switch_now"]:
            unit.load(c, project_cfg(stim["pending"]), restart=True)
        decision = rows[c][0]
        if decision is not None:
            word = DecisionWord(valid=1, sample=tuple(decision["samples"]), crossing=tuple(decision["crossing"]),
                                bits=sum(b << lane for lane, b in enumerate(decision["bits"])))
            unit.decision(c, word, stim["defect_freeze"], stim["soft_freeze"], **lock_arguments(stim["lock"]))
        if stim["valid"]:
            tag = stim["tag"]
            word = BitWord(1, stim["index"], tuple(stim["samples"]), 0,
                           SwitchTag(tag["active"], tag["lane"], tag["mode"]))
            for when, corrected, limited in unit.push(c, word):
                outputs[when] = (corrected, limited)

    problems = 0
    for c, (_, out, baseline) in enumerate(rows):
        if clocks[c]["rst_n"] and baselines[c] != baseline:
            problems += 1
            print(f"clock {c}: baseline {baseline} against the project model's {baselines[c]}")
        theirs = outputs.get(c)
        if out is None or theirs is None:
            if (out is None) != (theirs is None) and clocks[c]["rst_n"]:
                problems += 1
                print(f"clock {c}: output word present in only one model")
            continue
        corrected, limited = theirs
        if (corrected.index != out["index"] or list(corrected.sample) != list(out["corrected"])
                or list(limited.sample) != list(out["limited"]["samples"])):
            problems += 1
            print(f"clock {c}: output word differs from the project model's")
    return problems


def write_files(clocks, rows, out_dir):
    stim_lines = []
    expect_lines = []
    for stim, (decision, out, baseline) in zip(clocks, rows):
        fields = control_fields(stim)
        fields += [f"{w:08x}" for w in stim["active"].words()]
        fields += [f"{w:08x}" for w in stim["pending"].words()]
        fields += [f"{stim['soft_freeze']:x}", f"{stim['defect_freeze']:x}"]
        fields += [f"{stim['valid']:x}", f"{stim['index']:04x}"]
        fields += [sample_hex(s) for s in stim["samples"]]
        fields.append(f"{tag_field(stim['tag']):02x}")
        if decision is None:
            fields += ["0", "0"] + ["000"] * (2 * LANES)
        else:
            fields += ["1", f"{sum(b << lane for lane, b in enumerate(decision['bits'])):x}"]
            fields += [sample_hex(s) for s in decision["samples"] + decision["crossing"]]
        fields.append(f"{stim['lock']:x}")
        fields += [f"{stim['active'].acq_word():08x}", f"{stim['pending'].acq_word():08x}"]
        request = stim["reinit"] or {"valid": 0, "baseline": 0, "other": 0, "index": 0}
        fields += [f"{request['valid']:x}", f"{request['baseline']:x}", f"{request['other']:x}",
                   f"{request['index']:04x}", sample_hex(stim["envelope_mid"])]
        fields.append(f"{decision['index']:04x}" if decision is not None else "0000")
        stim_lines.append(" ".join(fields))

        if out is None:
            fields = ["0", "0000"] + ["000"] * (2 * LANES) + ["00"]
        else:
            fields = ["1", f"{out['index']:04x}"]
            fields += [sample_hex(s) for s in out["corrected"]]
            fields += [sample_hex(s) for s in out["limited"]["samples"]]
            fields.append(f"{tag_field(out['tag']):02x}")
        fields.append(sample_hex(baseline))
        expect_lines.append(" ".join(fields))
    write_vectors(out_dir, stim_lines, expect_lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", type=Path)
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    clocks, checks, holds, windows = expand_case(args.case.read_text().splitlines(), args.seed)
    rows, baselines, stats = simulate(clocks)
    crossing = any(stim[copy].cross & 0x1F for stim in clocks for copy in ("active", "pending"))
    untracked = any(stim["lock"] != TRACK for stim in clocks)
    if stats["requests"]:
        print(f"{args.case.name}: the project model has no baseline re-init yet, so the replay is skipped")
        problems = 0
    elif crossing and not hasattr(project_cfg(Mode()).asym, "cross_shift"):
        print(f"{args.case.name}: the project model has no CROSS_SHIFT yet, so the replay is skipped")
        problems = 0
    elif untracked and not model_takes_lock_state():
        print(f"{args.case.name}: the project model does not take the lock state yet, so the replay is skipped")
        problems = 0
    else:
        problems = cross_check(clocks, rows)
    if problems:
        print(f"FAIL {args.case.name}: {problems} disagreements with the project model")
        return 1
    write_files(clocks, rows, args.out_dir)
    print(f"{args.case.name}: {len(clocks)} clocks, {stats['requests']} re-init requests, "
          f"{stats['applied']} applied, {stats['restarts']} restarts")
    failures = (check_settling(clocks, baselines, checks) + check_holds(clocks, baselines, holds)
                + check_windows(clocks, baselines, windows))
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
