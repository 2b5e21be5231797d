"""Floating-point MLSE bound: ideal-timing samples, least-squares PR equalizer, float Viterbi."""

from dataclasses import dataclass

import numpy as np
from scipy import linalg, stats

from . import float_ref
from .front_end import DECIM

# Six NRZ states of three bits, oldest bit first, with no isolated bit in the middle
STATES = ((0, 0, 0), (0, 0, 1), (0, 1, 1), (1, 1, 1), (1, 1, 0), (1, 0, 0))
EQ_TAPS = 11
TRAIN_BITS = 20_000
BLOCK_BITS = 4096
OVERLAP_BITS = 96


def branches():
    """The ten four-bit branches as (from_state, to_state, bits)."""
    index = {state: n for n, state in enumerate(STATES)}
    table = []
    for start in STATES:
        for bit in (0, 1):
            end = start[1:] + (bit,)
            if end in index:
                table.append((index[start], index[end], start + (bit,)))
    return table


BRANCHES = branches()


def target_levels(target, a, b):
    """Ideal level of each branch. PR(a,b,a) uses the last three bits."""
    levels = []
    for _, _, bits in BRANCHES:
        x = [2.0 * bit - 1.0 for bit in bits]
        if target:
            levels.append(a * x[0] + b * x[1] + b * x[2] + a * x[3])
        else:
            levels.append(a * x[1] + b * x[2] + a * x[3])
    return np.array(levels)


def ideal_samples(chan, cfg):
    """Front end in floating point and parabolic interpolation at the true sampling
    instants: bit centres for PR(a,b,a), leading bit edges for PR(a,b,b,a)."""
    decim = DECIM[cfg.fe.decim]
    x = float_ref.front_end(chan.valid, chan.adc, cfg)
    taps = np.flatnonzero(cfg.fe.coef)
    delay = (taps.min() + taps.max()) / 2.0 if taps.size else 0.0
    centre = chan.bit_time[: chan.sampled_bits] / decim - (decim - 1) / (2.0 * decim) + delay
    if cfg.detect.target:
        half = np.diff(centre).mean() / 2.0
        centre = centre - half
    return float_ref.parabolic(x, centre)


def pr_reference(nrz, target, a, b):
    """Target output at every sample, aligned with the sample of the same bit."""
    x = 2.0 * nrz.astype(float) - 1.0
    pad = np.concatenate([[x[0]] * 2, x, [x[-1]] * 2])
    if target:
        return a * pad[:-4] + b * pad[1:-3] + b * pad[2:-2] + a * pad[3:-1]
    return a * pad[1:-3] + b * pad[2:-2] + a * pad[3:-1]


def design_equalizer(samples, reference, taps=EQ_TAPS, first=200, count=TRAIN_BITS):
    """Least-squares FIR with its centre tap on the current sample."""
    half = taps // 2
    end = min(samples.size - half, first + count)
    rows = np.arange(first, end)
    matrix = np.stack([samples[rows + half - k] for k in range(taps)], axis=1)
    coef, *_ = linalg.lstsq(matrix, reference[rows])
    return coef


def equalize(samples, coef):
    half = coef.size // 2
    padded = np.concatenate([np.zeros(half), samples, np.zeros(half)])
    return np.convolve(padded, coef, mode="valid")


def viterbi(values, levels, block=BLOCK_BITS, overlap=OVERLAP_BITS):
    """Float Viterbi with squared-error metrics. The branch ending in bit n is compared
    with the value of bit n - 1, so decision n needs value n - 1. Independent blocks are
    run side by side with an overlap on each side that is thrown away, which leaves the
    result of one long run apart from the rare path that has not merged in the overlap."""
    count = values.size + 1
    blocks = -(-count // block)
    steps = block + 2 * overlap
    padded = np.full(blocks * block + 2 * overlap + 1, np.nan)
    padded[overlap + 1 : overlap + 1 + values.size] = values
    starts = np.arange(blocks) * block
    window = padded[starts[:, None] + np.arange(steps)[None, :]]
    metric_all = (window[:, :, None] - levels[None, None, :]) ** 2
    metric_all = np.nan_to_num(metric_all, nan=0.0)

    sources = np.array([s for s, _, _ in BRANCHES])
    ends = np.array([e for _, e, _ in BRANCHES])
    into = [np.flatnonzero(ends == state) for state in range(len(STATES))]
    width = max(len(group) for group in into)
    pick = np.array([list(group) + [group[0]] * (width - len(group)) for group in into])

    metric = np.zeros((blocks, len(STATES)))
    choice = np.empty((steps, blocks, len(STATES)), dtype=np.int8)
    for step in range(steps):
        candidate = metric[:, sources[pick]] + metric_all[:, step, pick]
        best = np.argmin(candidate, axis=2)
        choice[step] = pick[np.arange(len(STATES))[None, :], best]
        metric = np.take_along_axis(candidate, best[:, :, None], axis=2)[:, :, 0]
        metric -= metric.min(axis=1, keepdims=True)

    state = np.argmin(metric, axis=1)
    decided = np.empty((blocks, steps), dtype=np.uint8)
    rows = np.arange(blocks)
    last_bit = np.array([bits[3] for _, _, bits in BRANCHES], dtype=np.uint8)
    for step in range(steps - 1, -1, -1):
        branch = choice[step, rows, state]
        decided[:, step] = last_bit[branch]
        state = sources[branch]
    return decided[:, overlap : overlap + block].reshape(-1)[: values.size]


@dataclass
class Errors:
    bits: int
    errors: int

    @property
    def rate(self):
        return self.errors / self.bits if self.bits else float("nan")

    def interval(self, confidence=0.95):
        """Clopper-Pearson interval of the rate."""
        tail = (1.0 - confidence) / 2.0
        low = stats.beta.ppf(tail, self.errors, self.bits - self.errors + 1) if self.errors else 0.0
        high = stats.beta.ppf(1.0 - tail, self.errors + 1, self.bits - self.errors)
        return float(low), float(high)

    def __add__(self, other):
        return Errors(self.bits + other.bits, self.errors + other.errors)


def count_errors(decided, nrz, skip=200):
    """NRZ errors, leaving out skip bits at each end."""
    size = min(decided.size, nrz.size)
    wrong = decided[skip : size - skip] != nrz[skip : size - skip]
    return Errors(int(wrong.size), int(wrong.sum()))


def detect(chan, cfg, taps=EQ_TAPS):
    """Float MLSE decisions of a stream: the equalizer is trained on the truth of the
    first TRAIN_BITS bits and the Viterbi uses the ideal levels of the target."""
    a, b = float(cfg.detect.level_a), float(cfg.detect.level_b)
    target = cfg.detect.target
    samples = ideal_samples(chan, cfg)
    nrz = chan.nrz[: samples.size]
    coef = design_equalizer(samples, pr_reference(nrz, target, a, b), taps)
    values = equalize(samples, coef)
    return viterbi(values, target_levels(target, a, b)), coef


def threshold(chan, cfg):
    """Plain slicer at ideal timing, for comparison."""
    return float_ref.detect(chan, cfg)


def interpolate_snr(snrs, rates, goal):
    """SNR at which the rate crosses goal, by linear interpolation of log10(rate)."""
    snrs = np.asarray(snrs, dtype=float)
    rates = np.asarray(rates, dtype=float)
    for n in range(snrs.size - 1):
        high, low = rates[n], rates[n + 1]
        if high >= goal >= low and high > 0 and low > 0:
            span = np.log10(high) - np.log10(low)
            part = (np.log10(high) - np.log10(goal)) / span if span else 0.0
            return float(snrs[n] + part * (snrs[n + 1] - snrs[n]))
    return None
