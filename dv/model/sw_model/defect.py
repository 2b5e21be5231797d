"""Defect detector: envelope followers, defect intervals, freeze and erasure marks."""

from collections import OrderedDict, deque
from dataclasses import dataclass, replace
from types import SimpleNamespace

from .fields import sign
from .words import INDEX_W, LANES, Packed

INDEX_MASK = (1 << INDEX_W) - 1
FRACTION = 256
PEAK_RESET = 511 * FRACTION
BOTTOM_RESET = -512 * FRACTION
PRE_GUARD_MAX = 60
STATE_CLOCKS = 4
MARK_CLOCKS = 1
LEVEL_W = 10
# Word test
REFERENCE_SHIFT = 6
QUIET_BASE = 128
# The near-miss band is Q + Q / 4 - MISS_OFFSET, narrower than the near band at the archive level
MISS_OFFSET = 2
NEAR_MARGIN = 8
LOW_MARGIN = 40
FLAT_STEP = 16
LIFT_MARGIN = 256
PEAK_MARGIN = 224
# Noise gate
GATE_EVENT = 1024
GATE_SHUT = 1536
GATE_SHIFT = 9

# Marks are kept by word index until the marking stage asks for them. We keep more than
# the 15 words of the line because the model may step the two paths far apart.
KEPT_WORDS = 256


@dataclass(slots=True)
class DefectState(Packed):
    freeze: int = 0
    active: int = 0
    start: int = 0
    stop: int = 0
    first: int = 0
    last: int = 0
    LAYOUT = (
        ("freeze", 1, "u"),
        ("active", 1, "u"),
        ("start", 1, "u"),
        ("stop", 1, "u"),
        ("first", INDEX_W, "u"),
        ("last", INDEX_W, "u"),
    )


def working_copy(cfg):
    if cfg is None:
        return SimpleNamespace(attack=0, decay=0, dropout=0, bright=0, pre_guard=0, post_guard=0,
                               dropout_hyst=0, bright_hyst=0)
    fields = cfg.defect
    return SimpleNamespace(
        attack=fields.attack_shift,
        decay=fields.decay_shift,
        dropout=fields.dropout_level,
        bright=sign(fields.bright_level, LEVEL_W),
        pre_guard=min(fields.pre_guard, PRE_GUARD_MAX),
        post_guard=fields.post_guard,
        dropout_hyst=fields.dropout_hyst,
        bright_hyst=fields.bright_hyst,
    )


def follow(envelope, extreme, outward, inward, rising):
    """One envelope step towards the word's extreme. rising is True for the peak."""
    delta = extreme * FRACTION - envelope
    moving_out = delta > 0 if rising else delta < 0
    return envelope + (delta >> (outward if moving_out else inward))


class Defect:
    """sw_defect stepped once per valid bit word, with the marking stage on detect words."""

    def __init__(self, cfg=None):
        self.copy = working_copy(cfg)
        self.pending_cfg = cfg
        self.loads = []  # (clock, priority, cfg), the lower priority wins in one clock
        self._clear()

    def _clear(self):
        self.peak = PEAK_RESET
        self.bottom = BOTTOM_RESET
        self.dropout = False
        self.bright = False
        self.reference = 0
        self.before = None  # lanes 2 and 3 of the word before, none after a reset
        self.gate = 0
        self.armed = False  # the word before was a near miss and the one before it no hit
        self.hit = False  # word test of the last word, before the gate
        self.active = False
        self.remaining = 0
        self.first = 0
        self.last = 0
        self.marks = OrderedDict()  # word index -> four-bit mark mask
        self.mids = deque(maxlen=3)  # mid-points after the last three words

    # Controls

    def load(self, clock, cfg, restart=False):
        """load_active (restart False) or switch_now (restart True) in this clock."""
        self.loads.append((clock, 1 if restart else 0, cfg))

    def set_pending(self, cfg):
        self.pending_cfg = cfg

    def soft_reset(self, clock):
        self.copy = working_copy(None)
        self.loads = [item for item in self.loads if item[0] > clock]
        self._clear()

    def _apply_loads(self, clock):
        """Loads of earlier clocks, in clock order, the winner of each clock last."""
        due = sorted((item for item in self.loads if item[0] < clock), key=lambda item: (item[0], -item[1]))
        for _, _, cfg in due:
            self.copy = working_copy(cfg)
        self.loads = [item for item in self.loads if item[0] >= clock]

    # Detector

    def push(self, clock, word):
        """A valid bit word arriving in this clock. Returns [(clock, DefectState)]."""
        self._apply_loads(clock)
        copy = self.copy
        if word.tag.active:
            copy = working_copy(self.pending_cfg)
            # A load in the same clock wins over the tag for later words
            if not any(item[0] == clock for item in self.loads):
                self.copy = copy

        samples = word.sample
        short = self._word_test(samples, copy, word.fresh != 0)
        self.peak = follow(self.peak, max(samples), copy.attack, copy.decay, True)
        self.bottom = follow(self.bottom, min(samples), copy.attack, copy.decay, False)
        amplitude = self.peak - self.bottom
        self.dropout = copy.dropout != 0 and (
            amplitude < copy.dropout * FRACTION
            or (self.dropout and amplitude < (copy.dropout + copy.dropout_hyst) * FRACTION))
        self.bright = copy.bright != 0 and (
            self.bottom > copy.bright * FRACTION
            or (self.bright and self.bottom > (copy.bright - copy.bright_hyst) * FRACTION))
        self.mids.append((self.peak + self.bottom + 256) >> 9)
        defective = self.dropout or self.bright or short

        index = word.index & INDEX_MASK
        start = stop = False
        if defective:
            mask = (1 << LANES) - 1
            if not self.active:
                start = True
                self.active = True
                self.first = index
                self._pre_guard(index, copy.pre_guard)
        else:
            if self.active:
                stop = True
                self.active = False
                self.last = (index - 1) & INDEX_MASK
                # An earlier defect's guard may still reach further than this one's
                self.remaining = max(self.remaining, copy.post_guard)
            mask = (1 << min(self.remaining, LANES)) - 1
        self.remaining = max(self.remaining - LANES, 0)

        self._keep(index, mask)
        state = DefectState(freeze=int(mask != 0), active=int(self.active), start=int(start),
                            stop=int(stop), first=self.first, last=self.last)
        return [(clock + STATE_CLOCKS, state)]

    def _word_test(self, samples, copy, fresh=False):
        """Samples against the slow reference, through the noise gate. The reference then
        takes one step towards the mid-point of the envelopes before this word, or holds
        while those envelopes stand in a defect."""
        reference = self.reference
        band = (copy.dropout - QUIET_BASE) * FRACTION
        errors = [sample * FRACTION - reference for sample in samples]
        quiet = [abs(error) < band for error in errors]
        quiet_units = copy.dropout - QUIET_BASE
        miss_band = (quiet_units + (quiet_units >> 2) - MISS_OFFSET) * FRACTION
        close = [abs(error) < miss_band for error in errors]
        near = [abs(error) < band + NEAR_MARGIN * FRACTION for error in errors]
        low_lying = [abs(error) < band + LOW_MARGIN * FRACTION for error in errors]
        top = max(samples) * FRACTION - reference
        bottom = min(samples) * FRACTION - reference
        low = bottom > (copy.bright + copy.bright_hyst) * FRACTION
        high = top > (copy.bright + PEAK_MARGIN) * FRACTION

        # Lanes 2 and 3 of the word before lead the runs
        before = self.before
        close_run = [before.close if before is not None else False] + close
        if before is None:
            quiet_run = [False] + quiet
            near_run = [False, False] + near
            low_run = [False, False] + low_lying
            flat_samples = [0, 0] + list(samples)
            low_before = high_before = False
        else:
            quiet_run = [before.quiet[1]] + quiet
            near_run = list(before.near) + near
            low_run = list(before.low_lying) + low_lying
            flat_samples = list(before.samples) + list(samples)
            low_before, high_before = before.low, before.high
        # Jumps start at x-1, and only when there is a word before
        sample_run = flat_samples[1:] if before is not None else flat_samples[2:]

        # The two placeholder samples after a reset are never low-lying, so no step to them
        # is taken
        flat_run = any(
            all(low_run[i:i + 3])
            and abs(flat_samples[i + 1] - flat_samples[i]) < FLAT_STEP
            and abs(flat_samples[i + 2] - flat_samples[i + 1]) < FLAT_STEP
            for i in range(len(low_run) - 2))

        testing = copy.dropout > QUIET_BASE
        quiet_word = testing and (
            any(quiet_run[i] and quiet_run[i + 1] for i in range(len(quiet_run) - 1))
            or any(all(near_run[i:i + 3]) for i in range(len(near_run) - 2))
            or flat_run)
        close_pair = testing and any(close_run[i] and close_run[i + 1]
                                     for i in range(len(close_run) - 1))
        jump = copy.bright + LIFT_MARGIN
        lifted = copy.bright != 0 and (
            any(error > jump * FRACTION for error in errors)
            or any(abs(sample_run[i + 1] - sample_run[i]) > jump for i in range(len(sample_run) - 1)))
        lifted_pair = copy.bright != 0 and low and low_before and (high or high_before)
        hit = quiet_word or lifted or lifted_pair
        # A sample as far below S as a lifted one lies above it is noise, as is a close pair
        deep = copy.bright != 0 and any(error < -jump * FRACTION for error in errors)

        # A word with a fresh lane may hold samples built from zero history. It is not judged,
        # and the next word is judged like a first word.
        if fresh:
            hit = close_pair = deep = False

        # Noise gate. A near miss counts once the words on both sides of it are no hit.
        miss = (close_pair or deep) and not hit
        short = hit and self.gate < GATE_SHUT
        event = GATE_EVENT if self.armed and not hit else 0
        self.gate = self.gate - (self.gate >> GATE_SHIFT) + event
        self.armed = miss and not self.hit

        if fresh:
            self.before = None
        else:
            self.before = SimpleNamespace(quiet=quiet[2:], near=near[2:], low_lying=low_lying[2:],
                                          close=close[3], samples=tuple(samples[2:]), low=low,
                                          high=high)
        # A long defect must not drag the reference to its own mid-point, or the clean
        # samples after it would sit near the reference and keep the defect going
        standing = (
            (copy.dropout != 0 and self.peak - self.bottom < copy.dropout * FRACTION)
            or (copy.bright != 0 and self.bottom > copy.bright * FRACTION))
        if not standing:
            self.reference = reference + ((((self.peak + self.bottom) >> 1) - reference) >> REFERENCE_SHIFT)
        self.hit = hit
        return short

    def envelope_mid(self):
        """envelope_mid_o in the clock of the word just pushed: the mid-point after the word
        before last, rounded half up, 0 until two words have been accepted."""
        return self.mids[0] if len(self.mids) == 3 else 0

    def _keep(self, index, mask):
        self.marks[index] = self.marks.get(index, 0) | mask
        self.marks.move_to_end(index)
        while len(self.marks) > KEPT_WORDS:
            self.marks.popitem(last=False)

    def _pre_guard(self, first, count):
        for offset in range(1, count + 1):
            bit = (first - offset) & INDEX_MASK
            word_index = (bit - (bit - first) % LANES) & INDEX_MASK
            if word_index in self.marks:
                self.marks[word_index] |= 1 << ((bit - word_index) & INDEX_MASK)

    # Marking stage at the framer input

    def mark(self, clock, word):
        """A valid detect word arriving in this clock, with the defect erasures ORed in."""
        mask = self.marks.pop(word.index & INDEX_MASK, 0)
        self.last_mask = mask
        return [(clock + MARK_CLOCKS, replace(word, erase=word.erase | mask))]


def erased_bits(intervals, pre_guard, post_guard):
    """Bits a set of (first, last) defects erases, by the interval rule of the page."""
    erased = set()
    for first, last in intervals:
        for bit in range(first - min(pre_guard, PRE_GUARD_MAX), last + post_guard + 1):
            erased.add(bit & INDEX_MASK)
    return erased


def run(bit_words, cfg, detect_words=()):
    """Clocked bit words through one detector, and clocked detect words through its marking
    stage. Returns the defect states and the marked detect words, each with its clock."""
    unit = Defect(cfg)
    unit.set_pending(cfg)
    items = sorted([(clock, 0, word) for clock, word in bit_words if word.valid]
                   + [(clock, 1, word) for clock, word in detect_words if word.valid],
                   key=lambda item: (item[0], item[1]))
    states, marked = [], []
    for clock, kind, word in items:
        if kind == 0:
            states += unit.push(clock, word)
        else:
            marked += unit.mark(clock, word)
    return states, marked
