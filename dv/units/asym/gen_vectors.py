#!/usr/bin/env python3
"""Stimulus and expected files for the sw_asym testbench, from a local model checked against the project model.

The loop is closed as at the top level: the limited output is sliced at zero, on the
samples for PR(a,b,a) and on the mid-points for PR(a,b,b,a), and the decisions come back
with their samples and mid-points 2 words plus 2 clocks after the limited word, like the
threshold detector's undelayed decision word. The loop takes each decision word one clock
after it arrives, with the freeze and lock state of its arrival clock. The lock state is TRACK unless the case says
otherwise. A settling target or a held stretch given in the case is checked on the model's
baseline, which the testbench compares with the RTL clock by clock. The stimulus file is
then replayed through sw_model.asym, re-init requests and the envelope mid-point included,
and any field of the expected file that differs stops generation.
"""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))

from sw_model import asym as project_asym  # noqa: E402
from sw_model import fields, regs  # noqa: E402
from sw_model.lqc import AdaptReinit  # noqa: E402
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
MID_AVERAGE_SHIFT = 6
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
    ok, last_bit = history
    bits = [last_bit] + decision["bits"]
    return sum(decision["crossing"][i] for i in range(LANES)
               if bits[i + 1] != bits[i] and (i > 0 or ok))


def simulate(clocks):
    """Closed-loop model, clock by clock. Returns the decision stimulus and the outputs."""
    acc = 0
    history = (False, 0)
    last_midpoint = 0
    registered = None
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
        decision = decide(*leaving, last_midpoint) if leaving is not None else None

        # The unit registers the decision word with the freeze and lock state of its clock
        # and takes it in the next clock
        taken = registered
        registered = None
        if decision is not None:
            last_midpoint = decision["last_midpoint"]
            registered = {"decision": decision, "lock": stim["lock"],
                          "freeze": stim["soft_freeze"] or stim["defect_freeze"]}

        request = stim["reinit"]
        stats["requests"] += int(request is not None)
        if reset:
            pending, target = False, 0
            waiting, restart_at, left = False, 0, 0
            acc = 0
            history = (False, 0)
            last_midpoint = 0
            registered = None
            working = Mode().working()
            held = None
            prev_clip = [0, 0]
            scheduled = {}
            detector.clear()
            rows.append((decision, out, shown_baseline))
            continue

        # Baseline loop, with the working copy of this clock and the shift of its phase
        shift = working.acq_shift if left else working.shift
        counted = taken is not None and not (waiting and index_before(taken["decision"]["index"], restart_at))
        if restart:
            acc = baseline << BASE_FRAC
            waiting, restart_at, left = True, stim["index"], working.acq_words
            stats["restarts"] += 1
        else:
            if mode_off or (shift == 0 and working.cross == 0):
                acc = 0
            elif counted and not taken["freeze"]:
                step = 0
                if shift and taken["lock"] != FREQ_ACQ:
                    imbalance = sum(2 * b - 1 for b in taken["decision"]["bits"])
                    step += imbalance << (BASE_FRAC - min(shift, 16))
                if working.cross and taken["lock"] == TRACK:
                    step += crossing_sum(taken["decision"], history) << (BASE_FRAC - min(working.cross, 16))
                acc = clamp(acc + step, ACC_MIN, ACC_MAX)
            if counted:
                waiting = False
                left = max(left - 1, 0)
        stats["applied"] += int(apply)
        pending = (not stim["switch_now"]
                   and ((pending and not apply) or (request is not None and bool(request["baseline"]))))
        if request is not None:
            target = request["index"]
        if taken is not None:
            history = (True, taken["decision"]["bits"][LANES - 1])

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


def stim_line(stim, decision):
    columns = control_fields(stim)
    columns += [f"{w:08x}" for w in stim["active"].words()]
    columns += [f"{w:08x}" for w in stim["pending"].words()]
    columns += [f"{stim['soft_freeze']:x}", f"{stim['defect_freeze']:x}"]
    columns += [f"{stim['valid']:x}", f"{stim['index']:04x}"]
    columns += [sample_hex(s) for s in stim["samples"]]
    columns.append(f"{tag_field(stim['tag']):02x}")
    if decision is None:
        columns += ["0", "0"] + ["000"] * (2 * LANES)
    else:
        columns += ["1", f"{sum(b << lane for lane, b in enumerate(decision['bits'])):x}"]
        columns += [sample_hex(s) for s in decision["samples"] + decision["crossing"]]
    columns.append(f"{stim['lock']:x}")
    columns += [f"{stim['active'].acq_word():08x}", f"{stim['pending'].acq_word():08x}"]
    request = stim["reinit"] or {"valid": 0, "baseline": 0, "other": 0, "index": 0}
    columns += [f"{request['valid']:x}", f"{request['baseline']:x}", f"{request['other']:x}",
               f"{request['index']:04x}", sample_hex(stim["envelope_mid"])]
    columns.append(f"{decision['index']:04x}" if decision is not None else "0000")
    return " ".join(columns)


def expect_line(index, corrected, limited, tag, baseline):
    """One expected line, with index None for a clock without an output word."""
    if index is None:
        columns = ["0", "0000"] + ["000"] * (2 * LANES) + ["00"]
    else:
        columns = ["1", f"{index:04x}"] + [sample_hex(s) for s in list(corrected) + list(limited)]
        columns.append(f"{tag:02x}")
    columns.append(sample_hex(baseline))
    return " ".join(columns)


def local_lines(rows):
    lines = []
    for _, out, baseline in rows:
        if out is None:
            lines.append(expect_line(None, None, None, 0, baseline))
        else:
            lines.append(expect_line(out["index"], out["corrected"], out["limited"]["samples"],
                                     tag_field(out["tag"]), baseline))
    return lines


def project_cfg(asym_ctrl, limit_eq, detect_ctrl, acq):
    words = [0] * fields.MODE_WORDS
    words[fields.MW_ASYM_CTRL] = asym_ctrl
    words[fields.MW_LIMIT_EQ] = limit_eq
    words[fields.MW_DETECT_CTRL] = detect_ctrl
    words[fields.MW_ASYM_ACQ] = acq
    return regs.decode(words)


def unpack_tag(value):
    return SwitchTag(value >> 4, (value >> 2) & 3, value & 3)


def replay(stim_lines):
    """Expected lines for a stim.txt of this generator, from the project model."""
    unit = project_asym.Asym(None)
    outputs = {}
    lines = []
    for clock, line in enumerate(stim_lines):
        f = [int(value, 16) for value in line.split()]
        rst_n, soft_rst, load_active, switch_now = f[0:4]
        active = project_cfg(*f[4:7], f[30])
        pending = project_cfg(*f[7:10], f[31])
        soft_freeze, defect_freeze, valid, index = f[10:14]
        samples = tuple(signed(value, 10) for value in f[14:18])
        tag = unpack_tag(f[18])
        dec_valid, dec_bits = f[19], f[20]
        dec_samples = tuple(signed(value, 10) for value in f[21:25])
        dec_crossing = tuple(signed(value, 10) for value in f[25:29])
        lock = f[29]
        req_valid, req_baseline, req_other, req_index = f[32:36]
        envelope = signed(f[36], 10)
        dec_index = f[37]

        unit.set_pending(pending)
        if rst_n == 0 or soft_rst:
            # The reset clock still shows the old baseline, and only rst_ni empties the outputs
            # of this clock. Later outputs are dropped, which the project model leaves to its caller.
            shown = unit.baseline(clock) if rst_n else 0
            item = outputs.get(clock) if rst_n else None
            outputs = {when: value for when, value in outputs.items() if when <= clock}
            unit.soft_reset(clock)
        else:
            if load_active:
                unit.load(clock, active)
            elif switch_now:
                unit.load(clock, pending, restart=True)
            if dec_valid:
                word = DecisionWord(valid=1, index=dec_index, sample=dec_samples, crossing=dec_crossing,
                                    bits=dec_bits)
                unit.decision(clock, word, defect_freeze, soft_freeze, track=lock == TRACK,
                              freq_acq=lock == FREQ_ACQ)
            if valid:
                unit.envelope_mid = lambda value=envelope: value
                for when, corrected, limited in unit.push(clock, BitWord(1, index, samples, 0, tag)):
                    outputs[when] = (corrected, limited)
            if req_valid:
                unit.reinit(clock, AdaptReinit(1, req_baseline, req_other & 1, req_other >> 1, req_index))
            shown = unit.baseline(clock)
            item = outputs.get(clock)

        if item is None:
            lines.append(expect_line(None, None, None, 0, shown))
        else:
            corrected, limited = item
            tag = corrected.tag
            lines.append(expect_line(corrected.index, corrected.sample, limited.sample,
                                     (tag.active << 4) | (tag.lane << 2) | tag.mode, shown))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", type=Path)
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    clocks, checks, holds, windows = expand_case(args.case.read_text().splitlines(), args.seed)
    rows, baselines, stats = simulate(clocks)
    stim_lines = [stim_line(stim, row[0]) for stim, row in zip(clocks, rows)]
    expect_lines = local_lines(rows)

    # Every field of every clock must agree with the project model
    project_lines = replay(stim_lines)
    problems = 0
    for clock, (local, project) in enumerate(zip(expect_lines, project_lines)):
        if local.split() != project.split():
            problems += 1
            if problems <= 10:
                print(f"clock {clock}: the project model gives {project}, the local one {local}")
    if problems:
        print(f"FAIL {args.case.name}: {problems} clocks disagree with the project model")
        return 1
    print(f"{args.case.name}: replayed every field through the project model")
    write_vectors(args.out_dir, stim_lines, expect_lines)
    print(f"{args.case.name}: {len(clocks)} clocks, {stats['requests']} re-init requests, "
          f"{stats['applied']} applied, {stats['restarts']} restarts")
    failures = (check_settling(clocks, baselines, checks) + check_holds(clocks, baselines, holds)
                + check_windows(clocks, baselines, windows))
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
