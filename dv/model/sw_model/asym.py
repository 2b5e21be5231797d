"""Asymmetry unit: baseline loop on the corrected decisions and the limit equalizer."""

from bisect import bisect_right
from dataclasses import replace
from types import SimpleNamespace

from .framer import sd
from .lqc import PendingReinit
from .words import LANES

ACCUM_W = 26
FRACTION_BITS = 16
SHIFT_MAX = 16
# A restart loads the envelope mid-point averaged over about 64 words. A single mid-point
# swings by tens of sample units with the local run pattern, and 16 words still leave a
# spread of about 17 units on DC-free data.
MID_AVERAGE_SHIFT = 6
SAMPLE_MIN, SAMPLE_MAX = -512, 511
BOOST_FRACTION = 9
OUT_CLOCKS = 2
DECISION_CLOCKS = 1  # input register of the decision word
NEVER = -(1 << 60)


def clamp(value, low, high):
    return low if value < low else high if value > high else value


def sat10(value):
    return clamp(value, SAMPLE_MIN, SAMPLE_MAX)


def working_copy(cfg):
    if cfg is None:
        return SimpleNamespace(shift=0, cross=0, acq_shift=0, acq_words=0, level=0, boost=0,
                               bypass=0)
    return SimpleNamespace(
        shift=cfg.asym.baseline_shift,
        cross=cfg.asym.cross_shift,
        acq_shift=cfg.asym.acq_shift,
        acq_words=cfg.asym.acq_words,
        level=cfg.asym.limit_level,
        boost=cfg.asym.boost,
        bypass=cfg.detect.limit_eq_bypass,
    )


class Asym:
    """sw_asym. Bit words and decision words are given in clock order, each with its clock.

    The accumulator is kept as a list of (first clock that sees it, value), so a bit word
    and a decision word of the same clock may be given in either order.
    """

    def __init__(self, cfg=None):
        self.pending_cfg = cfg
        self.envelope_mid = lambda: 0  # envelope_mid_i in the clock of the current bit word
        self.reinits = []  # (clock, index of the restart word) as applied, for traces
        self.copies = [(NEVER, working_copy(cfg))]  # (first clock in effect, copy)
        self.loads = {}  # clock -> (priority, cfg), a lower priority wins
        self._clear(NEVER)

    def _clear(self, clock):
        self.accum = [(clock, 0)]
        self.held = None  # (word, corrected samples, its copy, its clipped samples)
        self.clipped = [0, 0]  # c of the two bits before the held word
        self.last_bit = None  # lane 3 of the last valid decision word, None before the first
        self.request = PendingReinit()
        self.mid_accum = 0  # envelope mid-point averaged over about 2^MID_AVERAGE_SHIFT words
        self.acq_left = 0  # R
        self.skip_before = None  # index of the restart word while decisions before it are skipped
        self.restart_clock = None
        self.zero_from = None

    # Controls

    def load(self, clock, cfg, restart=False):
        """load_active (restart False) or switch_now (restart True) in this clock."""
        if restart:
            self.request.clear(clock)
        priority = 1 if restart else 0
        if clock not in self.loads or priority < self.loads[clock][0]:
            self.loads[clock] = (priority, cfg)
        self._set_copy(clock + 1, working_copy(self.loads[clock][1]))

    def set_pending(self, cfg):
        self.pending_cfg = cfg

    def reinit(self, clock, request):
        """reinit_i in this clock."""
        self.request.offer(clock, request)

    def soft_reset(self, clock):
        """soft_rst_i high in this clock: the held word is dropped and A returns to 0."""
        self.copies = [(NEVER, working_copy(None))]
        self.loads = {item: load for item, load in self.loads.items() if item > clock}
        self._clear(clock + 1)

    def _set_copy(self, clock, copy):
        while self.copies and self.copies[-1][0] >= clock:
            self.copies.pop()
        self.copies.append((clock, copy))
        if copy.shift == 0 and copy.cross == 0:
            # A becomes 0 in the first clock with both shifts zero, seen one clock later
            self._set_accum(clock + 1, 0)

    def copy_at(self, clock):
        position = bisect_right(self.copies, clock, key=lambda item: item[0]) - 1
        return self.copies[position][1]

    def _set_accum(self, clock, value):
        # The list stays sorted by clock, so only its tail can lie at or after this clock
        while self.accum and self.accum[-1][0] >= clock:
            self.accum.pop()
        self.accum.append((clock, value))

    def accum_at(self, clock):
        position = bisect_right(self.accum, clock, key=lambda item: item[0]) - 1
        return self.accum[position][1]

    def baseline(self, clock):
        """b on baseline_o in this clock."""
        return self.accum_at(clock) >> FRACTION_BITS

    # Baseline loop

    def decision(self, clock, word, freeze=0, frozen_by_software=0, track=True, freq_acq=False):
        """A valid decision word in this clock, with defect_i.freeze, ADAPT_CTRL.BASELINE and
        whether lock_state_i shows TRACK or FREQ_ACQ in this clock. The unit registers all of
        them at its input and steps A with them in the next clock."""
        clock += DECISION_CLOCKS
        copy = self.copy_at(clock)
        crossing = self.crossing_sum(word)
        value = self.accum_at(clock)

        # After a restart the decisions of bit words corrected with the old baseline are
        # skipped, and the next ones count down the acquisition phase
        if self.restart_clock == clock:
            return
        held = self.zero_from is not None and clock + 1 >= self.zero_from
        if self.skip_before is not None:
            if sd(word.index, self.skip_before) < 0:
                self._set_accum(clock + 1, 0 if held else value)
                return
            self.skip_before = None
        baseline_off = copy.shift == 0 and copy.cross == 0
        if self.acq_left:
            copy = SimpleNamespace(**{**vars(copy), "shift": copy.acq_shift})
            self.acq_left -= 1
            if not self.acq_left:
                self.zero_from = None
        if baseline_off or (copy.shift == 0 and copy.cross == 0):
            value = 0
        elif not freeze and not frozen_by_software:
            value += self.step(word.bits, crossing if track else 0, copy, not freq_acq)
            value = clamp(value, -(1 << (ACCUM_W - 1)), (1 << (ACCUM_W - 1)) - 1)
        self._set_accum(clock + 1, value)

    @staticmethod
    def step(bits, crossing, copy, digital_sum=True):
        """Both terms of one step, in accumulator units."""
        total = 0
        if copy.shift and digital_sum:
            imbalance = sum(2 * ((bits >> lane) & 1) - 1 for lane in range(LANES))
            total += imbalance << (FRACTION_BITS - min(copy.shift, SHIFT_MAX))
        if copy.cross:
            total += crossing << (FRACTION_BITS - min(copy.cross, SHIFT_MAX))
        return total

    def crossing_sum(self, word):
        """x, the zero-crossing values of the word's transitions without their direction.
        The lane-3 bit of every valid decision word is kept, frozen or not."""
        crossing = 0
        for lane in range(LANES):
            bit = (word.bits >> lane) & 1
            before = (word.bits >> (lane - 1)) & 1 if lane else self.last_bit
            if before is None or bit == before:
                continue
            crossing += word.crossing[lane]
        self.last_bit = (word.bits >> 3) & 1
        return crossing

    # Correction and limit equalizer

    def push(self, clock, word):
        """A valid bit word in this clock. Returns [(clock, corrected, limited)] for the word
        held before it."""
        copy = self.copy_at(clock)
        if word.tag.active:
            copy = working_copy(self.pending_cfg)
            if clock not in self.loads:
                self._set_copy(clock + 1, copy)

        # Restart from the envelope mid-point at the first word at or past the request's
        # index. With both shifts 0 the request is used up and changes nothing.
        request = self.request.take(clock, word.index)
        self.mid_accum += self.envelope_mid() - (self.mid_accum >> MID_AVERAGE_SHIFT)
        if request is not None and request.baseline and (copy.shift or copy.cross):
            self._set_accum(clock, (self.mid_accum >> MID_AVERAGE_SHIFT) << FRACTION_BITS)
            # Rule 1 holds A at 0 through an acquisition phase without either term, seen
            # from the second clock after W
            self.zero_from = None
            if copy.acq_words and copy.acq_shift == 0 and copy.cross == 0:
                self.zero_from = clock + 2
                self._set_accum(clock + 2, 0)
            self.acq_left = copy.acq_words
            self.skip_before = word.index
            self.restart_clock = clock
            self.reinits.append((clock, word.index))
        base = self.baseline(clock)
        corrected = tuple(sat10(sample - base) for sample in word.sample)
        clipped = [clamp(value, -copy.level, copy.level) for value in corrected]

        out = []
        if self.held is not None:
            held_word, held_corrected, held_copy, held_clipped = self.held
            line = self.clipped + held_clipped + clipped[:2]
            limited = []
            for lane in range(LANES):
                n = lane + 2
                total = line[n - 1] + line[n + 1] - line[n - 2] - line[n + 2]
                boost = (total * held_copy.boost + (1 << (BOOST_FRACTION - 1))) >> BOOST_FRACTION
                limited.append(sat10(held_corrected[lane] + boost))
            if held_copy.bypass:
                limited = list(held_corrected)
            out.append((clock + OUT_CLOCKS, replace(held_word, sample=held_corrected),
                        replace(held_word, sample=tuple(limited))))
            self.clipped = held_clipped[2:]
        self.held = (word, corrected, copy, clipped)
        return out


def run(bit_words, cfg, decisions=()):
    """Clocked bit words and clocked (DecisionWord, freeze, software freeze) through one unit.
    Returns the (clock, corrected, limited) triples."""
    unit = Asym(cfg)
    unit.set_pending(cfg)
    items = sorted([(clock, 0, word) for clock, word in bit_words if word.valid]
                   + [(clock, 1, item) for clock, item in decisions if item[0].valid],
                   key=lambda item: (item[0], item[1]))
    out = []
    for clock, kind, item in items:
        if kind == 0:
            out += unit.push(clock, item)
        else:
            unit.decision(clock, *item)
    return out
