#!/usr/bin/env python3
"""Lock-quality check on model streams: window statistics and re-init responses."""

import argparse
import json
import sys
from collections import deque
from dataclasses import replace
from multiprocessing import Pool
from types import SimpleNamespace

import numpy as np

import gen_case
import measure
from sw_model import asym, channel, lqc, top

BITS = 20000
# (name, variant, row, seed): the streams of the top-level tests
HEALTHY = [
    ("cd8_clean", "clean", "CD8", 1), ("cd24_noisy", "noisy", "CD24", 2),
    ("dvd1_noisy", "noisy", "DVD1", 3), ("dvd4_clean", "clean", "DVD4", 4),
    ("dvd8_noisy", "noisy", "DVD8", 5), ("bd1_clean", "clean", "BD1", 6),
    ("bd2_noisy", "noisy", "BD2", 7), ("bd4_clean", "clean", "BD4", 8),
    ("arc_noisy", "noisy", "ARC", 9),
    ("lock_bd2", "lock", "BD2", 30), ("lock_bd4", "lock", "BD4", 35), ("lock_arc", "lock", "ARC", 33),
    ("vit_bd2_noisy", "vit_noisy", "BD2", 42), ("vit_dvd4_noisy", "vit_noisy", "DVD4", 44),
    ("dropout_dvd8", "dropout", "DVD8", 53), ("bright_bd4", "bright", "BD4", 54),
    ("defect_long_bd2", "defect_long", "BD2", 56),
    ("asym_pos_bd2", "asym_pos_limit", "BD2", 72), ("asym_neg_arc", "asym_neg_limit", "ARC", 76),
    ("switch_frame_dvd4", "switch_frame", "DVD4", 15), ("switch_command_bd4", "switch_command", "BD4", 17),
    ("asym_pos_bd2_cross", "asym_pos_limit_cross", "BD2", 72),
    ("asym_neg_arc_cross", "asym_neg_limit_cross", "ARC", 76),
    ("dc_step_arc_cross", "asym_dc_step_bypass_cross", "ARC", 77),
]
# Streams meant to break a loop. Windows are classed by their measured decision errors.
BROKEN = [
    ("dc_step_arc", "asym_dc_step_bypass", "ARC", 77),
    ("low_snr_bd4", "low_snr", "BD4", 8),
    ("low_snr_bd4_b", "low_snr", "BD4", 81),
    ("adapt_limits_bd4", "adapt_limits", "BD4", 48),
    ("adapt_limits_arc", "adapt_limits", "ARC", 49),
    ("dc20_open_bd4", "dc_open_5", "BD4", 82),
    ("dc40_open_arc", "dc_open_10", "ARC", 83),
]
# The lock tests of CI, 60,000 bits each
LOCK = [
    ("lock_ci_cd8", "lock", "CD8", 30), ("lock_slow_ci_dvd8", "lock_slow", "DVD8", 30),
    ("lock_slow_ci_bd1", "lock_slow", "BD1", 30), ("lock_ci_arc", "lock", "ARC", 30),
]
LOCK_BITS = 60000
OPEN_LOOP = {"asym__baseline_shift": 0, "asym__cross_shift": 0}
LOW_SNR = {"freq_offset": 0.002, "snr_db": 14.0}
# Bits before a window's first word that its decisions may lie behind
LABEL_LEAD = 256
PROPOSED_LIMITS = {"mean_limit": 16, "msq_limit": 200, "phase_limit": 48, "viol_limit": 8}
PROPOSED_MSQ_SCALE = 64
HEALTHY_ERROR_RATE = 0.01
LOCK_ERROR_RATE = 0.05
# Streams run with the baseline loop at shift 2 and no crossing term
CROSS_OFF = ("asym_pos_bd2", "asym_neg_arc", "dc_step_arc")
SUM_KEYS = ("t1", "t2", "tn", "v1", "v2", "vn", "p", "np", "v")
POLICIES = ("page", "holdoff", "keep", "zero", "slow", "none", "mean_only", "holdoff_slow")
SLOW_WORDS = 16


def build(variant, row, seed):
    if variant == "low_snr":
        chan, config, ready, spec = gen_case.build("clean", row, seed, BITS)
        phase = chan.params.get("phase", 0.0) if isinstance(chan.params, dict) else 0.0
        chan = channel.generate(row, BITS, seed, phase=phase, **LOW_SNR)
        return chan, config, ready, spec
    if variant.startswith("dc_open_"):
        # The DC step with the baseline loop off, so the whole step stays in the samples
        gen_case.DC_STEP_CODES = int(variant.rsplit("_", 1)[1])
        gen_case.VARIANTS[variant] = ("asym_dc_step", OPEN_LOOP)
    bits = LOCK_BITS if (variant, row, seed) in [stream[1:] for stream in LOCK] else BITS
    return gen_case.build(variant, row, seed, bits)


class Recorder(lqc.QualityCheck):
    """The check with a re-init policy, recording both detectors' sums per window."""

    policy = "page"
    records = None
    # Proposed rules: limits past the register clamps, the mean-square scale, and both
    # residual tests on the LMS error whatever the detector
    limits = {}
    msq_scale = lqc.MSQ_SCALE
    lms_tests = False

    def __init__(self, cfg=None):
        super().__init__(cfg)
        self.records = []
        self._fresh()
        self.held_off = {"baseline": False, "taps": False}

    def _fresh(self):
        self.acc = {"t1": 0, "t2": 0, "tn": 0, "v1": 0, "v2": 0, "vn": 0, "p": 0, "np": 0, "v": 0,
                    "acq": False, "words": 0, "clock": None}

    def push(self, clock, word, residual, adeq_error, vit_error=None):
        acc = self.acc
        for key, source in (("t", adeq_error), ("v", vit_error)):
            if source is None:
                continue
            for lane in range(lqc.LANES):
                if (source.used >> lane) & 1:
                    e = source.error[lane]
                    c = max(-lqc.ERROR_CLIP, min(lqc.ERROR_CLIP, e))
                    acc[key + "1"] += e
                    acc[key + "2"] += c * c
                    acc[key + "n"] += 1
        acc["p"] += residual.phase_sum
        acc["np"] += residual.phase_count
        acc["v"] += residual.violations
        acc["acq"] |= not lqc.tracking(residual.lock_state)
        acc["words"] += 1
        acc["clock"] = acc["clock"] if acc["clock"] is not None else clock
        acc["first"] = acc.get("first", word.index)
        verdict, reinit = super().push(clock, word, residual, adeq_error)
        if verdict is not None:
            entry = self.windows[-1]
            self.records.append({**acc, "last_clock": clock, "judged": entry[2],
                                 "failed": list(entry[3]), "erase": entry[4]})
            self._fresh()
        return verdict, reinit

    def _close(self, clock, word, copy):
        if self.limits:
            copy = SimpleNamespace(**{**vars(copy), **self.limits})
        if self.lms_tests and self.acc["tn"]:
            used = self.sums[2]
            self.sums[0] = self.acc["t1"] * used / self.acc["tn"]
            self.sums[1] = self.acc["t2"] * used / self.acc["tn"]
        lqc.MSQ_SCALE = self.msq_scale
        verdict, reinit = super()._close(clock, word, copy)
        judged, failed = self.windows[-1][2], self.windows[-1][3]
        if judged and not failed:
            self.held_off = {"baseline": False, "taps": False}
        if reinit is None:
            return verdict, reinit
        if self.policy == "none":
            return verdict, None
        if self.policy == "mean_only":
            # Mean failures restart the baseline, mean-square failures erase only
            if not reinit.baseline:
                return verdict, None
            reinit = lqc.AdaptReinit(1, 1, 0, 0, reinit.index)
        if self.policy in ("holdoff", "holdoff_slow"):
            baseline = reinit.baseline and not self.held_off["baseline"]
            taps = reinit.taps and not self.held_off["taps"]
            self.held_off["baseline"] |= bool(reinit.baseline)
            self.held_off["taps"] |= bool(reinit.taps)
            if not (baseline or taps):
                return verdict, None
            reinit = lqc.AdaptReinit(1, int(baseline), int(taps), int(taps), reinit.index)
        return verdict, reinit


def patch_asym(policy):
    """Baseline restart value: the envelope mid-point (page), the baseline before the
    failure (keep), zero, or the mean mid-point over the last SLOW_WORDS words (slow)."""
    original = asym.Asym.push

    def push(self, clock, word):
        if not hasattr(self, "mid_history"):
            self.mid_history = deque(maxlen=SLOW_WORDS)
            self.plain_mid = self.envelope_mid
            if policy == "keep":
                self.envelope_mid = lambda: self.baseline(clock_now[0])
            elif policy == "zero":
                self.envelope_mid = lambda: 0
            elif policy == "slow":
                self.envelope_mid = lambda: int(np.floor(np.mean(self.mid_history))) if self.mid_history else 0
        clock_now[0] = clock
        self.mid_history.append(self.plain_mid())
        return original(self, clock, word)

    clock_now = [0]
    asym.Asym.push = push


def bit_errors(truth, words, sampled_bits):
    """Decision errors per transmitted bit with every erasure cleared, NaN where the output
    has no aligned bit."""
    captured = {}
    original = measure.recovery

    def grab(intervals, truth_index, erase, errors, changes):
        captured["index"], captured["errors"] = truth_index, errors
        return original(intervals, truth_index, erase, errors, changes)

    measure.recovery = grab
    plain = [replace(word, user=replace(word.user, erase=0, frame_error=0)) for word in words]
    measure.measure(truth, plain, sampled_bits)
    measure.recovery = original
    per_bit = np.full(truth["transitions"].size, np.nan)
    index, errors = captured["index"], captured["errors"]
    inside = (index >= 0) & (index < per_bit.size)
    per_bit[index[inside]] = errors[inside]
    return per_bit


def label_windows(model, chan, truth, words, records):
    """Error rate of the decisions around each window, and its distance from a defect."""
    per_bit = bit_errors(truth, words, chan.sampled_bits)
    valid_before = np.cumsum(chan.valid)
    defect_bits = np.flatnonzero(chan.defect)
    for record in records:
        first = int(np.searchsorted(chan.bit_time, 4 * valid_before[min(record["clock"], valid_before.size - 1)]))
        last = int(np.searchsorted(chan.bit_time, 4 * valid_before[min(record["last_clock"], valid_before.size - 1)]))
        span = per_bit[max(first - LABEL_LEAD, 0):max(last, first - LABEL_LEAD + 1)]
        known = span[~np.isnan(span)]
        record["bit_error_rate"] = float(known.mean()) if known.size else None
        record["bit"] = last
        record["near_defect"] = bool(defect_bits.size) and bool(
            np.min(np.abs(defect_bits - last)) < measure.DEFECT_GUARD)


def run_one(job):
    name, variant, row, seed, policy, overrides, proposed = job
    Recorder.policy = policy
    if proposed:
        Recorder.limits = proposed
        Recorder.msq_scale = PROPOSED_MSQ_SCALE
        Recorder.lms_tests = True
    lqc.QualityCheck = Recorder
    if policy in ("keep", "zero", "slow"):
        patch_asym(policy)
    elif policy in ("mean_only", "holdoff_slow"):
        patch_asym("slow")
    chan, config, ready, spec = build(variant, row, seed)
    if overrides:
        from sw_model import formats
        base_variant = gen_case.VARIANTS.get(variant, (variant, {}))[1] if variant != "low_snr" else {}
        config.tables[0] = formats.mode_words(spec["row"], **{**base_variant, **overrides})
        if spec.get("other"):
            config.tables[1] = formats.mode_words(spec["other"], **{**base_variant, **overrides})
    model = top.Top(config.lines(), ready)
    words = model.run(chan.valid, chan.adc)
    truth = {"transitions": chan.transitions, "defect": chan.defect, "frame_start": chan.frame_start}
    result = measure.measure(truth, words, chan.sampled_bits, model.trace.decisions)
    records = model.check.records
    label_windows(model, chan, truth, words, records)
    # Baseline distance from its level for the DC step stream
    step = None
    if variant.startswith("asym_dc_step") or variant.startswith("dc_open_"):
        step_clock = gen_case.bit_clock(chan, BITS // 2)
        before = [model.asym.baseline(c) for c in range(gen_case.bit_clock(chan, BITS // 2 - 2000), step_clock)]
        level = float(np.mean(before)) + gen_case.UNITS_PER_CODE * gen_case.DC_STEP_CODES
        for record in records:
            offset = model.asym.baseline(record["last_clock"]) - level
            record["baseline_offset"] = float(offset)
            record["after_step"] = record["clock"] >= step_clock
        step = step_clock
    summary = {key: result.get(key) for key in ("erased_fraction", "erased_after_lock", "lock_bits",
                                                  "slips", "silent_errors", "silent_failures",
                                                  "defect_resume_bits", "misframed_unflagged")}
    events = [event for _, event, _ in model.trace.events]
    summary["quality_fail"] = events.count("quality_fail")
    summary["quality_reinit"] = events.count("quality_reinit")
    summary["relocks"] = sum(1 for a, b in zip(records, records[1:]) if b["acq"] and not a["acq"])
    return {"name": name, "policy": policy, "overrides": overrides, "step_clock": step,
            "records": records, "summary": summary}


def window_class(name, records):
    """healthy (decisions under 1 % wrong), grey (more), offset (baseline loop open after the
    DC step), broken (saturated taps), or None (acquisition, near a defect, unaligned)."""
    if any(r["acq"] or r.get("near_defect") for r in records):
        return None
    if name.startswith("adapt_limits"):
        return "broken"
    if "open" in name and records[0].get("after_step"):
        return "offset"
    rates = [r["bit_error_rate"] for r in records]
    if None in rates:
        return None
    if max(rates) >= HEALTHY_ERROR_RATE:
        return "grey"
    return "healthy_cross0" if name in CROSS_OFF else "healthy"


def merged_windows(results, words):
    """Windows of ``words`` words built from the recorded 8-word windows."""
    for result in results:
        records = result["records"]
        for first in range(0, len(records) - words // 8 + 1, words // 8):
            group = records[first : first + words // 8]
            label = window_class(result["name"], group)
            sums = {key: sum(r[key] for r in group) for key in SUM_KEYS}
            if label is not None and sums["tn"] >= 2 * words:
                yield result["name"], label, sums


def report(path):
    results = json.load(open(path))
    for words in (8, 16, 32):
        print(f"W = {words}: per lane |S1|/N, S2/N, |P|/Np and V, percentiles 50 99 99.9 100 "
              "for healthy classes, 0 1 50 100 otherwise")
        table = {}
        for _, label, sums in merged_windows(results, words):
            for detector in "tv":
                used = sums[detector + "n"]
                if used < 2 * words:
                    continue
                row = (abs(sums[detector + "1"]) / used, sums[detector + "2"] / used,
                       abs(sums["p"]) / sums["np"] if sums["np"] else 0.0, sums["v"])
                table.setdefault((label, detector), []).append(row)
        for (label, detector), rows in sorted(table.items()):
            values = np.array(rows)
            points = [50, 99, 99.9, 100] if label.startswith("healthy") else [0, 1, 50, 100]
            cells = [" ".join(f"{x:.1f}" for x in np.percentile(values[:, column], points))
                     for column in range(4)]
            print(f"  {label:15s} {detector} {len(rows):5d} | " + " | ".join(cells))


def policy_report(path):
    results = json.load(open(path))
    for result in results:
        s = result["summary"]
        broken = result["name"] in [stream[0] for stream in BROKEN]
        print(f"{result['policy']:8s} {'broken' if broken else 'healthy':8s} {result['name']:20s} "
              f"erased {s['erased_fraction']:.3f} silent {s['silent_failures']} "
              f"errors {s['silent_errors']} lock {s['lock_bits']} resume {s['defect_resume_bits']} "
              f"fails {s['quality_fail']} reinits {s['quality_reinit']} relocks {s['relocks']}")


def lock_report(path):
    """Lock as the end of the last window with a word outside TRACK and HOLD, or of the last
    window whose decisions are 5 % wrong or more, whichever is later, beside the first
    window that leaves unflagged. The stream's last two windows have no aligned bits."""
    for result in json.load(open(path)):
        records = result["records"]
        track = max([w["bit"] for w in records if w["acq"]], default=0)
        wrong = [w["bit"] for w in records[:-2]
                 if w["bit_error_rate"] is None or w["bit_error_rate"] >= LOCK_ERROR_RATE]
        aligned = max(wrong, default=0)
        unflagged = next((w["bit"] for w in records if not w["erase"]), None)
        print(f"{result['name']:20s} track {track:6d} aligned {aligned:6d} lock {max(track, aligned):6d} "
              f"first unflagged {unflagged} measure.py lock_bits {result['summary']['lock_bits']}")


def main():
    reports = {"report": report, "policies": policy_report, "lock": lock_report}
    if len(sys.argv) == 3 and sys.argv[1] in reports:
        reports[sys.argv[1]](sys.argv[2])
        return 0
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--policy", nargs="+", default=["none"], choices=POLICIES)
    parser.add_argument("--set", nargs="*", default=[], help="lqc__field=value overrides")
    parser.add_argument("--proposed", action="store_true", help="the proposed limits and tests")
    parser.add_argument("--limits", nargs="*", default=[], help="field=value over the proposed limits")
    parser.add_argument("--seed-offset", type=int, default=0, help="added to every stream's seed")
    parser.add_argument("--streams", nargs="*", default=None)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--json", required=True)
    args = parser.parse_args()
    overrides = {item.split("=")[0]: int(item.split("=")[1]) for item in args.set}
    streams = HEALTHY + BROKEN + LOCK
    if args.streams:
        streams = [s for s in streams if s[0] in args.streams]
    else:
        streams = HEALTHY + BROKEN
    limits = {**PROPOSED_LIMITS, **{item.split("=")[0]: int(item.split("=")[1]) for item in args.limits}}
    streams = [(name, variant, row, seed + args.seed_offset) for name, variant, row, seed in streams]
    jobs = [(*stream, policy, overrides, limits if args.proposed else None) for policy in args.policy for stream in streams]
    # One job per worker, because the restart policies patch the asymmetry unit's class
    with Pool(min(args.jobs, 3), maxtasksperchild=1) as pool:
        results = pool.map(run_one, jobs, chunksize=1)
    with open(args.json, "w") as out:
        json.dump(results, out)
    for result in results:
        print(result["policy"], result["name"], json.dumps(result["summary"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
