"""Floating-point reference path: SciPy front end, ideal-timing interpolation, slicer."""

import numpy as np
from scipy import signal

from .front_end import DECIM


def front_end(valid, codes, cfg):
    """Gain, offset, decimation and FIR in floating point, at the decimated rate."""
    fe = cfg.fe
    decim = DECIM[fe.decim]
    x = (codes[np.asarray(valid, dtype=bool)].reshape(-1).astype(float) - 128.0 - fe.offset)
    x *= fe.gain / 16.0
    x = x[: x.size // decim * decim].reshape(-1, decim).mean(axis=1)
    return signal.lfilter(np.asarray(fe.coef, dtype=float) / 256.0, [1.0], x)


def parabolic(x, position):
    """Farrow parabolic interpolation (alpha 1/2) at fractional sample positions."""
    m = np.floor(position).astype(np.int64) + 1
    mu = m - position  # fraction before sample m
    m = np.clip(m, 2, x.size - 2)
    x0, x1, x2, x3 = x[m - 2], x[m - 1], x[m], x[m + 1]
    t = 1.0 - mu
    a = 0.5 * (x3 - x2 - x1 + x0)
    b = 0.5 * (-x3 + 3.0 * x2 - x1 - x0)
    return x1 + t * (t * a + b)


def detect(chan, cfg):
    """NRZ decisions of the float path, sampled at the true bit instants."""
    decim = DECIM[cfg.fe.decim]
    x = front_end(chan.valid, chan.adc, cfg)
    taps = np.flatnonzero(cfg.fe.coef)
    delay = (taps.min() + taps.max()) / 2.0 if taps.size else 0.0
    centre = chan.bit_time[: chan.sampled_bits] / decim - (decim - 1) / (2.0 * decim) + delay
    if cfg.detect.target:
        # PR(a,b,b,a): samples on bit edges, decisions on the mid-points
        half = np.diff(centre).mean() / 2.0 if centre.size > 1 else 0.0
        edges = parabolic(x, centre - half)
        values = 0.5 * (edges + np.append(edges[1:], edges[-1]))
    else:
        values = parabolic(x, centre)
    return (values >= 0).astype(np.uint8)


def bit_error_rate(chan, cfg, skip=200):
    decided = detect(chan, cfg)
    truth = chan.nrz[: decided.size]
    return float(np.mean(decided[skip:-skip] != truth[skip:-skip]))
