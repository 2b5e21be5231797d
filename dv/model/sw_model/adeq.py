"""Adaptive 11-tap equalizer with power-of-two LMS on the corrected bit words."""

from collections import deque

from .words import BitWord

LAT_WORDS = 0
LAT_CLOCKS = 4
LANES = 4
TAPS = 11
TAP_W = 16
COEF_SHIFT = 6  # a tap holds its 10-bit coefficient above six fraction bits
PRODUCT_SHIFT = 8  # coefficients are Q8, 256 is unity
SAMPLE_W = 10
MAIN_TAP = 5
# The error of word m is formed once the decision word of m - 1 has arrived, and it
# changes the taps that filter word m + UPDATE_LAG_WORDS
ERROR_LAG_WORDS = 3
UPDATE_LAG_WORDS = ERROR_LAG_WORDS + 1
HISTORY = TAPS - 1 + LANES * (ERROR_LAG_WORDS + 1)
INDEX_SPAN = 1 << 16
INDEX_MASK = INDEX_SPAN - 1


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    return -high - 1 if value < -high - 1 else high if value > high else value


def power_of_two(error):
    """Signed power of two at or below the magnitude of error, as (sign, shift)."""
    if error == 0:
        return 0, 0
    return (1 if error > 0 else -1), abs(error).bit_length() - 1


def reference(bits, target, a, b):
    """PR target of the sample whose bit is bits[2], from four NRZ bits around it."""
    x = [2 * bit - 1 for bit in bits]
    if target:
        return a * x[0] + b * x[1] + b * x[2] + a * x[3]
    return a * x[1] + b * x[2] + a * x[3]


class AdaptiveEqualizer:
    """push() filters one corrected word, and reference() takes each decision word of
    the threshold detector in its clock. A word's output leaves LAT_CLOCKS later."""

    def __init__(self, cfg=None):
        self.pending_cfg = cfg
        self.loads = []
        self._reset()
        self._apply(cfg)

    def _reset(self):
        self.mu_shift = 0
        self.leak_shift = 0
        self.target = 0
        self.a = self.b = 0
        self.init = [0] * TAPS
        self.taps = [0] * TAPS
        self.history = deque([0] * HISTORY, maxlen=HISTORY)
        self.outputs = deque()  # equalized groups waiting for their error
        self.decided = [None] * INDEX_SPAN  # NRZ bit by index from the decision words
        self.words = 0

    def _apply(self, cfg):
        if cfg is None:
            return
        self.mu_shift = cfg.eq.mu_shift
        self.leak_shift = cfg.eq.leak_shift
        self.target = cfg.detect.target
        self.a, self.b = cfg.detect.level_a, cfg.detect.level_b
        self.init = [saturate(value << COEF_SHIFT, TAP_W) for value in cfg.eq.tap_init]
        self.taps = list(self.init)

    # Controls

    def load(self, clock, cfg, restart=False):
        self.loads.append((clock, cfg))

    def set_pending(self, cfg):
        self.pending_cfg = cfg

    def soft_reset(self, clock):
        self.loads = [(c, cfg) for c, cfg in self.loads if c > clock]
        self._reset()

    def tap(self, k):
        return self.taps[k]

    # Data

    def reference(self, clock, decision):
        """A decision word on the threshold detector's decision_o in this clock."""
        for lane in range(LANES):
            self.decided[(decision.index + lane) & INDEX_MASK] = (decision.bits >> lane) & 1

    def push(self, clock, word, freeze=False):
        while self.loads and self.loads[0][0] < clock:
            self._apply(self.loads.pop(0)[1])
        if word.tag.active and self.pending_cfg is not None:
            self._apply(self.pending_cfg)

        # Filter with the taps in force for this word
        coef = [tap >> COEF_SHIFT for tap in self.taps]
        history = self.history
        samples = []
        for lane in range(LANES):
            history.append(word.sample[lane])
            total = 0
            for k in range(TAPS):
                total += coef[k] * history[-1 - k]
            rounded = (total + (1 << (PRODUCT_SHIFT - 1))) >> PRODUCT_SHIFT
            samples.append(saturate(rounded, SAMPLE_W))
        self.outputs.append((word.index, tuple(samples)))
        self.words += 1

        if len(self.outputs) > ERROR_LAG_WORDS:
            index, equalized = self.outputs.popleft()
            self._update(index, equalized, freeze)

        out = BitWord(1, word.index, tuple(samples), word.defect, word.tag)
        return [(clock + LAT_CLOCKS, out)]

    def _update(self, index, equalized, freeze):
        """LMS step from the word ERROR_LAG_WORDS back. Its lane p carries the equalized
        sample of bit p - MAIN_TAP."""
        if freeze:
            return
        gradient = [0] * TAPS
        for lane in range(LANES):
            centre = index + lane - MAIN_TAP
            bits = [self.decided[(centre + k) & INDEX_MASK] for k in (-2, -1, 0, 1)]
            if None in bits:
                continue
            error = equalized[lane] - reference(bits, self.target, self.a, self.b)
            sign, shift = power_of_two(error)
            if not sign:
                continue
            # The input of tap k for that output sits k + (words since then) back
            back = LANES * ERROR_LAG_WORDS + (LANES - 1 - lane)
            for k in range(TAPS):
                gradient[k] += sign * (self.history[-1 - back - k] << shift)
        for k in range(TAPS):
            self.taps[k] = saturate(self.taps[k] - (gradient[k] >> self.mu_shift), TAP_W)
        if self.leak_shift:
            for k in range(TAPS):
                gap = self.init[k] - self.taps[k]
                step = abs(gap) >> self.leak_shift
                self.taps[k] += step if gap > 0 else -step


def run(corrected, decisions, cfg, freeze=False, pending=None):
    """Equalized words of a stream. corrected and decisions are (clock, word) lists,
    applied in clock order with decisions first at equal clocks."""
    unit = AdaptiveEqualizer(cfg)
    unit.set_pending(pending if pending is not None else cfg)
    out = []
    pending_decisions = deque(decisions)
    for clock, word in corrected:
        while pending_decisions and pending_decisions[0][0] <= clock:
            unit.reference(*pending_decisions.popleft())
        out += unit.push(clock, word, freeze)
    return out, unit
