#!/usr/bin/env python3
"""Viterbi accuracy against the floating-point MLSE, and asymmetry sweeps."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

from sw_model import channel, formats, mlse, regs, timing_loop, top

GOAL_BER = 1e-4
MARGIN_DB = 0.5
SETTLE_BITS = 20_000
EDGE_BITS = 600
MIN_ERRORS = 100
CURVE_ROW = "DVD8"
# Channel phase that puts the free-running NCO's instants on the bit edges (PR(a,b,b,a))
# or bit centres (PR(a,b,a)): the centre of the range of phases, in steps of 0.02, where
# the threshold detector's error rate at 11 dB is lowest (80,000 bits, seed 7) with the
# recommended FIRs of one sample delay
IDEAL_PHASE = {"DVD8": 0.62, "BD4": 0.31, "ARC": 0.41}
CLOSED_OFFSET = 0.002
MODULATION_PERIOD = 50_000


class Recorder(top.Top):
    """The top model that keeps the Viterbi and threshold words meeting at the detector
    select. With open_loop the NCO control words are dropped, so the NCO runs free at the
    programmed period."""

    def __init__(self, config_lines, ready=None, open_loop=False):
        super().__init__(config_lines, ready)
        self.open_loop = open_loop

    def run(self, valid, codes, tail=4096):
        self.viterbi_words = []
        self.threshold_words = []
        return super().run(valid, codes, tail)

    def _deliver(self, clock, kind, sequence, word, created):
        if self._alive(kind, created, clock):
            if kind == top.VITERBI:
                self.viterbi_words.append(word)
            elif kind == top.THRESHOLD:
                self.threshold_words.append(word)
        super()._deliver(clock, kind, sequence, word, created)

    def _decision(self, clock, word):
        if self.open_loop:
            self.interp.nco_ctrl = lambda *_: None
            # A loop without control of the NCO never reaches TRACK, and its no-progress
            # timer would restart every adaptive loop each few thousand bits, so its verdicts
            # are dropped
            self.loop._enter = self._enter_without_timeout
        super()._decision(clock, word)

    def _enter_without_timeout(self, clock, index, counts=None, timeout=0):
        timing_loop.TimingLoop._enter(self.loop, clock, index, counts, 0)


ViterbiTop = Recorder


def lock_stream(scenario, row, seed, bits, detector):
    """measure.py figures of a lock stream through the top model with the threshold
    detector (0) or the Viterbi detector (1) selected."""
    import gen_case
    import measure

    chan, config, ready, _ = gen_case.build(scenario, row, seed, bits)
    config.tables[0] = formats.mode_words(row, detect__detector=detector)
    model = ViterbiTop(config.lines(), ready)
    words = model.run(chan.valid, chan.adc)
    truth = {"transitions": chan.transitions, "nrz": chan.nrz, "frame_start": chan.frame_start,
             "defect": chan.defect}
    return measure.measure(truth, words, chan.sampled_bits, model.trace.decisions)


def _streams(chan, freeze_levels, loop="open", fields=None):
    """Viterbi and threshold bits of the top model on one stream, with the Viterbi
    detector selected and the row's own mode table."""
    config = regs.Config()
    config.tables[0] = formats.mode_words(chan.row, detect__detector=1, **(fields or {}))
    if freeze_levels:
        config.regs.append(("ADAPT_CTRL", regs.ADAPT_LEVEL_FREEZE))
    model = Recorder(config.lines(), open_loop=loop == "open")
    model.run(chan.valid, chan.adc)
    events = [name for _, name, _ in model.trace.events]
    lock = {"locks": events.count("lock_acquired"), "losses": events.count("lock_lost")}
    vit = unroll([w.index for w in model.viterbi_words], [w.bits for w in model.viterbi_words])
    thr = unroll([w.index for w in model.threshold_words], [w.bits for w in model.threshold_words])
    return vit, thr, model.viterbi, lock


def unroll(indices, masks):
    """Per-bit arrays (unwrapped index, bit) of a list of four-bit words."""
    indices = np.asarray(indices, dtype=np.int64)
    masks = np.asarray(masks, dtype=np.int64)
    if indices.size == 0:
        return np.zeros(0, dtype=np.int64), np.zeros(0, dtype=np.uint8)
    step = np.diff(indices) & 0xFFFF
    base = np.concatenate([[indices[0]], indices[0] + np.cumsum(step)])
    lanes = np.arange(4)
    bit_index = (base[:, None] + lanes[None, :]).reshape(-1)
    bits = ((masks[:, None] >> lanes[None, :]) & 1).astype(np.uint8).reshape(-1)
    return bit_index, bits


def align(bit_index, bits, nrz, span=4096, reach=4096):
    """Offset from bit index to channel bit, by the best match over a window after the
    settling time."""
    start = np.searchsorted(bit_index, bit_index[0] + SETTLE_BITS)
    window = slice(start, start + span)
    best, offset = -1, 0
    for shift in range(-reach, reach + 1):
        position = bit_index[window] + shift
        keep = (position >= 0) & (position < nrz.size)
        score = int(np.sum(bits[window][keep] == nrz[position[keep]]))
        if score > best:
            best, offset = score, shift
    return offset


def errors_after_settle(bit_index, bits, nrz, offset, sampled):
    position = bit_index + offset
    keep = (position >= SETTLE_BITS) & (position < sampled - EDGE_BITS)
    wrong = bits[keep] != nrz[position[keep]]
    return mlse.Errors(int(keep.sum()), int(wrong.sum()))


def measure_stream(row, bits, seed, snr_db, asymmetry=0.0, freeze_levels=False, floats=True,
                   loop="open", offset=CLOSED_OFFSET, modulation=0.0, fields=None):
    """Error counts of the bit-true Viterbi and threshold paths and of the float MLSE and
    float slicer on one stream. The open loop has no frequency offset and the ideal
    phase, and the closed loop the given offset and sinusoidal rate modulation. fields
    overrides the row's mode entry."""
    if loop == "open":
        chan = channel.generate(row, bits, seed, snr_db=snr_db, asymmetry=asymmetry,
                                phase=IDEAL_PHASE[row])
    else:
        chan = channel.generate(row, bits, seed, snr_db=snr_db, asymmetry=asymmetry,
                                freq_offset=offset, modulation=modulation,
                                modulation_period=MODULATION_PERIOD, phase=0.3)
    cfg = formats.mode_cfg(row, **(fields or {}))
    (vit_index, vit_bits), (thr_index, thr_bits), detector, lock = _streams(chan, freeze_levels, loop,
                                                                            fields)
    nrz = chan.nrz
    result = {}
    if vit_index.size:
        # Each detector is lined up with the truth on its own, and the difference between
        # the two offsets is reported, because the detector select needs it to be zero
        offset = align(thr_index, thr_bits, nrz)
        vit_offset = align(vit_index, vit_bits, nrz)
        result["viterbi"] = errors_after_settle(vit_index, vit_bits, nrz, vit_offset, chan.sampled_bits)
        result["threshold"] = errors_after_settle(thr_index, thr_bits, nrz, offset, chan.sampled_bits)
        result["index_skew"] = offset - vit_offset
    result["levels"] = list(detector.levels)
    result.update(lock)
    result["spread"] = detector.spread
    if floats:
        decided, _ = mlse.detect(chan, cfg)
        keep = slice(SETTLE_BITS, chan.sampled_bits - EDGE_BITS)
        result["mlse"] = mlse.Errors(decided[keep].size, int(np.sum(decided[keep] != nrz[keep])))
        sliced = mlse.threshold(chan, cfg)
        result["float_threshold"] = mlse.Errors(sliced[keep].size, int(np.sum(sliced[keep] != nrz[keep])))
    return result


def curve(row, snrs, bits, seed, max_bits=None, asymmetry=0.0, report=None, loop="open",
          offset=CLOSED_OFFSET, modulation=0.0):
    """Error counts against SNR. Streams of bits are added, with a new seed each, until
    MIN_ERRORS errors are seen by both detectors or max_bits is reached."""
    table = []
    for snr in snrs:
        totals = {}
        used = 0
        run = 0
        while True:
            result = measure_stream(row, bits, seed + run, snr, asymmetry, loop=loop,
                                    offset=offset, modulation=modulation)
            for name in ("viterbi", "mlse", "threshold", "float_threshold"):
                totals[name] = totals.get(name, mlse.Errors(0, 0)) + result[name]
            for name in ("locks", "losses"):
                if name in result:
                    totals[name] = totals.get(name, 0) + result[name]
            used += bits
            run += 1
            done = min(totals["viterbi"].errors, totals["mlse"].errors) >= MIN_ERRORS
            if done or max_bits is None or used + bits > max_bits:
                break
        table.append((snr, totals))
        if report:
            report(snr, totals)
    return table


def margin_at_goal(table, bounds=False):
    """Gap in dB between the model and the MLSE where they cross the goal BER. With
    bounds, the upper 95 % limit of the model's rate against the lower one of the MLSE's,
    which gives the largest gap that the counts allow."""
    snrs = [snr for snr, _ in table]
    if bounds:
        model_rates = [t["viterbi"].interval()[1] for _, t in table]
        bound_rates = [t["mlse"].interval()[0] for _, t in table]
    else:
        model_rates = [t["viterbi"].rate for _, t in table]
        bound_rates = [t["mlse"].rate for _, t in table]
    model = mlse.interpolate_snr(snrs, model_rates, GOAL_BER)
    bound = mlse.interpolate_snr(snrs, bound_rates, GOAL_BER)
    if model is None or bound is None:
        return None, model, bound
    return model - bound, model, bound


def sweep(row, asymmetries, bits, seed, snr_db):
    rows = []
    for asymmetry in asymmetries:
        adaptive = measure_stream(row, bits, seed, snr_db, asymmetry)
        frozen = measure_stream(row, bits, seed, snr_db, asymmetry, freeze_levels=True, floats=False)
        rows.append((asymmetry, adaptive, frozen))
    return rows


def show(errors):
    low, high = errors.interval()
    return f"{errors.rate:.2e} ({errors.errors} of {errors.bits}, 95 % {low:.1e} to {high:.1e})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("what", choices=("curve", "sweep", "lock"))
    parser.add_argument("--row", default=CURVE_ROW)
    parser.add_argument("--bits", type=int, default=200_000, help="bits per stream")
    parser.add_argument("--max-bits", type=int, default=2_000_000, help="bits per point at most")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--snr", type=float, nargs="+", default=[9.0, 10.0, 11.0, 12.0, 13.0])
    parser.add_argument("--asymmetry", type=float, nargs="+",
                        default=[-0.375, -0.25, -0.125, 0.0, 0.125, 0.25, 0.375])
    parser.add_argument("--scenario", default="lock", help="gen_case.py stream for lock")
    parser.add_argument("--loop", choices=("open", "closed"), default="open",
                        help="free-running NCO at the ideal phase, or the timing loop closed")
    parser.add_argument("--offset", type=float, default=CLOSED_OFFSET,
                        help="frequency offset of the closed loop")
    parser.add_argument("--modulation", type=float, default=0.0,
                        help="sinusoidal rate modulation of the closed loop, period 50,000 bits")
    parser.add_argument("--json", help="write the figures to this file")
    args = parser.parse_args()

    figures = {"what": args.what, "row": args.row, "seed": args.seed, "bits": args.bits}
    failed = False
    if args.what == "curve":
        figures["points"] = []

        def report(snr, totals):
            lock = f"  lock acquired {totals['locks']}, lost {totals['losses']}" if "locks" in totals else ""
            print(f"{snr:5.1f} dB  model {show(totals['viterbi'])}  mlse {show(totals['mlse'])}"
                  f"  threshold {show(totals['threshold'])}{lock}", flush=True)
            figures["points"].append({"snr": snr, **{k: [v.errors, v.bits] if isinstance(v, mlse.Errors) else v
                                                     for k, v in totals.items()}})

        table = curve(args.row, args.snr, args.bits, args.seed, args.max_bits, report=report,
                      loop=args.loop, offset=args.offset, modulation=args.modulation)
        margin, model, bound = margin_at_goal(table)
        figures.update(margin_db=margin, model_db=model, mlse_db=bound)
        if margin is None:
            print("the curves do not cross a BER of 1e-4 inside the SNR range")
            failed = True
        else:
            worst, _, _ = margin_at_goal(table, bounds=True)
            worst_text = f"{worst:.2f} dB" if worst is not None else "not found"
            print(f"BER 1e-4: model {model:.2f} dB, mlse {bound:.2f} dB, gap {margin:.2f} dB "
                  f"(at the 95 % limits {worst_text})")
            figures["worst_margin_db"] = worst
            failed = margin > MARGIN_DB
    elif args.what == "lock":
        figures["points"] = []
        for detector, name in ((0, "threshold"), (1, "viterbi")):
            result = lock_stream(args.scenario, args.row, args.seed, args.bits, detector)
            keep = {k: result[k] for k in ("lock_bits", "slips", "silent_errors", "misframed")}
            print(f"{name:9s} " + ", ".join(f"{k} {v}" for k, v in keep.items()), flush=True)
            figures["points"].append({"detector": name, **keep})
            failed = failed or keep["slips"] != 0 or keep["silent_errors"] != 0
    else:
        figures["points"] = []
        for asymmetry in args.asymmetry:
            (_, adaptive, frozen), = sweep(args.row, [asymmetry], args.bits, args.seed, args.snr[0])
            print(f"{asymmetry:+.2f}  adaptive {show(adaptive['viterbi'])}  frozen {show(frozen['viterbi'])}"
                  f"  threshold {show(adaptive['threshold'])}  mlse {show(adaptive['mlse'])}", flush=True)
            figures["points"].append({
                "asymmetry": asymmetry,
                "adaptive": [adaptive["viterbi"].errors, adaptive["viterbi"].bits],
                "frozen": [frozen["viterbi"].errors, frozen["viterbi"].bits],
                "threshold": [adaptive["threshold"].errors, adaptive["threshold"].bits],
                "mlse": [adaptive["mlse"].errors, adaptive["mlse"].bits],
                "levels": adaptive["levels"],
            })
    if args.json:
        Path(args.json).parent.mkdir(parents=True, exist_ok=True)
        with open(args.json, "w") as out:
            json.dump(figures, out, indent=1)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
