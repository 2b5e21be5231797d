"""Timing loop: phase detector, two frequency detectors, PI filter and lock state machine."""

from bisect import bisect_right
from collections import deque
from types import SimpleNamespace

from . import regs
from .lqc import PHASE_SUM_W, TimingResidual
from .words import NcoCtrl

FREQ_ACQ, PHASE_ACQ, TRACK, HOLD, HOLD_EXPIRED = range(5)
STATE_NAMES = ("FREQ_ACQ", "PHASE_ACQ", "TRACK", "HOLD", "HOLD_EXPIRED")
LATENCY = 2
DEFECT_DETECT_WORDS = 16
FREQ_W = 21
KICK_W = 22
BALANCE_W = 11
LOCK_SLIP_LIMIT = 2
# A window that passes by less than this was often lost again at the first loss window
LOCK_MARGIN = 8
TRACK_SETTLE_WORDS = 16
PHASE_ACQ_TRIES = 4
# Violations of marks and spaces that are not yet paired, and the opposite excess that
# restarts the baseline
UNPAIRED_MAX = 15
PAIRS_PER_WORD = 2
UNPAIRED_LEAK_WORDS = 16
OFFSET_LIMIT = 8
VERDICT_WORDS = 12
VERDICT_CLOCKS = 4
ACQ_BITS_MAX = (1 << 17) - 1


def clamp(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return low if value < low else high if value > high else value


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def working_copy(cfg):
    if cfg is None:
        cfg = regs.decode(regs.reset_entry())
    copy = SimpleNamespace(**vars(cfg.tl))
    copy.frame_len = cfg.framer.frame_len
    return copy


class TimingLoop:
    def __init__(self, cfg=None):
        self.copy = working_copy(cfg)
        self.pending_cfg = cfg
        self.controls = []  # (clock, kind, cfg) of load_active and switch_now
        self.states = [(-(1 << 60), FREQ_ACQ)]  # (first clock visible, state)
        self.freqs = [(-(1 << 60), 0)]
        self.outputs = {}  # clock -> NcoCtrl on nco_ctrl_o
        self.phase_errors = {}  # clock -> error on phase_err_o
        self.residuals = {}  # index -> TimingResidual on residual_o
        self.events = []
        self.marks = {}  # (index, clock at the framer input) -> defect mark D
        self.kinds = deque()  # (index, state after the word's step), oldest first
        self._reset_registers()

    # Reset and restart

    def _reset_registers(self):
        self.state = FREQ_ACQ
        self.integrator = 0
        self.accum = 0  # S, 40 bits
        self.snap = 0
        self.hold_history = deque(maxlen=DEFECT_DETECT_WORDS)
        self.processed = 0
        self.pending_sync = []
        self.line = deque()  # verdict records in word order, see _enter
        self.line_words = deque(maxlen=VERDICT_WORDS)
        self.flushes = []
        self.window_clock = -(1 << 60)
        self._clear_window()
        self.pending_loss = self.pending_timeout = False
        self._restart()

    def _restart(self):
        self.state = FREQ_ACQ
        self.stored = FREQ_ACQ
        self.hold_bits = 0
        self._clear_monitors()
        self.prev_ok = self.run_ok = 0
        self.last_ok = [0, 0]  # per direction, falling and rising
        self.prev_bit = 0
        self.last_error = [0, 0]
        self.last_raw = 0
        self.run_len = 0
        self._clear_unpaired()
        self.stage2 = []
        self.primed = 0
        self.pending_sync = []
        self.prev_hold_req = 0
        self.acq_bits = 0
        self.acq_measured = 0

    def _clear_unpaired(self):
        self.unpaired_marks = self.unpaired_spaces = 0
        self.leak_count = 0

    def _show_state(self, clock):
        if self.states[-1][0] == clock:
            self.states[-1] = (clock, self.state)
        elif self.states[-1][1] != self.state:
            self.states.append((clock, self.state))

    def soft_reset(self, clock):
        """soft_rst_i high in this clock. Returns the NCO updates it withdraws.

        The word that arrived in the clock before is still in the filter stage, so its
        update of nco_ctrl_o and its pulses never appear.
        """
        self.controls = [c for c in self.controls if c[0] > clock]
        self.residuals = {}
        self.marks = {}
        self.kinds.clear()
        self.copy = working_copy(None)
        self._reset_registers()
        self.states = [item for item in self.states if item[0] <= clock]
        self.freqs = [item for item in self.freqs if item[0] <= clock]
        self.events = [item for item in self.events if item[0] <= clock]
        withdrawn = [(when, ctrl) for when, ctrl in self.outputs.items() if when > clock]
        self.phase_errors = {
            when: error for when, error in self.phase_errors.items() if when <= clock
        }
        for when, _ in withdrawn:
            del self.outputs[when]
        self._show_state(clock + 1)
        if self.freqs[-1][1] != 0:
            self.freqs.append((clock + 1, 0))
        return withdrawn

    def load(self, clock, cfg, restart=False):
        """load_active (restart False) or switch_now (restart True) in this clock."""
        self.controls.append((clock, restart, cfg))

    def set_pending(self, cfg):
        self.pending_cfg = cfg

    def _apply_controls(self, clock):
        while self.controls and self.controls[0][0] < clock:
            when, restart, cfg = self.controls.pop(0)
            self.copy = working_copy(cfg)
            if restart:
                later = [item for item in self.pending_sync if item[0] > when]
                self._resolve(when - 1)
                self._flush(when)
                self._restart()
                self.pending_sync = later
                self._show_state(when + 1)

    # Verdict line

    def defect_mark(self, clock, index, marked):
        """The defect mark of the framer-input word of this index, in the clock in which
        the defect detector delivers it."""
        self.marks[(index, clock)] = int(bool(marked))
        if len(self.marks) > 4096:
            del self.marks[next(iter(self.marks))]

    def _enter(self, clock, index, counts=None, timeout=0):
        """Every decision word that the residual stream carries enters the line in the
        clock after it arrives, with its loss counts (violations, big errors, transitions)
        when it was counted in TRACK. It leaves when the word VERDICT_WORDS later enters,
        plus VERDICT_CLOCKS."""
        entry = clock + 1
        if len(self.line_words) == VERDICT_WORDS:
            self.line_words[0][1] = entry + VERDICT_CLOCKS
        record = [index, None, entry, counts, timeout]
        self.line_words.append(record)
        self.line.append(record)

    def _clear_window(self):
        self.window_words = self.window_violations = self.window_balance = 0

    def _loss_window(self, counts):
        """One unmarked TRACK word leaving the line. Returns 1 when the window gives a loss
        verdict."""
        violations, big, transitions = counts
        self.window_words = min(self.window_words + 1, 255)
        self.window_violations = min(self.window_violations + violations, 255)
        self.window_balance = signed(self.window_balance + 2 * big - transitions, BALANCE_W)
        full = self.window_words >= self.copy.loss_window
        loss = (self.window_violations > self.copy.loss_viol_limit
                or (full and self.window_balance > 0))
        if loss or full:
            self._clear_window()
        return int(loss)

    def _flush(self, clock):
        self.flushes.append(clock)
        self.pending_loss = self.pending_timeout = False

    def _resolve(self, clock):
        """Words that left the line up to this clock, joined with their defect marks."""
        while self.line and self.line[0][1] is not None and self.line[0][1] <= clock:
            index, leave, entry, counts, timeout = self.line.popleft()
            if any(self.window_clock < f <= leave for f in self.flushes):
                self._clear_window()
            self.window_clock = leave
            key = (index, leave)
            if any(entry <= f <= leave for f in self.flushes):
                self.marks.pop(key, None)
                continue
            if key not in self.marks:
                raise RuntimeError(f"clock {leave}: decision word {index} leaves the verdict "
                                   "line with no defect mark of the same index")
            mark = self.marks.pop(key)
            if counts is not None and not mark and self._loss_window(counts):
                self.pending_loss = True
            if timeout and not mark:
                self.pending_timeout = True

            if any(f > leave for f in self.flushes):
                self.pending_loss = self.pending_timeout = False
        # Words that never reach the line's end are dropped by a later flush or reset
        while self.line and self.line[0][1] is None and len(self.line) > VERDICT_WORDS:
            self.line.popleft()
        if len(self.flushes) > 64:
            self.flushes = self.flushes[-64:]

    # Side inputs

    def sync(self, clock, event):
        """sync_i in this clock (found sync)."""
        self.pending_sync.append((clock, "found", event))

    def frame_lost(self, clock):
        """frame_lost_i in this clock."""
        self.pending_sync.append((clock, "lost", None))

    def restart(self, clock):
        """restart_i in this clock."""
        self.pending_sync.append((clock, "restart", None))

    def word_kind(self, index):
        """Kind of the framer-input word of this index, from the word line. None when the
        line is empty, which only happens in the words right after a reset."""
        if not self.kinds:
            return None
        expected, kind = self.kinds.popleft()
        if expected != index:
            raise RuntimeError(f"framer word {index:#06x} meets the kind of decision word "
                               f"{expected:#06x}")
        return kind

    def lock_state(self, clock):
        self._apply_controls(clock)
        position = bisect_right(self.states, (clock, 99)) - 1
        return self.states[position][1]

    def control(self, clock):
        """The NcoCtrl on nco_ctrl_o in this clock, or None when no word updates it."""
        return self.outputs.get(clock)

    def phase_error(self, clock):
        """The error on phase_err_o in this clock, or None when it is not valid."""
        return self.phase_errors.get(clock)

    def freq(self, clock):
        position = bisect_right(self.freqs, (clock, 1 << 40)) - 1
        return self.freqs[position][1]

    def take_events(self):
        events, self.events = self.events, []
        return events

    # One decision word

    def push(self, clock, word, hold_req=0):
        """A valid decision word arriving in this clock. Returns [(clock, NcoCtrl)]."""
        self._apply_controls(clock)
        if any(c[0] == clock for c in self.controls):
            # The loop restarts with this word, which it ignores
            self.residuals[word.index] = TimingResidual(1, word.index, FREQ_ACQ)
            self._enter(clock, word.index)
            restart = any(c[0] == clock and c[1] for c in self.controls)
            self.kinds.append((word.index, FREQ_ACQ if restart else self.state))
            return []
        self._resolve(clock)
        loss_commit, timeout_commit = self.pending_loss, self.pending_timeout
        self.pending_loss = self.pending_timeout = False
        copy = self.copy
        if word.tag.active:
            copy = self.copy = working_copy(self.pending_cfg)

        found = lost = None
        restart_request = False
        for item in [e for e in self.pending_sync if e[0] <= clock]:
            self.pending_sync.remove(item)
            if item[1] == "found":
                found = item[2]
            elif item[1] == "restart":
                restart_request = True
            else:
                lost = True

        before = self.state
        held = before in (HOLD, HOLD_EXPIRED) or bool(hold_req)
        blank = held or bool(word.tag.active)
        tracking_before = self._tracking(before)

        # Stage-2 snapshot, on every word with a found sync
        launch = None
        if found is not None:
            delta = signed(self.accum - self.snap, 40)
            self.snap = self.accum
            was_primed = self.primed
            self.primed = 1
            error = found.distance - copy.frame_len
            if (
                before in (FREQ_ACQ, PHASE_ACQ)
                and not held
                and was_primed
                and not found.first
                and abs(error) <= copy.fd2_range
            ):
                launch = [3, clamp(delta >> 12, 24), error]
        self.accum = (self.accum + self.integrator) & ((1 << 40) - 1)

        counts = self._detector(word, copy, blank)

        # Stage-2 pipeline, word-gated
        apply_stage2 = None
        for item in self.stage2:
            item[0] -= 1
        if self.stage2 and self.stage2[0][0] == 0:
            _, mean, error = self.stage2.pop(0)
            product_mean = mean * copy.frame_recip
            product_error = error * copy.frame_recip
            apply_stage2 = clamp((product_mean >> 11) - (product_error >> 1), FREQ_W)
        if launch is not None:
            self.stage2.append(launch)

        # Loop filter and stage 1
        kick = 0
        next_integrator = self.integrator
        window_end = None
        applied = False
        if not held:
            if before == FREQ_ACQ:
                if self.fd1_count + 1 >= copy.fd1_window:
                    window_end = self.fd1_accum + counts.evidence
                    self.fd1_accum = self.fd1_count = 0
                else:
                    self.fd1_accum += counts.evidence
                    self.fd1_count += 1
            track = before == TRACK
            kp = copy.kp_track if track else copy.kp_acq
            ki = copy.ki_track if track else copy.ki_acq
            kick = clamp(counts.error << kp, KICK_W)
            delta_i = clamp(counts.error << ki, KICK_W)
            delta_f = clamp(window_end << copy.fd1_shift, KICK_W) if window_end is not None else 0
            next_integrator = clamp(self.integrator + delta_i + delta_f, FREQ_W)
            if apply_stage2 is not None and before in (FREQ_ACQ, PHASE_ACQ):
                next_integrator = clamp(
                    self.integrator + ((apply_stage2 - self.integrator) >> copy.fd2_shift), FREQ_W
                )
                applied = True

        # Lock state machine
        out_clock = clock + LATENCY
        self.word_lost = False
        after = self._state_machine(clock, copy, before, held, hold_req, counts, lost, applied,
                                    restart_request or timeout_commit)

        # A committed loss verdict, in TRACK or in a hold that came from TRACK
        if loss_commit:
            if not tracking_before:
                raise RuntimeError(f"clock {clock}: loss verdict committed outside tracking")
            if after in (HOLD, HOLD_EXPIRED):
                self.stored = FREQ_ACQ
            elif after != FREQ_ACQ:
                after = FREQ_ACQ
                self._clear_monitors()
            if not self.word_lost:
                self.word_lost = True
                self.events.append((out_clock, "lock_lost", 1))
        if after == HOLD and before != HOLD:
            full = len(self.hold_history) == DEFECT_DETECT_WORDS
            next_integrator = self.hold_history[0] if full else 0

        # No-progress timer. Only the first accepted stage-2 distance restarts it, because an
        # acquisition that cycles between FREQ_ACQ and PHASE_ACQ keeps measuring frames.
        counting = not held and before in (FREQ_ACQ, PHASE_ACQ)
        first_measure = launch is not None and not self.acq_measured
        timer_next = self.acq_bits + 4
        timeout = (counting and not first_measure and after != TRACK
                   and timer_next >= copy.acq_timeout)
        reacquire = restart_request or timeout_commit
        if reacquire or after == TRACK or before == TRACK:
            self.acq_bits = 0
            self.acq_measured = 0
        elif first_measure:
            self.acq_bits = 0
            self.acq_measured = 1
        elif counting:
            self.acq_bits = min(timer_next, ACQ_BITS_MAX)

        # Restart from the nominal period. A freeze request still means HOLD, left to FREQ_ACQ.
        if reacquire:
            self.stored = FREQ_ACQ
            if not hold_req:
                after = FREQ_ACQ
                self.hold_bits = 0
            self._clear_monitors()
            next_integrator = kick = 0
            self.hold_history.clear()
            self.stage2 = []
            self.primed = 0
        if timeout_commit:
            self.events.append((out_clock, "acq_restart", 1))

        # The word's loss counts and timer verdict join the line, which ends with every
        # stretch of tracking and every restart of the timer
        counted = before == TRACK and not held
        loss_counts = (counts.violations, counts.big, counts.transitions) if counted else None
        self._enter(clock, word.index, loss_counts, int(timeout))
        if self._tracking(after) != tracking_before or first_measure or reacquire:
            self._flush(clock + 1)

        self.residuals[word.index] = TimingResidual(
            1, word.index, before, clamp(counts.error, PHASE_SUM_W), counts.transitions,
            min(counts.violations, 7), int(self.word_lost or reacquire), counts.offset)
        self.integrator = next_integrator
        self.hold_history.append(self.integrator)
        self.processed += 1
        self.state = after
        self.kinds.append((word.index, after))

        if not held and counts.transitions == 1:
            self.phase_errors[out_clock] = counts.error
        self._show_state(out_clock)
        if self.freqs[-1][1] != self.integrator:
            self.freqs.append((out_clock, self.integrator))
        ctrl = NcoCtrl(1, self.integrator, 1, kick)
        self.outputs[out_clock] = ctrl
        return [(out_clock, ctrl)]

    def _detector(self, word, copy, blank):
        counts = SimpleNamespace(
            error=0, transitions=0, short=0, long=0, slow=0, fast=0, big=0, poor=0, offset=0
        )
        bits = [(word.bits >> lane) & 1 for lane in range(4)]
        raw = [(word.raw >> lane) & 1 for lane in range(4)]
        if blank:
            self.prev_ok = self.run_ok = 0
            self.last_ok = [0, 0]
            self._clear_unpaired()
        else:
            level = copy.loss_phase_level
            for lane in range(4):
                before_bit = bits[lane - 1] if lane else self.prev_bit
                if lane == 0 and not self.prev_ok:
                    continue
                if bits[lane] == before_bit:
                    continue
                z = word.crossing[lane]
                error = z if bits[lane] else -z
                counts.error += error
                counts.transitions += 1

                # Slips against the last transition of the same direction
                rising = bits[lane]
                last = self.last_error[rising]
                if self.last_ok[rising] and last > level and error < -level:
                    counts.slow += 1
                if self.last_ok[rising] and last < -level and error > level:
                    counts.fast += 1
                self.last_error[rising] = error
                self.last_ok[rising] = 1
                if abs(error) > level:
                    counts.big += 1
                if abs(error) > copy.phase_lock_level:
                    counts.poor += 1

            # Signed evidence of each polarity, short minus long
            marks = spaces = 0
            for lane in range(4):
                previous = raw[lane - 1] if lane else self.last_raw
                if raw[lane] == previous:
                    self.run_len = min(self.run_len + 1, 31)
                else:
                    if self.run_ok:
                        step = int(self.run_len < copy.run_min) - int(self.run_len > copy.run_max)
                        if previous:
                            marks += step
                        else:
                            spaces += step
                    self.run_len = 1
                    self.run_ok = 1
            self.prev_ok = 1
            self._pair(counts, marks, spaces)

        self.prev_bit = bits[3]
        self.last_raw = raw[3]
        counts.evidence = counts.short + counts.slow - counts.long - counts.fast
        counts.violations = counts.short + counts.long
        counts.quiet = counts.short + counts.long + counts.slow + counts.fast == 0
        return counts

    def _pair(self, counts, marks, spaces):
        """Pair the violations of marks with those of spaces. A pair of the same sign is a
        clock error and counts as two short or two long runs. What stays unpaired with
        opposite signs is a slicing offset."""
        marks += self.unpaired_marks
        spaces += self.unpaired_spaces
        common = 0
        if marks > 0 and spaces > 0:
            common = min(marks, spaces, PAIRS_PER_WORD)
        elif marks < 0 and spaces < 0:
            common = -min(-marks, -spaces, PAIRS_PER_WORD)
        marks -= common
        spaces -= common
        counts.short = 2 * max(common, 0)
        counts.long = 2 * max(-common, 0)

        if abs(spaces - marks) >= OFFSET_LIMIT:
            counts.offset = 1
            self._clear_unpaired()
            return
        self.leak_count = (self.leak_count + 1) % UNPAIRED_LEAK_WORDS
        if self.leak_count == 0:
            marks -= (marks > 0) - (marks < 0)
            spaces -= (spaces > 0) - (spaces < 0)
        self.unpaired_marks = max(min(marks, UNPAIRED_MAX), -UNPAIRED_MAX)
        self.unpaired_spaces = max(min(spaces, UNPAIRED_MAX), -UNPAIRED_MAX)

    def _state_machine(self, clock, copy, before, held, hold_req, counts, lost, applied=False,
                       reacquire=False):
        out_clock = clock + LATENCY
        if held:
            self._clear_monitors()
            if before in (FREQ_ACQ, PHASE_ACQ, TRACK):
                self.stored = before
                self.hold_bits = 4
                return HOLD
            if before == HOLD:
                if not hold_req:
                    return self.stored
                if self.hold_bits + 4 >= copy.hold_limit:
                    self.events.append((out_clock, "hold_expired", 1))
                    return HOLD_EXPIRED
                self.hold_bits = min(self.hold_bits + 4, (1 << 17) - 1)
                return HOLD
            if hold_req:
                return HOLD_EXPIRED
            # A loop that was tracking has lost its phase, an acquiring one carries on
            return PHASE_ACQ if self.stored == TRACK else self.stored

        sat = lambda value: min(value, 255)
        settled = self.settle_count == TRACK_SETTLE_WORDS
        if before == FREQ_ACQ:
            self.quiet_count = sat(self.quiet_count + 1) if counts.quiet else 0
        if before == PHASE_ACQ:
            self.lock_count = sat(self.lock_count + 1)
            excess = 2 * counts.poor - counts.transitions
            self.lock_balance = signed(self.lock_balance + excess, BALANCE_W)
            self.slip_balance = signed(self.slip_balance + counts.slow - counts.fast, BALANCE_W)
            self.loss_count = sat(self.loss_count + counts.violations)
            self.window_count = sat(self.window_count + 1)
        if before == TRACK:
            self.settle_count = min(self.settle_count + 1, TRACK_SETTLE_WORDS)
        window_end = self.window_count >= copy.loss_window

        after = before
        lock_window_end = False
        if before == FREQ_ACQ and (applied or self.quiet_count >= copy.freq_lock_words):
            after = PHASE_ACQ
        elif before == PHASE_ACQ and self.loss_count > copy.loss_viol_limit:
            after = FREQ_ACQ
        elif before == PHASE_ACQ and applied:
            # The window so far saw the old frequency. It starts again, and no try is counted.
            self.lock_count = self.lock_balance = self.slip_balance = 0
        elif before == PHASE_ACQ and self.lock_count >= copy.phase_lock_words:
            if self.lock_balance <= -LOCK_MARGIN and abs(self.slip_balance) <= LOCK_SLIP_LIMIT:
                after = TRACK
                if not reacquire:
                    self.events.append((out_clock, "lock_acquired", 1))
            else:
                lock_window_end = True
        elif before == TRACK and lost and settled:
            after = FREQ_ACQ
            self.word_lost = True
            self.events.append((out_clock, "lock_lost", 1))

        if after != before:
            self._clear_monitors()
            return after
        if lock_window_end:
            self.lock_count = self.lock_balance = self.slip_balance = 0
            self.fail_count += 1

            # A loop stuck on a false phase lock starts over from frequency acquisition,
            # quietly and with the integrator kept
            if self.fail_count >= PHASE_ACQ_TRIES:
                self._clear_monitors()
                return FREQ_ACQ
        if window_end and before == PHASE_ACQ:
            self.window_count = self.loss_count = 0
        return after

    def _tracking(self, state):
        return state == TRACK or (state in (HOLD, HOLD_EXPIRED) and self.stored == TRACK)

    def _clear_monitors(self):
        self.quiet_count = self.lock_count = self.loss_count = self.window_count = 0
        self.lock_balance = self.slip_balance = 0
        self.settle_count = 0
        self.fd1_accum = self.fd1_count = 0
        self.fail_count = 0


def run(decisions, cfg, syncs=(), hold=None):
    """NCO control words for a stream of (clock, DecisionWord) and (clock, SyncEvent)."""
    unit = TimingLoop(cfg)
    events = sorted(syncs, key=lambda item: item[0])
    out = []
    for clock, word in decisions:
        while events and events[0][0] <= clock:
            unit.sync(*events.pop(0))
        out += unit.push(clock, word, hold(clock) if hold else 0)
    return out, unit
