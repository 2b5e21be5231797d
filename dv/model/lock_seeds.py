#!/usr/bin/env python3
"""Lock time of the lock streams on every row, offset sign and seed, on the top model."""

import argparse
import json
import sys
from multiprocessing import Pool

import numpy as np

import accuracy
import gen_case
import measure
from sw_model import channel, formats, timing_loop, top

WINDOW = 256
REACH = 4096
LOCK_LIMIT = 4000
# Threshold decisions at the operating point match about 88 % of the transitions of a
# window at the right offset, and a window at a wrong offset matches under 75 %
ALIGNED_MATCH = 0.8
SCENARIOS = {"+": "lock", "-": "lock_slow"}


class Probe(top.Top):
    """The top model, keeping every decision word that reaches the timing loop."""

    keep_reinit = True

    def run(self, valid, codes, tail=4096):
        self.decisions = []
        return super().run(valid, codes, tail)

    def _decision(self, clock, word):
        self.decisions.append((clock, word.index, word.bits))
        super()._decision(clock, word)

    def _framer_event(self, clock, name, value):
        if name == "reinit" and not self.keep_reinit:
            return
        super()._framer_event(clock, name, value)


def track_entry(model):
    """Clock from which the loop state stays TRACK or HOLD to the end, or None. A hold
    that returns to TRACK is no loss of lock, as in measure.py."""
    states = model.loop.states
    if states[-1][1] not in (timing_loop.TRACK, timing_loop.HOLD):
        return None
    entry = None
    for clock, state in states:
        if state not in (timing_loop.TRACK, timing_loop.HOLD):
            entry = None
        elif entry is None and state == timing_loop.TRACK:
            entry = clock
    return entry


def aligned_from(decisions, transitions):
    """Channel bit from which every window of the loop's decisions sits at the final
    offset, and that offset from decision bit to channel bit."""
    _, nrz = accuracy.unroll([d[1] for d in decisions], [d[2] for d in decisions])
    data = np.concatenate([[0], np.diff(nrz.astype(np.int8)) != 0]).astype(np.int8)
    keep = np.ones(data.size, dtype=bool)
    keep[0] = False
    windows = []
    for first in range(0, data.size - WINDOW + 1, WINDOW):
        offset, score = measure.best_offset(transitions, data, keep, first, WINDOW, -REACH, REACH)
        windows.append((first, offset, score))
    if not windows:
        return None, None
    final = windows[-1][1]
    start = None
    for first, offset, score in windows:
        if offset != final or score < ALIGNED_MATCH:
            start = None
        elif start is None:
            start = first
    if start is None or final is None:
        return None, None
    return start + final, final


def first_unflagged(beats, transitions):
    data, erase, _ = measure.output_bits(beats)
    keep = ~erase
    unerased = np.flatnonzero(keep)
    if not unerased.size:
        return None
    first = int(unerased[0])
    size = min(WINDOW, data.size - first)
    offset, score = measure.best_offset(transitions, data, keep, first, size, -REACH, REACH)
    return None if offset is None else first + offset


def run_stream(row, sign, seed, bits, snr=None, detector=0, fields=None, reinit=True,
               adc_noise=None, amplitude=None):
    chan, config, ready, spec = gen_case.build(SCENARIOS[sign], row, seed, bits)
    if snr is not None or adc_noise is not None or amplitude is not None:
        noise = {"snr_db": snr} if adc_noise is None else {"snr_db": None, "adc_noise": adc_noise}
        level = {} if amplitude is None else {"amplitude": amplitude}
        chan = channel.generate(row, bits, seed, **{**spec["channel"], **noise, **level})
    config.tables[0] = formats.mode_words(row, detect__detector=detector, **(fields or {}))
    model = Probe(config.lines(), ready)
    model.keep_reinit = reinit
    beats = model.run(chan.valid, chan.adc)
    truth = {"transitions": chan.transitions, "nrz": chan.nrz,
             "frame_start": chan.frame_start, "defect": chan.defect}
    result = measure.measure(truth, beats, chan.sampled_bits)
    transitions = chan.transitions[: chan.sampled_bits].astype(np.int8)

    aligned, offset = aligned_from(model.decisions, transitions)
    entry = track_entry(model)
    track = None
    if entry is not None and offset is not None:
        # The state seen from this clock on was set by the word pushed LATENCY clocks before
        clocks = np.array([d[0] for d in model.decisions])
        word = max(int(np.searchsorted(clocks, entry - timing_loop.LATENCY, side="right")) - 1, 0)
        track = 4 * word + offset
    lock = None if track is None or aligned is None else max(track, aligned)
    names = [name for _, name, _ in model.trace.events]
    states = [state for _, state in model.loop.states]
    retries = sum(1 for before, after in zip(states, states[1:])
                  if before == timing_loop.PHASE_ACQ and after == timing_loop.FREQ_ACQ)
    counted = result["output_bits"] * (1.0 - result["erased_fraction"])
    return {
        "row": row, "sign": sign, "seed": seed, "snr": snr, "detector": detector,
        "lock": lock, "track": track, "aligned": aligned,
        "first_unflagged": first_unflagged(beats, transitions),
        "unflagged_from": result["lock_bits"],
        "locks": names.count("lock_acquired"), "losses": names.count("lock_lost"),
        "retries": retries,
        "slips": result["slips"], "silent_errors": result["silent_errors"],
        "misframed": result["misframed"], "unflagged_bits": int(counted),
        "erased_after_lock": result["erased_after_lock"],
    }


def worker(job):
    return run_stream(*job)


def summary(results):
    """Per row and sign: worst and median lock, and the worst stream."""
    table = []
    for row in dict.fromkeys(r["row"] for r in results):
        for sign in SCENARIOS:
            runs = [r for r in results if r["row"] == row and r["sign"] == sign]
            if not runs:
                continue
            locks = [r["lock"] if r["lock"] is not None else float("inf") for r in runs]
            worst = runs[int(np.argmax(locks))]
            table.append({
                "row": row, "sign": sign, "streams": len(runs),
                "worst": worst["lock"], "worst_seed": worst["seed"],
                "median": float(np.median(locks)),
                "late": sum(1 for value in locks if value > LOCK_LIMIT),
                "retries": sum(r["retries"] for r in runs),
                "losses": sum(r["losses"] for r in runs),
                "worst_first_unflagged": worst["first_unflagged"],
                "slips": sum(r["slips"] for r in runs),
                "silent_errors": sum(r["silent_errors"] for r in runs),
            })
    return table


def override(text):
    key, value = text.split("=", 1)
    return key, int(value, 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rows", nargs="+", default=list(formats.FORMATS))
    parser.add_argument("--signs", nargs="+", default=list(SCENARIOS), choices=list(SCENARIOS))
    parser.add_argument("--seeds", type=int, nargs="+", default=list(range(30, 40)))
    parser.add_argument("--bits", type=int, default=20_000)
    parser.add_argument("--snr", type=float, help="SNR in dB instead of the scenario's 26 dB")
    parser.add_argument("--adc-noise", type=float,
                        help="white ADC noise in codes RMS instead of the scenario's SNR")
    parser.add_argument("--amplitude", type=float,
                        help="signal scale of the channel generator (0.5 puts long runs at "
                             "about +/-256 sample units)")
    parser.add_argument("--viterbi", action="store_true", help="select the Viterbi detector")
    parser.add_argument("--set", type=override, nargs="*", default=[], metavar="FIELD=VALUE",
                        help="mode fields of every row, for example tl__kp_acq=11")
    parser.add_argument("--no-reinit", action="store_true",
                        help="drop the lock-quality check's re-inits; its verdicts still erase")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--json", help="write every stream and the summary to this file")
    args = parser.parse_args()

    jobs = [(row, sign, seed, args.bits, args.snr, int(args.viterbi), dict(args.set),
             not args.no_reinit, args.adc_noise, args.amplitude)
            for row in args.rows for sign in args.signs for seed in args.seeds]
    results = []
    with Pool(args.jobs) as pool:
        for result in pool.imap(worker, jobs):
            results.append(result)
            print(" ".join(f"{key} {value}" for key, value in result.items()), flush=True)

    table = summary(results)
    print("row   sign streams  worst (seed)  median  late  retries  losses  first unflagged  slips  "
          "silent")
    for line in table:
        print(f"{line['row']:5} {line['sign']:>4} {line['streams']:7} {line['worst']!s:>6} "
              f"({line['worst_seed']})  {line['median']:7.0f} {line['late']:5} {line['retries']:8} "
              f"{line['losses']:7} {line['worst_first_unflagged']!s:>16} {line['slips']:6} "
              f"{line['silent_errors']:7}")
    if args.json:
        with open(args.json, "w") as out:
            json.dump({"streams": results, "summary": table}, out, indent=1)
    failed = any(r["lock"] is None or r["lock"] > LOCK_LIMIT or r["slips"] or r["silent_errors"]
                 for r in results)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
