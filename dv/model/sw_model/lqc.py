"""Lock-quality check: loop residuals judged in windows on the framer-input timeline."""

from dataclasses import dataclass
from types import SimpleNamespace

from .framer import sd
from .words import Packed

LANES = 4
INDEX_MASK = 0xFFFF
ERROR_W = 11
PHASE_SUM_W = 15
ERROR_CLIP = 255
MSQ_SCALE = 64
REINIT_LEAD_BITS = 128
SETTLE_RESET = 15
WINDOW_SHIFT_MIN = 3
WINDOW_SHIFT_MAX = 5
SETTLE_MIN = 1
VERDICT_CLOCKS = 4
TRACK = 2
HOLD = 3
VITERBI = 1
# Framer-input words that the check trails, so that the branch error of a word meets it
CHECK_WORDS = 2
THRESHOLD = 0
TARGET_ABBA = 1
# Words after a load, re-init or restart in which a failing window only erases
SETTLE_WORDS = 512
# Residual burst: two words whose mean square exceeds the window limit times the scale of the
# selected detector, in 1/64 of MSQ_SCALE. A verdict waits REACH_WORDS words for bursts.
BURST_SCALE = {THRESHOLD: 128, VITERBI: 48}
REACH_WORDS = 3
# A window with at most this many burst words is skipped like a defect window, one with more
# is judged, so that a loop fault that raises every residual still fails its window
BURST_WORDS_MAX = 4
BURST_COUNT_MAX = 7
# Escalation of a failure after the settle time
ESCALATE_REINIT = 0
ESCALATE_RESTART = 1
ESCALATE_SPENT = 2


@dataclass(slots=True)
class TimingResidual(Packed):
    valid: int = 0
    index: int = 0
    lock_state: int = 0
    phase_sum: int = 0
    phase_count: int = 0
    violations: int = 0
    lost: int = 0
    offset: int = 0
    LAYOUT = (("valid", 1, "u"), ("index", 16, "u"), ("lock_state", 3, "u"),
              ("phase_sum", PHASE_SUM_W, "s"), ("phase_count", 3, "u"), ("violations", 3, "u"),
              ("lost", 1, "u"), ("offset", 1, "u"))


@dataclass(slots=True)
class DetectorError(Packed):
    valid: int = 0
    index: int = 0
    error: tuple = (0, 0, 0, 0)
    used: int = 0
    LAYOUT = (("valid", 1, "u"), ("index", 16, "u"), ("error", ERROR_W, "s4"), ("used", 4, "u"))


@dataclass(slots=True)
class QualityVerdict(Packed):
    valid: int = 0
    last: int = 0
    erase: int = 0
    LAYOUT = (("valid", 1, "u"), ("last", 16, "u"), ("erase", 1, "u"))


@dataclass(slots=True)
class AdaptReinit(Packed):
    valid: int = 0
    baseline: int = 0
    taps: int = 0
    levels: int = 0
    index: int = 0
    LAYOUT = (("valid", 1, "u"), ("baseline", 1, "u"), ("taps", 1, "u"), ("levels", 1, "u"),
              ("index", 16, "u"))

    def merge(self, newer):
        """A newer request replaces a pending one: flags OR-ed, index of the newer."""
        return AdaptReinit(1, self.baseline | newer.baseline, self.taps | newer.taps,
                           self.levels | newer.levels, newer.index)


class PendingReinit:
    """The re-init request that an adaptive unit keeps. A request is taken at the end of its
    clock, so it applies only to words of later clocks. A newer one replaces a pending one
    with the flags OR-ed, and a clear drops both, also one arriving in the clock of the
    clear."""

    def __init__(self):
        self.clear(None)

    def clear(self, clock):
        self.pending = None
        self.arrived = None
        self.cleared = clock

    def offer(self, clock, request):
        if clock == self.cleared:
            return
        self._promote(clock)
        self.arrived = (clock, request)

    def _promote(self, clock):
        if self.arrived is not None and self.arrived[0] < clock:
            request = self.arrived[1]
            self.pending = request if self.pending is None else self.pending.merge(request)
            self.arrived = None

    def take(self, clock, index, allowed=True):
        """The request applied to a word of this clock with lane-0 index ``index``, or None."""
        self._promote(clock)
        if allowed and self.pending is not None and sd(index, self.pending.index) >= 0:
            request, self.pending = self.pending, None
            return request
        return None


def saturate(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return low if value < low else high if value > high else value


def working_copy(cfg):
    """The unit clamps the window and settle fields again at load, and starts from the
    clamped zero entry."""
    fields = vars(cfg.lqc) if cfg is not None else dict.fromkeys(
        ("window_shift", "settle_windows", "viol_limit", "mean_limit", "msq_limit",
         "phase_limit"), 0)
    copy = SimpleNamespace(**fields)
    copy.window_shift = min(max(copy.window_shift, WINDOW_SHIFT_MIN), WINDOW_SHIFT_MAX)
    copy.settle_windows = max(copy.settle_windows, SETTLE_MIN)
    copy.detector = cfg.detect.detector if cfg is not None else 0
    return copy


def crossings(word, last_bit):
    """Transition mask and zero-crossing value of each lane of a decision word, taken as the
    baseline loop's crossing term takes them, without the sign of the direction."""
    mask, values = 0, [0] * LANES
    for lane in range(LANES):
        bit = (word.bits >> lane) & 1
        before = (word.bits >> (lane - 1)) & 1 if lane else last_bit
        if before is None or bit == before:
            continue
        mask |= 1 << lane
        values[lane] = word.crossing[lane]
    return mask, tuple(values)


def tracking(state):
    return state in (TRACK, HOLD)


class QualityCheck:
    """sw_lqc stepped once per framer-input word, CHECK_WORDS words after the word arrived.
    Inputs of one word share its index."""

    def __init__(self, cfg=None):
        self.copy = working_copy(cfg)
        self.pending_cfg = cfg
        self.events = []
        self.windows = []  # (first index, last index, judged, failed tests, erase, sums)
        self._reset()

    def _reset(self):
        # Command switches: the staged entry, the clock of a switch word still to be
        # named, and the indices of the switch words on their way to the check
        self.switch_cfg = None
        self.switch_clock = None
        self.switch_words = []
        self.settle = SETTLE_RESET
        self.hold = SETTLE_WORDS
        self.escalation = ESCALATE_REINIT
        self.previous_state = None
        self.outstanding = None
        self.quality_ok = 0
        self.trail = []
        self.flushes = 0
        self.flush_clock = None
        self.crossing = {}
        self.last_bit = None
        self.pair = (0, 0)  # squared sum and lane count of the word before
        self.held = None  # verdict waiting for bursts, and its words still to wait
        self._open()

    def _open(self):
        self.count = 0
        self.first = None
        self.acquiring = False
        self.defective = False
        self.bursts = 0
        self.sums = [0] * 7  # S1, S2, N, P, Np, V, M

    # Controls

    def load(self, clock, cfg, restart=False):
        """load_active, or switch_now with restart. A command switch restarts the check
        only at the switch word, which switch_word() names once the timing loop has it."""
        if restart:
            self.switch_cfg = cfg
            self.switch_clock = clock
            self.flushes += 1
            self.flush_clock = clock
            return
        self.copy = working_copy(cfg)
        self.settle = self.copy.settle_windows
        self.hold = SETTLE_WORDS
        self.escalation = ESCALATE_REINIT

    def switch_word(self, clock, index):
        """A decision word reaching the timing loop in this clock."""
        if self.switch_clock is not None and clock >= self.switch_clock:
            self.switch_words.append(index)
            self.switch_clock = None

    def _restart(self):
        self.copy = working_copy(self.switch_cfg)
        self.settle = self.copy.settle_windows
        self.hold = SETTLE_WORDS
        self.escalation = ESCALATE_REINIT
        self.previous_state = None
        self.outstanding = None
        self.quality_ok = 0
        self.held = None
        self._open()

    def set_pending(self, cfg):
        self.pending_cfg = cfg

    def soft_reset(self, clock):
        self._reset()

    def take_events(self):
        events, self.events = self.events, []
        return events

    # One word

    def decision(self, word):
        """A threshold decision word reaching the timing loop. Its crossings wait for the
        word's turn in the check."""
        self.crossing[word.index] = crossings(word, self.last_bit)
        self.last_bit = (word.bits >> 3) & 1

    def arrive(self, clock, word):
        """A framer-input word arrives. Returns the word that the check steps in this
        clock, the one CHECK_WORDS words older, with the number of command switches before
        its arrival, or None. A word of the switch clock is flushed by the framer."""
        flushes = self.flushes - int(clock == self.flush_clock)
        self.trail.append((word, flushes))
        return self.trail.pop(0) if len(self.trail) > CHECK_WORDS else None

    def _lanes(self, word, adeq_error, branch_error, crossing, copy):
        """Mean sum, mean count, squared sum and lane count of the word. A lane counts when
        it is used and not erased at the framer input. With the Viterbi selected every term
        comes from its branch error. With the threshold detector the mean is taken over the
        zero-crossing values of the transitions and the square from the LMS error."""
        source = branch_error if copy.detector == VITERBI else adeq_error
        used = source.used & ~word.erase if source is not None else 0
        errors = [source.error[lane] for lane in range(LANES) if (used >> lane) & 1]
        square = sum(min(abs(error), ERROR_CLIP) ** 2 for error in errors)
        if copy.detector == VITERBI:
            return sum(errors), len(errors), square, len(errors)
        mask, values = crossing if crossing is not None else (0, (0,) * LANES)
        mask &= ~word.erase
        values = [values[lane] for lane in range(LANES) if (mask >> lane) & 1]
        return sum(values), len(values), square, len(errors)

    def push(self, clock, word, residual, adeq_error, branch_error=None, flushes=None,
             baseline_frozen=False, defect=0):
        """Framer-input word k, in the clock of framer-input word k + CHECK_WORDS. Returns
        the (clock, verdict) and (clock, reinit) it gives, each or None."""
        if word.index in self.switch_words:
            self.switch_words.remove(word.index)
            self._restart()
        # A frame-boundary switch loads the taps and levels of the new entry, so the settle
        # time starts again as after any other load
        if word.tag.active:
            self.copy = working_copy(self.pending_cfg)
            self.hold = SETTLE_WORDS
            self.escalation = ESCALATE_REINIT
        copy = self.copy
        out_clock = clock + VERDICT_CLOCKS
        reinit = None

        # Loss of lock or a restart of acquisition, as flagged by the timing loop
        state = residual.lock_state
        if residual.lost:
            reinit = AdaptReinit(1, 1, 1, 1, (word.index + REINIT_LEAD_BITS) & INDEX_MASK)
        elif residual.offset and not baseline_frozen:
            # A slicing offset restarts the baseline alone. The window closing with this word
            # is already blind to it, like every window before the restart index.
            reinit = AdaptReinit(1, 1, 0, 0, (word.index + REINIT_LEAD_BITS) & INDEX_MASK)
            self.outstanding = reinit.index
            self.settle = copy.settle_windows
        self.previous_state = state
        if residual.lost or not tracking(state):
            self.settle = copy.settle_windows
            self.acquiring = True

        # Contributions
        crossing = self.crossing.pop(word.index, None)
        mean, mean_count, square, count = self._lanes(word, adeq_error, branch_error, crossing,
                                                      copy)
        contribution = (mean, square, count, residual.phase_sum, residual.phase_count,
                        residual.violations, mean_count)
        self.sums = [total + part for total, part in zip(self.sums, contribution)]
        if self.first is None:
            self.first = word.index
        self.count += 1
        self.defective = self.defective or bool(defect)

        # Burst over this word and the one before
        pair_square, pair_count = self.pair[0] + square, self.pair[1] + count
        self.pair = (square, count)
        burst = pair_square > BURST_SCALE[copy.detector] * copy.msq_limit * pair_count
        self.bursts = min(self.bursts + int(burst), BURST_COUNT_MAX)

        verdict = None
        if self.held is not None:
            held, wait = self.held
            held = QualityVerdict(1, held.last, held.erase | int(burst))
            self.held = (held, wait - 1) if wait > 1 else None
            if wait == 1:
                self.quality_ok = int(not held.erase)
                # A verdict given by a word that the framer has flushed is dropped too
                if flushes is None or flushes == self.flushes:
                    verdict = held
        if self.count >= 1 << copy.window_shift:
            closed, window_reinit = self._close(out_clock, word, copy)
            reinit = reinit or window_reinit
            # A window that closed on a word the framer has flushed covers no bit it holds
            if flushes is None or flushes == self.flushes:
                self.held = (closed, REACH_WORDS)
        if reinit is not None:
            self.outstanding = reinit.index
            self.settle = copy.settle_windows
            self.hold = SETTLE_WORDS
            self.events.append((out_clock, "quality_reinit", reinit))
        return ((out_clock, verdict) if verdict else None,
                (out_clock, reinit) if reinit else None)

    def _close(self, clock, word, copy):
        s1, s2, n, p, n_phase, violations, m = self.sums
        width = 1 << copy.window_shift
        blind = self.outstanding is not None and sd(self.first, self.outstanding) < 0
        if not blind:
            self.outstanding = None
        short_burst = 0 < self.bursts <= BURST_WORDS_MAX
        judged = (not self.acquiring and not self.defective and not short_burst and not blind
                  and n >= 2 * width)
        settling = self.hold > 0
        if judged:
            self.hold = max(self.hold - self.count, 0)
        failed = []
        reinit = None
        if judged:
            if abs(s1) > copy.mean_limit * m:
                failed.append("mean")
            if s2 > MSQ_SCALE * copy.msq_limit * n:
                failed.append("msq")
            if n_phase > 0 and abs(p) > copy.phase_limit * n_phase:
                failed.append("phase")
            if violations > copy.viol_limit:
                failed.append("violations")
            if failed:
                self.settle = copy.settle_windows
                self.events.append((clock, "quality_fail", tuple(failed)))
                residual = "mean" in failed or "msq" in failed
                if residual and not settling:
                    reinit = self._escalate(clock, word, failed)
                erase = 1
            elif self.settle > 0:
                self.settle -= 1
                erase = 1
            else:
                erase = 0
                if not self.bursts:
                    self.escalation = ESCALATE_REINIT
        else:
            erase = 1
        erase |= int(self.bursts > 0)
        last = (word.index + 3) & INDEX_MASK
        self.windows.append((self.first, last, judged, tuple(failed), erase, tuple(self.sums)))
        self._open()
        return QualityVerdict(1, last, erase), reinit

    def _escalate(self, clock, word, failed):
        """First failure after the settle time: the taps and levels restart if the mean
        square failed, and the settle time starts again. Second: the timing loop restarts
        acquisition, whose loss of lock re-initializes every loop. Later ones only erase
        until an unflagged window or a load rearms."""
        index = (word.index + REINIT_LEAD_BITS) & INDEX_MASK
        if self.escalation == ESCALATE_REINIT:
            self.escalation = ESCALATE_RESTART
            self.hold = SETTLE_WORDS
            if "msq" in failed:
                return AdaptReinit(1, 0, 1, 1, index)
            return None
        if self.escalation == ESCALATE_RESTART:
            self.escalation = ESCALATE_SPENT
            self.hold = SETTLE_WORDS
            self.events.append((clock, "quality_restart", 1))
        return None
