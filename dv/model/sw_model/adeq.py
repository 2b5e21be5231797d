"""Adaptive 11-tap equalizer with power-of-two LMS on the corrected bit words."""

from collections import deque
from types import SimpleNamespace

from .lqc import ERROR_W, AdaptReinit, DetectorError, PendingReinit, saturate
from .words import BitWord, DecisionWord, SwitchTag

LAT_WORDS = 0
LAT_CLOCKS = 4
LANES = 4
TAPS = 11
TAP_MIN = -32768
TAP_MAX = 32767
INIT_SCALE = 64
COEF_SHIFT = 4
OUT_SHIFT = 10
SAMPLE_W = 10
SAMPLE_MIN = -512
SAMPLE_MAX = 511
CURSOR = 5
# The error of output word j reaches the taps at the arrival of input word j + 7
UPDATE_WORDS = 7
# Words of a new copy that give no error
SETTLE_WORDS = 3
HISTORY = TAPS - 1 + LANES * (UPDATE_WORDS + 1)


def clamp(value, low, high):
    return low if value < low else high if value > high else value


def reference(q, target, a, b):
    """r[n] from the corrected decisions q[n-7] to q[n-4], oldest first."""
    s = [2 * bit - 1 for bit in q]
    if target:
        return a * (s[0] + s[3]) + b * (s[1] + s[2])
    return a * (s[1] + s[3]) + b * s[2]


def quantize(error):
    """Sign g against the error and exponent p, or (0, 0) for a zero error."""
    if error == 0:
        return 0, 0
    return (-1 if error > 0 else 1), abs(error).bit_length() - 1


def scaled_step(total, mu):
    return total if mu == 0 else (total + (1 << (mu - 1))) >> mu


class AdaptiveEqualizer:
    """push() filters one corrected word and returns it LAT_CLOCKS later. reference()
    takes each decision word of the threshold detector, which must arrive before the
    word whose error needs it (2 clocks after input word j + 2 for decision j)."""

    def __init__(self, cfg=None):
        self.pending_cfg = None
        self.loads = []
        self._reset()
        if cfg is not None:
            self._load(cfg)

    def _reset(self):
        self.mu_shift = 0
        self.leak_shift = 0
        self.target = 0
        self.a = self.b = 0
        self.init = [0] * TAPS
        self.taps = [0] * TAPS
        self.history = deque([0] * HISTORY, maxlen=HISTORY)
        # per word: number, equalized samples, defect, adapts, index, presentation clock and
        # whether its error is exported as used
        self.outputs = deque()
        self.decisions = {}  # corrected bits of each word number
        self.errors = {}  # index -> DetectorError on error_o
        self.count = 0  # input words since the reset
        self.decision_count = 0
        self.first_of_copy = 0
        self.request = PendingReinit()

    def _restart_records(self, clock):
        """A load or re-init in this clock idles every queued update. Its error is still
        exported as used for a word whose successor was presented before this clock,
        because that export has already left."""
        records = list(self.outputs)
        for position, record in enumerate(records):
            record[3] = False
            following = records[position + 1][5] if position + 1 < len(records) else clock + 1
            if following >= clock:
                record[6] = False

    def _load(self, cfg, first_word=None, clock=None):
        self.mu_shift = cfg.eq.mu_shift
        self.leak_shift = cfg.eq.leak_shift
        self.target = cfg.detect.target
        self.a, self.b = cfg.detect.level_a, cfg.detect.level_b
        self.init = [INIT_SCALE * value for value in cfg.eq.tap_init]
        self.taps = list(self.init)
        self.first_of_copy = self.count if first_word is None else first_word
        self._restart_records(clock)

    # Controls

    def load(self, clock, cfg, restart=False):
        """load_active, or switch_now with restart, in this clock."""
        self.loads.append((clock, cfg))
        if restart:
            self.request.clear(clock)

    def set_pending(self, cfg):
        self.pending_cfg = cfg

    def reinit(self, clock, request):
        """reinit_i in this clock."""
        self.request.offer(clock, request)

    def soft_reset(self, clock):
        self.loads = [(c, cfg) for c, cfg in self.loads if c > clock]
        self._reset()

    def tap(self, k):
        return self.taps[k]

    # Data

    def reference(self, clock, decision):
        """A decision word on decision_i in this clock, in word order."""
        self.decisions[self.decision_count] = decision.bits
        self.decisions.pop(self.decision_count - 16, None)
        self.decision_count += 1

    def advance(self, clock):
        """Apply the loads of the clocks before this one."""
        while self.loads and self.loads[0][0] < clock:
            when, cfg = self.loads.pop(0)
            self._load(cfg, clock=when)

    def push(self, clock, word, freeze=False):
        """One valid input word in this clock. freeze is adapt_ctrl_i.taps or
        defect_i.freeze in this clock."""
        self.advance(clock)
        loading = any(when == clock for when, _ in self.loads)
        request = self.request.take(clock, word.index, allowed=not loading)
        reinit = request is not None and request.taps

        tagged = word.tag.active and self.pending_cfg is not None
        coef_taps = [INIT_SCALE * value for value in self.pending_cfg.eq.tap_init] if tagged else self.taps
        if reinit and not tagged:
            coef_taps = self.init
        coef = [tap >> COEF_SHIFT for tap in coef_taps]
        history = self.history
        samples = []
        for lane in range(LANES):
            history.append(word.sample[lane])
            total = 0
            for k in range(TAPS):
                total += coef[k] * history[-1 - k]
            samples.append(clamp((total + (1 << (OUT_SHIFT - 1))) >> OUT_SHIFT, SAMPLE_MIN, SAMPLE_MAX))
        number = self.count
        self.count += 1

        self._export(number - UPDATE_WORDS)

        # Taps at this arrival: a load, a re-init, a freeze, or the step of word number - 7
        # and the leak. A re-init acts as a load of the working copy.
        if tagged:
            self._load(self.pending_cfg, first_word=number, clock=clock)
        elif reinit:
            self.taps = list(self.init)
            self.first_of_copy = number
            self._restart_records(clock)
        else:
            if not freeze:
                step = self._step(number - UPDATE_WORDS)
                leak = [self._leak(k) for k in range(TAPS)]
                self.taps = [clamp(self.taps[k] + step[k] + leak[k], TAP_MIN, TAP_MAX) for k in range(TAPS)]

        adapts = number >= self.first_of_copy + SETTLE_WORDS
        self.outputs.append([number, tuple(samples), word.defect, adapts, word.index,
                             clock + LAT_CLOCKS, adapts])
        while self.outputs and self.outputs[0][0] < number - UPDATE_WORDS + 1:
            self.outputs.popleft()

        return [(clock + LAT_CLOCKS, BitWord(1, word.index, tuple(samples), word.defect, word.tag))]

    def _export(self, j):
        """LMS error of output word j before quantization, whether or not the taps step.
        Lanes inside defects and the first words of a copy are not used."""
        if j < 0 or not self.outputs or self.outputs[0][0] != j:
            return
        error = self._error(self.outputs[0])
        self.errors[error.index] = error

    def error_of(self, number):
        """The error word of output word number as it stands now, or None once its record
        has left."""
        for record in self.outputs:
            if record[0] == number:
                return self._error(record)
        return None

    def _error(self, record):
        j, equalized, defect, _, index, _, adapts = record
        errors = [0] * LANES
        used = 0
        if adapts and j - 2 in self.decisions and j - 1 in self.decisions:
            bits = []
            for word in (j - 2, j - 1):
                mask = self.decisions[word]
                bits += [(mask >> lane) & 1 for lane in range(LANES)]
            for lane in range(LANES):
                if (defect >> lane) & 1:
                    continue
                q = bits[lane + 1 : lane + 5]
                errors[lane] = saturate(equalized[lane] - reference(q, self.target, self.a, self.b),
                                        ERROR_W)
                used |= 1 << lane
        # The reference of output word j ends four bits before its samples
        index = (index - LANES) & 0xFFFF
        return DetectorError(1, index, tuple(errors), used)

    def _leak(self, k):
        if self.leak_shift == 0:
            return 0
        return (self.init[k] - self.taps[k] + (1 << (self.leak_shift - 1))) >> self.leak_shift

    def _step(self, j):
        """D_k(j) of output word j, or zeros when it gives no step."""
        zero = [0] * TAPS
        if j < 0 or not self.outputs or self.outputs[0][0] != j:
            return zero
        _, equalized, defect, adapts, _, _, _ = self.outputs[0]
        if not adapts:
            return zero
        bits = []
        for word in (j - 2, j - 1):
            mask = self.decisions.get(word)
            if mask is None:
                raise RuntimeError(f"decision word {word} missing at the error of word {j}")
            bits += [(mask >> lane) & 1 for lane in range(LANES)]
        # bits[m] is q[4 (j - 2) + m], so q[n - 7] for lane l of word j is bits[l + 1]
        offset = (self.count - 1 - j) * LANES
        total = [0] * TAPS
        used = False
        for lane in range(LANES):
            if (defect >> lane) & 1:
                continue
            q = bits[lane + 1 : lane + 5]
            error = equalized[lane] - reference(q, self.target, self.a, self.b)
            sign, exponent = quantize(error)
            if not sign:
                continue
            used = True
            back = offset + LANES - 1 - lane
            for k in range(TAPS):
                total[k] += sign * (self.history[-1 - back - k] << exponent)
        if not used:
            return zero
        return [scaled_step(value, self.mu_shift) for value in total]


def run(corrected, decisions, cfg, freeze=False, pending=None):
    """Equalized words of a stream. corrected and decisions are (clock, word) lists,
    applied in clock order with decisions first at equal clocks."""
    unit = AdaptiveEqualizer(cfg)
    unit.set_pending(pending if pending is not None else cfg)
    out = []
    waiting = deque(decisions)
    for clock, word in corrected:
        while waiting and waiting[0][0] <= clock:
            unit.reference(*waiting.popleft())
        out += unit.push(clock, word, freeze)
    return out, unit


# Replay of the unit testbench files

STIM_MODE_FIELDS = 2 + TAPS


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def _mode(fields):
    """Working-copy fields of one entry from the ctrl, levels and tap words of stim.txt."""
    ctrl, levels = fields[0], fields[1]
    return SimpleNamespace(
        eq=SimpleNamespace(mu_shift=ctrl & 0x1F, leak_shift=(ctrl >> 8) & 0x1F,
                           tap_init=[_signed(value, 10) for value in fields[2:]]),
        detect=SimpleNamespace(target=(ctrl >> 16) & 1, level_a=levels & 0x1FF,
                               level_b=(levels >> 16) & 0x1FF),
    )


def replay(stim_lines):
    """Expected lines of the unit testbench (output word, taps and error word per clock)
    for a stim.txt, from this model. The error of output word j goes out in the clock
    after output word j + 1 is presented, as the unit page times it."""
    unit = AdaptiveEqualizer()
    due = {}
    held = None
    errors_due = {}
    lines = []
    for clock, line in enumerate(stim_lines):
        fields = [int(value, 16) for value in line.split()]
        rst_n, soft_rst, load_active, switch_now, tap_freeze, defect_freeze = fields[:6]
        active = _mode(fields[6 : 6 + STIM_MODE_FIELDS])
        pending = _mode(fields[6 + STIM_MODE_FIELDS : 6 + 2 * STIM_MODE_FIELDS])
        rest = fields[6 + 2 * STIM_MODE_FIELDS :]
        valid, index = rest[0], rest[1]
        samples = tuple(_signed(value, SAMPLE_W) for value in rest[2:6])
        defect, tag, dec_valid, dec_index, dec_bits = rest[6:11]
        request = None
        if len(rest) > 13 and rest[11]:
            flags = rest[12]
            request = AdaptReinit(1, flags & 1, (flags >> 1) & 1, (flags >> 2) & 1, rest[13])

        # The taps on tap_o are the register before this clock's update, and rst_ni
        # clears them at once
        unit.advance(clock)
        taps = list(unit.taps) if rst_n else [0] * TAPS
        number = errors_due.pop(clock, None)
        error = unit.error_of(number) if number is not None and rst_n else None
        if not rst_n:
            unit = AdaptiveEqualizer()
            due = {}
            held = None
            errors_due = {}
        elif soft_rst:
            unit.soft_reset(clock)
            due = {key: word for key, word in due.items() if key <= clock}
        else:
            unit.set_pending(pending)
            if dec_valid:
                unit.reference(clock, DecisionWord(valid=1, index=dec_index, bits=dec_bits))
            # A load is staged before the word of its clock, which then takes no re-init
            if load_active:
                unit.load(clock, active)
            elif switch_now:
                unit.load(clock, pending, restart=True)
            if valid:
                word = BitWord(1, index, samples, defect, SwitchTag(tag >> 4, (tag >> 2) & 3, tag & 3))
                for out_clock, out in unit.push(clock, word, bool(tap_freeze or defect_freeze)):
                    due[out_clock] = (out, unit.count - 1)
            if request is not None:
                unit.reinit(clock, request)

        presented = due.pop(clock, None) if rst_n else None
        if presented is None:
            head = [0] * 8
        else:
            out, out_number = presented
            tag_bits = (out.tag.active << 4) | (out.tag.lane << 2) | out.tag.mode
            head = [1, out.index] + [value & 0x3FF for value in out.sample] + [out.defect, tag_bits]
            # A word presented with a soft reset sends no error and holds none
            if soft_rst:
                held = None
            else:
                if held is not None:
                    errors_due[clock + 1] = held
                held = out_number
        if soft_rst:
            held = None
        if error is None:
            tail = [0] * (3 + LANES)
        else:
            tail = [1, error.index] + [value & 0x7FF for value in error.error] + [error.used]
        lines.append(" ".join(f"{value:x}" for value in head + [tap & 0xFFFF for tap in taps] + tail))
    return lines
