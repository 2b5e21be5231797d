"""Optical read-channel stream generator: RLL data, frames, optics, noise and ADC."""

from dataclasses import dataclass, field

import numpy as np
from scipy import signal

from .formats import find as find_format

OVERSAMPLE = 16
RUN_DECAY = 0.65
CHUNK = 1 << 21


@dataclass
class Channel:
    row: str
    valid: np.ndarray  # bool per clock
    adc: np.ndarray  # uint8 (clocks, 4), lane 0 oldest
    nrz: np.ndarray  # uint8 per channel bit
    transitions: np.ndarray  # uint8 per channel bit
    frame_start: np.ndarray  # bit positions of the first sync bit of every frame
    bit_time: np.ndarray  # valid-sample position of every bit centre
    defect: np.ndarray  # bool per channel bit
    sampled_bits: int  # bits whose centre lies inside the sampled stream
    switches: list = field(default_factory=list)  # (row, bit) of every rate or target change
    timeline: object = None
    params: dict = field(default_factory=dict)


# Data and frames


def draw_runs(rng, count, run_min, run_max):
    lengths = np.arange(run_min, run_max + 1)
    weights = RUN_DECAY ** (lengths - run_min)
    return rng.choice(lengths, size=count, p=weights / weights.sum())


def fill_runs(rng, total, run_min, run_max, first=None, last=None):
    """Random runs that add up to exactly total bits (total >= run_min). first and last
    force the runs at the two ends."""
    head = [first] if first else []
    tail = [last] if last else []
    if head or tail:
        return head + fill_runs(rng, total - sum(head) - sum(tail), run_min, run_max) + tail
    runs = draw_runs(rng, total // run_min + 2, run_min, run_max)

    # Two 11T runs in a row would look like the CD sync, so the data never has them, and
    # its first and last runs stay below 11T because the sync's own 11T runs border them.
    edge_max = run_max
    if run_max == 11:
        twins = np.flatnonzero((runs[1:] == 11) & (runs[:-1] == 11)) + 1
        runs[twins] = 10
        runs[0] = min(runs[0], 10)
        edge_max = 10

    ends = np.cumsum(runs)
    count = int(np.searchsorted(ends, total - run_min, side="right"))
    kept = list(runs[:count])
    remaining = total - (int(ends[count - 1]) if count else 0)
    if remaining > edge_max:
        kept += [remaining // 2, remaining - remaining // 2]
    else:
        kept.append(remaining)
    return kept


def runs_to_transitions(runs, total):
    transitions = np.zeros(total, dtype=np.uint8)
    edges = np.cumsum([0] + list(runs[:-1]))
    transitions[edges[edges < total]] = 1
    return transitions


def sync_neighbours(fmt, rng, frames, share):
    """Runs forced next to each sync as (before, after), for the sync_run scenario."""
    sides = [(None, None)] * frames
    if share and fmt.run_max == 11:
        for k in np.flatnonzero(rng.random(frames) < share):
            sides[k] = (11, None) if rng.random() < 0.5 else (None, 11)
    return sides + [(None, None)]


def framed_bits(fmt, rng, bits, lead_in, sync_run=0.0):
    """Transitions of a framed stream and the positions of its frame starts."""
    sync = np.array([int(c) for c in fmt.sync[: fmt.sync_span]], dtype=np.uint8)
    data_len = fmt.frame_len - fmt.sync_span
    sides = sync_neighbours(fmt, rng, max(0, -(-(bits - lead_in) // fmt.frame_len)), sync_run)
    lead_last = sides[0][0] if lead_in >= 2 * fmt.run_max else None
    lead = fill_runs(rng, lead_in, fmt.run_min, fmt.run_max, last=lead_last)
    parts = [runs_to_transitions(lead, lead_in)]
    starts = []
    position = lead_in
    while position < bits:
        k = len(starts)
        data = fill_runs(rng, data_len, fmt.run_min, fmt.run_max, first=sides[k][1],
                         last=sides[k + 1][0])
        parts += [sync, runs_to_transitions(data, data_len)]
        starts.append(position)
        position += fmt.frame_len
    transitions = np.concatenate(parts)[:bits]
    return transitions, np.array(starts, dtype=np.int64)


# Optics


def braat_hopkins(cutoff, oversample=OVERSAMPLE, span_bits=8):
    """Line-spread function of a circular pupil, sampled at oversample points per bit."""
    count = 4096
    freq = np.fft.rfftfreq(count, d=1.0 / oversample)
    ratio = np.clip(freq / cutoff, 0.0, 1.0)
    mtf = 2.0 / np.pi * (np.arccos(ratio) - ratio * np.sqrt(1.0 - ratio**2))
    response = np.fft.fftshift(np.fft.irfft(mtf, count))
    middle = count // 2
    half = span_bits * oversample
    response = response[middle - half : middle + half + 1]
    return response / response.sum()


# Edge ramp of a defect in bits, unless the defect gives its own
DEFECT_RAMP = 8.0
# A lift defect adds this much to the optical signal, whose long runs lie at +/-1 and reach
# about +/-256 sample units after the front end: 480 sample units
LIFT = 480.0 / 256.0
# Shortest ramp: one grid cell, an abrupt edge
RAMP_MIN = 1.0 / OVERSAMPLE


def defect_envelope(bits, defects):
    """Per-grid-cell weight (0 to 1) of each defect kind. A defect is (kind, first bit,
    length) or (kind, first bit, length, ramp in bits); a ramp of 0 is an abrupt edge."""
    grid = np.arange(bits * OVERSAMPLE, dtype=np.float64) / OVERSAMPLE
    envelopes = {"dropout": np.zeros(grid.size), "bright": np.zeros(grid.size),
                 "lift": np.zeros(grid.size)}
    for kind, start, length, *rest in defects:
        ramp = max(rest[0] if rest else DEFECT_RAMP, RAMP_MIN)
        rise = np.clip((grid - start) / ramp + 1.0, 0.0, 1.0)
        fall = np.clip((start + length - grid) / ramp + 1.0, 0.0, 1.0)
        envelopes[kind] = np.maximum(envelopes[kind], np.minimum(rise, fall))
    return envelopes


def afe_equalizer(boost, oversample=OVERSAMPLE):
    """Three-tap transversal boost at one-bit spacing, unity gain at DC."""
    taps = np.zeros(2 * oversample + 1)
    taps[0] = taps[-1] = -boost
    taps[oversample] = 1.0 + 2.0 * boost
    return taps


def optical_signal(fmt, nrz, rng, asymmetry, snr_db, defects, boost):
    levels = np.repeat(nrz.astype(np.int8), OVERSAMPLE)

    # Marks grow or shrink by the asymmetry, half on each side
    extend = int(round(asymmetry * OVERSAMPLE / 2))
    if extend:
        marks = levels.astype(bool)
        shifted = [np.roll(marks, s) for s in range(-abs(extend), abs(extend) + 1)]
        levels = (np.logical_or.reduce(shifted) if extend > 0 else np.logical_and.reduce(shifted)).astype(np.int8)

    wave = signal.oaconvolve(2.0 * levels - 1.0, braat_hopkins(fmt.cutoff), mode="same")

    if defects:
        envelopes = defect_envelope(nrz.size, defects)
        wave = wave * (1.0 - 0.9 * envelopes["dropout"])
        wave = wave * (1.0 - 0.7 * envelopes["bright"]) + 1.3 * envelopes["bright"]
        wave = wave + LIFT * envelopes["lift"]

    # The analog front end boosts short marks, as drives do ahead of the ADC
    if boost:
        wave = signal.oaconvolve(wave, afe_equalizer(boost), mode="same")

    # Noise at the ADC input, band-limited to one cycle per bit and shaped by the boost
    if snr_db is not None:
        noise = rng.standard_normal(wave.size)
        sos = signal.butter(4, 1.0 / (OVERSAMPLE / 2), output="sos")
        noise = signal.sosfilt(sos, noise)
        if boost:
            noise = signal.oaconvolve(noise, afe_equalizer(boost), mode="same")
        wave = wave + noise * (10.0 ** (-snr_db / 20.0) / noise.std())
    return wave


# Sampling


class Timeline:
    """Bit position of every valid ADC sample, with rate changes at given bit edges.

    A segment starts at a cell edge, as on a disc, so a new rate begins exactly at the
    left edge of its first bit. Segment k covers bits from edges[k] on and moves steps[k]
    bits per sample, and the modulation runs on in the sample count across segments.
    A jump (bit, size) moves every sample from the one that reaches that bit on by size
    bits, as a sudden sampling phase error."""

    def __init__(self, step, modulation, period_samples, phase, edges=(), steps=(), jump=None):
        self.modulation = modulation
        self.period = period_samples
        self.edges = [float(phase)] + [float(edge) for edge in edges]
        self.steps = [step] + list(steps)
        self.starts = [0.0]
        self.jump = None
        for k in range(1, len(self.edges)):
            first = self._invert(np.array([self.edges[k]]), k - 1)[0]
            self.starts.append(float(first))
        if jump is not None:
            bit, size = float(jump[0]), float(jump[1])
            self.jump = (bit, size, float(np.ceil(self.sample_of([bit])[0])))

    def _swing(self, j):
        return self.modulation * self.period / (2.0 * np.pi) * (1.0 - np.cos(2.0 * np.pi * j / self.period))

    def _slope(self, j, step):
        return step * (1.0 + self.modulation * np.sin(2.0 * np.pi * j / self.period))

    def _in_segment(self, j, k):
        first = self.starts[k]
        return self.edges[k] + self.steps[k] * ((j - first) + self._swing(j) - self._swing(first))

    def positions(self, j):
        j = np.asarray(j, dtype=np.float64)
        segment = np.searchsorted(np.array(self.starts), j, side="right") - 1
        out = np.empty(j.shape)
        for k in np.unique(segment):
            pick = segment == k
            out[pick] = self._in_segment(j[pick], int(k))
        if self.jump is not None:
            out[j >= self.jump[2]] += self.jump[1]
        return out

    def _invert(self, target, k):
        j = self.starts[k] + (target - self.edges[k]) / self.steps[k]
        for _ in range(5):
            j = j - (self._in_segment(j, k) - target) / self._slope(j, self.steps[k])
        return j

    def sample_of(self, positions):
        """Sample position (valid samples from the first) of bit positions."""
        positions = np.asarray(positions, dtype=np.float64)
        if self.jump is not None:
            bit, size, first = self.jump
            after = positions >= bit + size
            unmoved = positions.copy()
            unmoved[after] -= size
            out = self._sample_of(unmoved)
            # Bits skipped by a forward jump have no sample of their own
            out[(positions >= bit) & ~after] = first
            return out
        return self._sample_of(positions)

    def _sample_of(self, positions):
        segment = np.searchsorted(np.array(self.edges[1:]), positions, side="right")
        out = np.empty(positions.shape)
        for k in np.unique(segment):
            pick = segment == k
            out[pick] = self._invert(positions[pick], int(k))
        return out

    def bit_centres(self, bits):
        return self.sample_of(np.arange(bits, dtype=np.float64) + 0.5)


def switch_list(switch):
    """One (row, bit) pair or a list of them, in bit order."""
    if switch is None:
        return []
    if isinstance(switch[0], str):
        switch = [switch]
    return sorted(((str(row), int(bit)) for row, bit in switch), key=lambda item: item[1])


def generate(
    row,
    bits,
    seed,
    freq_offset=0.0,
    modulation=0.0,
    modulation_period=50_000,
    phase=0.0,
    snr_db=None,
    asymmetry=0.0,
    amplitude=0.5,
    dc=0.0,
    defects=(),
    valid_gaps=0.0,
    pinned=0.0,
    adc_noise=0.0,
    lead_in=None,
    afe_boost=None,
    switch=None,
    sync_run=0.0,
    noise_seed=None,
    phase_jump=None,
    rate_step=None,
):
    """switch = (row, bit) or a list of them: the stream changes to that row at that bit,
    which starts with the row's sync. The row may be the same one, for a switch of the
    PR target alone. sync_run is the share of CD and DVD syncs with an 11T data run right
    before or after them. noise_seed draws the grid noise from a generator of its own, so
    that the same data can be read through other noise. phase_jump = (bit, size) moves the
    sampling instants by size bits from that bit on. rate_step = (bit, fraction) raises the
    rate by that fraction from the left edge of that bit on, with the data unchanged."""
    fmt = find_format(row)
    rng = np.random.default_rng(seed)
    noise_rng = rng if noise_seed is None else np.random.default_rng(noise_seed)
    if lead_in is None:
        lead_in = int(rng.integers(fmt.run_min * 8, fmt.frame_len))
    switches = switch_list(switch)
    segments = [(fmt, 0)] + [(find_format(name), bit) for name, bit in switches]
    ends = [bit for _, bit in segments[1:]] + [bits]
    if not switches:
        transitions, frame_start = framed_bits(fmt, rng, bits, lead_in, sync_run)
    else:
        parts, starts = [], []
        for (segment_fmt, first), end in zip(segments, ends):
            part_lead = lead_in if first == 0 else 0
            part, part_starts = framed_bits(segment_fmt, rng, end - first, part_lead)
            parts.append(part)
            starts.append(part_starts + first)
        transitions = np.concatenate(parts)
        frame_start = np.concatenate(starts)
    nrz = (np.cumsum(transitions) & 1).astype(np.uint8)
    boost = fmt.afe_boost if afe_boost is None else afe_boost
    wave = optical_signal(fmt, nrz, noise_rng, asymmetry, snr_db, list(defects), boost)
    for (segment_fmt, first), end in zip(segments[1:], ends[1:]):
        boost_after = segment_fmt.afe_boost if afe_boost is None else afe_boost
        wave_after = optical_signal(segment_fmt, nrz, noise_rng, asymmetry, snr_db, list(defects),
                                    boost_after)
        cells = slice(first * OVERSAMPLE, end * OVERSAMPLE)
        wave[cells] = wave_after[cells]

    # Sample the grid at the ADC instants, four samples a word
    step = fmt.bits_per_adc_sample * (1.0 + freq_offset)
    period_samples = modulation_period / step
    later = [fmt_k.bits_per_adc_sample * (1.0 + freq_offset) for fmt_k, _ in segments[1:]]
    edges = [bit for _, bit in segments[1:]]
    if rate_step is not None:
        step_bit, fraction = rate_step
        if switches:
            raise ValueError("a rate step and a switch in one stream")
        edges, later = [step_bit], [step * (1.0 + fraction)]
    timeline = Timeline(step, modulation, period_samples, phase, edges, later, phase_jump)
    slowest, fastest = min(timeline.steps), max(timeline.steps)
    count = int((bits - 2.0 - phase) / (slowest * (1.0 + abs(modulation)))) // 4 * 4
    positions_end = timeline.positions(np.array([float(count)]))[0]
    while positions_end > bits - 2.0:
        count -= 4 * max(1, int((positions_end - bits + 2.0) / (4 * fastest)))
        positions_end = timeline.positions(np.array([float(count)]))[0]
    codes = np.empty(count, dtype=np.uint8)
    grid_x = (np.arange(wave.size) + 0.5) / OVERSAMPLE
    for first in range(0, count, CHUNK):
        size = min(CHUNK, count - first)
        x = timeline.positions(np.arange(first, first + size, dtype=np.float64))
        value = np.interp(x, grid_x, wave) + dc
        volts = 128.0 + 128.0 * amplitude * value
        if adc_noise:
            volts += rng.normal(0.0, adc_noise, size)
        codes[first : first + size] = np.clip(np.round(volts), 0, 255).astype(np.uint8)

    if pinned:
        hits = rng.random(count) < pinned
        codes[hits] = np.where(rng.random(int(hits.sum())) < 0.5, 0, 255).astype(np.uint8)

    # Bubbles pause the stream, the channel does not advance during them
    words = codes.reshape(-1, 4)
    if valid_gaps:
        gaps = rng.geometric(1.0 - valid_gaps, size=words.shape[0]) - 1
        clocks = words.shape[0] + int(gaps.sum())
        valid = np.zeros(clocks, dtype=bool)
        valid[np.cumsum(gaps + 1) - 1] = True
        adc = rng.integers(0, 256, size=(clocks, 4), dtype=np.uint8)
        adc[valid] = words
    else:
        valid = np.ones(words.shape[0], dtype=bool)
        adc = words.copy()

    defect = np.zeros(bits, dtype=bool)
    for _, start, length, *_ in defects:
        defect[max(start, 0) : min(start + length, bits)] = True

    bit_time = timeline.bit_centres(bits)
    params = dict(
        row=row, bits=bits, seed=seed, freq_offset=freq_offset, modulation=modulation,
        modulation_period=modulation_period, phase=phase, snr_db=snr_db, asymmetry=asymmetry,
        amplitude=amplitude, dc=dc, defects=list(defects), valid_gaps=valid_gaps, pinned=pinned,
        adc_noise=adc_noise, lead_in=lead_in, afe_boost=afe_boost, switch=switch,
        sync_run=sync_run, noise_seed=noise_seed, phase_jump=phase_jump, rate_step=rate_step,
    )
    return Channel(
        row=row,
        valid=valid,
        adc=adc,
        nrz=nrz,
        transitions=transitions,
        frame_start=frame_start,
        bit_time=bit_time,
        defect=defect,
        sampled_bits=int(np.searchsorted(bit_time, count - 2)),
        switches=switches,
        timeline=timeline,
        params=params,
    )


def write_truth(channel, path):
    """truth.txt: one line per channel bit, position, transition, NRZ, frame start, defect."""
    starts = np.zeros(channel.nrz.size, dtype=np.uint8)
    starts[channel.frame_start[channel.frame_start < channel.nrz.size]] = 1
    table = np.column_stack([channel.transitions, channel.nrz, starts, channel.defect.astype(np.uint8)])
    with open(path, "w") as out:
        out.write("# transition nrz frame_start defect, one channel bit a line\n")
        np.savetxt(out, table, fmt="%d")


def read_truth(path):
    table = np.loadtxt(path, dtype=np.uint8, comments="#", ndmin=2)
    return {
        "transitions": table[:, 0],
        "nrz": table[:, 1],
        "frame_start": np.flatnonzero(table[:, 2]),
        "defect": table[:, 3].astype(bool),
    }
