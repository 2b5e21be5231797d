#!/usr/bin/env python3
"""Residuals of the selected detector per lock-quality window, on healthy and faulty streams."""

import argparse
import json
import sys
from multiprocessing import Pool

import numpy as np

import gen_case
import lqc_calib
import measure
from sw_model import lqc, top

BITS = 20000
VITERBI_ON = {"detect__detector": 1}
# Streams that must pass after settling: marks 10 % long and short at the recommended
# shifts, and clean and noisy streams on every row
HEALTHY = [(f"{variant}_{row}", variant, row, seed)
           for variant, seed in (("asym_pos_bypass_cross", 75), ("asym_neg_bypass_cross", 79),
                                 ("asym_pos_limit_cross", 72), ("asym_neg_limit_cross", 76),
                                 ("clean", 8), ("noisy", 7))
           for row in ("CD8", "DVD4", "DVD8", "BD2", "BD4", "ARC")]
# A baseline 20 units off (a DC step with the baseline loop open) and a DC step of 40 units
# at good SNR with the loop at the recommended shifts
FAULTY = [(f"{variant}_{row}", variant, row, seed)
          for variant, seed in (("dc_open_5", 82), ("asym_dc_step_bypass_cross", 77))
          for row in ("DVD8", "BD4", "ARC")]


# Window after which --settle re-initializes every loop once, about bit 10,000
FORCED_WINDOW = 80


class Recorder(lqc.QualityCheck):
    """The check with its escalation off, recording every closed window."""

    record_only = True
    force_reinit = False
    forced_index = None

    def __init__(self, cfg=None):
        super().__init__(cfg)
        self.records = []
        self.clock = None

    def push(self, clock, word, residual, adeq_error, branch_error=None):
        if self.first is None:
            self.clock = clock
            self.lms = [0, 0, 0]
        if adeq_error is not None:
            used = adeq_error.used & ~word.erase
            for lane in range(lqc.LANES):
                if (used >> lane) & 1:
                    error = adeq_error.error[lane]
                    self.lms[0] += error
                    self.lms[1] += min(abs(error), lqc.ERROR_CLIP) ** 2
                    self.lms[2] += 1
        verdict, reinit = super().push(clock, word, residual, adeq_error, branch_error)
        if verdict is not None:
            first, last, judged, failed, erase, sums = self.windows[-1]
            self.records.append({"clock": self.clock, "last_clock": clock, "judged": judged,
                                 "failed": list(failed), "erase": erase, "sums": list(sums), "lms": list(self.lms),
                                 "acq": not judged and sums[2] > 0, "detector": self.copy.detector})
        return verdict, reinit

    def _escalate(self, clock, word, failed):
        if self.record_only:
            return None
        return super()._escalate(clock, word, failed)

    def _close(self, clock, word, copy):
        verdict, reinit = super()._close(clock, word, copy)
        if self.force_reinit and len(self.windows) == FORCED_WINDOW:
            reinit = lqc.AdaptReinit(1, 1, 1, 1, (word.index + lqc.REINIT_LEAD_BITS) & lqc.INDEX_MASK)
            self.forced_index = reinit.index
        return verdict, reinit


def run_one(job):
    name, variant, row, seed, detector, record_only, settle = job
    Recorder.record_only = record_only
    Recorder.force_reinit = settle
    lqc.QualityCheck = Recorder
    if variant.startswith("dc_open_"):
        gen_case.DC_STEP_CODES = int(variant.rsplit("_", 1)[1])
        gen_case.VARIANTS[variant] = ("asym_dc_step", lqc_calib.OPEN_LOOP)
    base, fields = gen_case.VARIANTS.get(variant, (variant, {}))
    gen_case.VARIANTS["_run"] = (base, {**fields, **({"detect__detector": detector})})
    chan, config, ready, spec = gen_case.build("_run", row, seed, BITS)
    model = top.Top(config.lines(), ready)
    words = model.run(chan.valid, chan.adc)
    truth = {"transitions": chan.transitions, "defect": chan.defect,
             "frame_start": chan.frame_start}
    result = measure.measure(truth, words, chan.sampled_bits, model.trace.decisions)
    records = model.check.records
    lqc_calib.label_windows(model, chan, truth, words, records)
    step_clock = spec["dc_step"]["clock"] if "dc_step" in spec else None
    for record in records:
        record["after_step"] = step_clock is not None and record["clock"] >= step_clock
    events = [event for _, event, _ in model.trace.events]
    summary = {key: result.get(key) for key in ("erased_fraction", "lock_bits", "silent_errors",
                                                 "silent_failures", "first_unflagged_bits",
                                                 "misframed_unflagged")}
    summary.update({event: events.count(event) for event in
                    ("quality_fail", "quality_reinit", "quality_restart", "lock_lost")})
    if settle:
        summary["settle_words"] = settle_words(model.check)
    return {"name": name, "detector": detector, "records": records, "summary": summary}


def settle_words(check):
    """Words from the forced re-init to the end of the first judged window after it that
    passes every test, or None."""
    forced = check.forced_index
    for first, last, judged, failed, _, _ in check.windows[FORCED_WINDOW:]:
        if judged and not failed and lqc.sd(first, forced) >= 0:
            return (lqc.sd(last, forced) + 1) // lqc.LANES
    return None


def report(path):
    results = json.load(open(path))
    table = {}
    for result in results:
        faulty = result["name"].startswith(("dc_open", "asym_dc_step"))
        for record in result["records"]:
            s1, s2, n = record["sums"][:3]
            n_mean = record["sums"][6]
            if not record["judged"] or record.get("near_defect"):
                continue
            if faulty and not record["after_step"]:
                continue
            rate = record["bit_error_rate"]
            label = "faulty" if faulty else "healthy"
            table.setdefault((label, result["detector"]), []).append(
                (abs(s1) / max(n_mean, 1), s2 / n, rate if rate is not None else -1))
    for (label, detector), rows in sorted(table.items()):
        values = np.array(rows)
        points = [50, 99, 99.9, 100] if label == "healthy" else [0, 1, 10, 50]
        cells = [" ".join(f"{x:.1f}" for x in np.percentile(values[:, column], points))
                 for column in range(2)]
        print(f"{label:8s} detector {detector} windows {len(rows):5d} | mean {cells[0]} | "
              f"mean square {cells[1]}")


def main():
    if len(sys.argv) == 3 and sys.argv[1] == "report":
        report(sys.argv[2])
        return 0
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--record-only", action="store_true", help="no re-init or restart")
    parser.add_argument("--settle", action="store_true",
                        help="re-init every loop once and measure the words until a window passes")
    parser.add_argument("--streams", nargs="*", default=None)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--json", required=True)
    args = parser.parse_args()
    streams = HEALTHY + FAULTY
    if args.streams:
        streams = [stream for stream in streams if stream[0] in args.streams]
    if args.settle:
        streams = HEALTHY
    jobs = [(*stream, detector, args.record_only, args.settle) for stream in streams
            for detector in (0, 1)]
    with Pool(args.jobs, maxtasksperchild=1) as pool:
        results = pool.map(run_one, jobs, chunksize=1)
    with open(args.json, "w") as out:
        json.dump(results, out)
    for result in results:
        print(result["name"], result["detector"], json.dumps(result["summary"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
