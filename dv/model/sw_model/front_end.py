"""Front end: offset, gain, decimation and FIR, vectorized over the stream."""

from dataclasses import dataclass

import numpy as np

from .words import SampleWord

LATENCY = 6
SAMPLE_MIN = -512
SAMPLE_MAX = 511
DECIM = (1, 2, 4, 8)
FRESH_SAMPLES = 14  # outputs of a restart segment that reach back into the zero FIR history


@dataclass
class Segment:
    """ADC words accepted in [start, stop) after a restart; outputs kept up to clock stop."""

    start: int
    stop: int
    fe: object  # working copy at the restart (fe_cfg)


def gain_stage(codes, gain, offset):
    x = codes.astype(np.int64) - 128
    p = (x - offset) * gain
    return np.clip((p + 8) >> 4, SAMPLE_MIN, SAMPLE_MAX)


def decimate(samples, decim):
    if decim == 1:
        return samples
    shift = decim.bit_length() - 1
    sums = samples[: samples.size // decim * decim].reshape(-1, decim).sum(axis=1)
    return (sums + decim // 2) >> shift


def fir(averages, coef_sets):
    """FIR over one segment with coefficient sets that change at sample-word boundaries.

    coef_sets is a list of (first sample word, coefficients) in order.
    """
    out = np.empty(averages.size, dtype=np.int64)
    padded = np.concatenate([np.zeros(14, dtype=np.int64), averages])
    bounds = [w * 4 for w, _ in coef_sets] + [averages.size]
    for (_, coef), lo, hi in zip(coef_sets, bounds, bounds[1:]):
        lo, hi = min(lo, averages.size), min(hi, averages.size)
        if hi <= lo:
            continue
        window = padded[lo : hi + 14]
        acc = np.convolve(window, np.asarray(coef, dtype=np.int64), mode="valid")
        out[lo:hi] = acc
    return np.clip((out + 128) >> 8, SAMPLE_MIN, SAMPLE_MAX)


def fresh_masks(count):
    """fresh lane masks of the first count sample words of a segment."""
    numbers = np.arange(count)[:, None] * 4 + np.arange(4)[None, :]
    return ((numbers < FRESH_SAMPLES) << np.arange(4)).sum(axis=1)


def run_segment(clocks, codes, fe, switches=()):
    """One restart segment. clocks holds the clock of every accepted ADC word.

    switches is a list of (clock, fe_cfg) fe_switch pulses inside the segment.
    Returns (output clocks, samples (words, 4), fresh masks).
    """
    decim = DECIM[fe.decim]
    words = clocks.size
    gain = np.full(words, fe.gain, dtype=np.int64)
    offset = np.full(words, fe.offset, dtype=np.int64)
    coef_sets = [(0, fe.coef)]
    for clock, new in switches:
        first = int(np.searchsorted(clocks, clock))
        gain[first:] = new.gain
        offset[first:] = new.offset
        coef_sets.append((first // decim, new.coef))

    samples = gain_stage(codes, gain[:, None], offset[:, None]).reshape(-1)
    averages = decimate(samples, decim)
    count = averages.size // 4
    averages = averages[: count * 4]
    filtered = fir(averages, coef_sets).reshape(-1, 4)
    out_clocks = clocks[np.arange(count) * decim + decim - 1] + LATENCY if count else np.zeros(0, dtype=np.int64)
    return out_clocks, filtered, fresh_masks(count)


class FrontEnd:
    """The whole stream, split into restart segments, recomputed when a switch arrives."""

    def __init__(self, valid, codes, segments):
        self.valid = np.asarray(valid, dtype=bool)
        self.codes = np.asarray(codes, dtype=np.uint8)
        self.segments = list(segments)
        self.end = self.segments[-1].stop
        self.switches = []
        self.cache = {}
        self._compute()

    def _compute(self):
        all_clocks, all_samples, all_fresh = [], [], []
        accepted = np.flatnonzero(self.valid)
        for segment in self.segments:
            lo = np.searchsorted(accepted, segment.start)
            hi = np.searchsorted(accepted, segment.stop)
            clocks = accepted[lo:hi]
            inside = [(c, fe) for c, fe in self.switches if segment.start < c < segment.stop]
            key = (segment.start, segment.stop, id(segment.fe), tuple(c for c, _ in inside))
            if key not in self.cache:
                self.cache[key] = run_segment(clocks, self.codes[clocks], segment.fe, inside)
            out_clocks, samples, fresh = self.cache[key]
            keep = out_clocks <= segment.stop
            all_clocks.append(out_clocks[keep])
            all_samples.append(samples[keep])
            all_fresh.append(fresh[keep])
        self.clocks = np.concatenate(all_clocks) if all_clocks else np.zeros(0, dtype=np.int64)
        self.samples = np.concatenate(all_samples) if all_samples else np.zeros((0, 4), dtype=np.int64)
        self.fresh = np.concatenate(all_fresh) if all_fresh else np.zeros(0, dtype=np.int64)

    def soft_reset(self, clock):
        """soft_rst_i rises in this clock: no word is accepted from here on."""
        last = self.segments[-1]
        last.stop = min(last.stop, clock)
        self._compute()

    def restart(self, clock, fe):
        """load_active or switch_now in this clock, with the copy it loads."""
        last = self.segments[-1]
        last.stop = min(last.stop, clock)
        self.segments.append(Segment(clock, self.end, fe))
        self._compute()

    def fe_switch(self, clock, fe):
        """fe_switch_i in this clock, with the pending entry's fe fields."""
        if any(segment.start == clock for segment in self.segments):
            return
        self.switches.append((clock, fe))
        self._compute()

    def words_after(self, clock):
        """Position of the first sample word with a clock above the given one."""
        return int(np.searchsorted(self.clocks, clock, side="right"))

    def word(self, position):
        samples = tuple(int(v) for v in self.samples[position])
        return int(self.clocks[position]), SampleWord(1, samples, int(self.fresh[position]))


def clip_counts(valid, codes):
    """clip_o of every clock (already delayed by one clock)."""
    hits = ((codes == 0) | (codes == 255)).sum(axis=1) * np.asarray(valid, dtype=bool)
    return np.concatenate([[0], hits[:-1]])


def run(valid, codes, cfg):
    """Sample words of a stream with one load_active at clock 0 and no switch."""
    valid = np.asarray(valid, dtype=bool)
    fe = FrontEnd(valid, codes, [Segment(0, valid.size + 64, cfg.fe)])
    return fe.clocks, fe.samples
