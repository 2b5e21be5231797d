#!/usr/bin/env python3
"""Stimulus and expected files for the timing-loop unit tests, from doc/units/timing_loop.rst."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / 'model'))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / 'common'))
from sw_model import regs, timing_loop  # noqa: E402
from sw_model.words import DecisionWord, SwitchTag, SyncEvent  # noqa: E402
from unit_vectors import sample_hex, write_vectors  # noqa: E402

FA, PA, TR, HOLD, HE = 0, 1, 2, 3, 4
DEFECT_DETECT_WORDS = 16
LOCK_SLIP_LIMIT = 2
LOCK_MARGIN = 8
TRACK_SETTLE_WORDS = 16
PHASE_ACQ_TRIES = 4
UNPAIRED_MAX = 15
PAIRS_PER_WORD = 2
UNPAIRED_LEAK_WORDS = 16
OFFSET_LIMIT = 8

# Mode-entry word offsets and field positions, as in the register map
MW_DETECT_CTRL, MW_TL_GAIN, MW_TL_FD1, MW_TL_FD2 = 18, 20, 21, 22
MW_TL_LOCK, MW_TL_HOLD, MW_TL_LOSS, MW_TL_ACQ = 23, 24, 25, 26
MW_FRAMER_CTRL, MW_FRAME_LEN = 30, 31
TL_WORDS = (MW_DETECT_CTRL, MW_TL_GAIN, MW_TL_FD1, MW_TL_FD2, MW_TL_LOCK, MW_TL_HOLD,
            MW_TL_LOSS, MW_TL_ACQ, MW_FRAMER_CTRL, MW_FRAME_LEN)
ACQ_TIMEOUT_MIN = 4096
VERDICT_WORDS, VERDICT_CLOCKS = 12, 4
# A decision word's defect mark arrives this many clocks after decision word k + 12
MARK_DELAY = VERDICT_CLOCKS + 1


def clamp(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return max(low, min(high, value))


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def fields(words):
    f = lambda w, lo, n: (words.get(w, 0) >> lo) & ((1 << n) - 1)
    return dict(
        target=f(MW_DETECT_CTRL, 0, 1),
        kp_acq=f(MW_TL_GAIN, 0, 5), ki_acq=f(MW_TL_GAIN, 8, 5),
        kp_track=f(MW_TL_GAIN, 16, 5), ki_track=f(MW_TL_GAIN, 24, 5),
        run_min=f(MW_TL_FD1, 0, 5), run_max=f(MW_TL_FD1, 8, 5),
        fd1_shift=f(MW_TL_FD1, 16, 5), fd1_window=f(MW_TL_FD1, 24, 8),
        fd2_range=f(MW_TL_FD2, 0, 12), fd2_shift=f(MW_TL_FD2, 24, 5),
        freq_lock_words=f(MW_TL_LOCK, 0, 8), phase_lock_level=f(MW_TL_LOCK, 8, 8),
        phase_lock_words=f(MW_TL_LOCK, 16, 8),
        hold_limit=f(MW_TL_HOLD, 0, 16), frame_recip=f(MW_TL_HOLD, 16, 16),
        loss_viol_limit=f(MW_TL_LOSS, 0, 8), loss_window=f(MW_TL_LOSS, 8, 8),
        loss_phase_level=f(MW_TL_LOSS, 16, 8), acq_timeout=f(MW_TL_ACQ, 0, 16),
        frame_len=f(MW_FRAME_LEN, 0, 16),
    )


# The working copy before the first load, zero except for the timer at its clamp
RESET_CFG = fields({MW_TL_ACQ: ACQ_TIMEOUT_MIN})


class TimingLoop:
    """The timing loop as the unit page describes it, one call per clock."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.work = dict(RESET_CFG)
        self.pending_sync = None
        self.pending_lost = False
        self.pending_restart = False
        self.acq_bits = 0
        self.measured = False
        # detector trackers
        self.prev_ok = False
        self.prev_bit = 0
        self.last_ok = [False, False]  # falling, rising
        self.last_error = [0, 0]
        self.run_ok = False
        self.last_raw = 0
        self.run_len = 0
        self.unpaired = [0, 0]  # marks, spaces
        self.leak = 0
        self.meas = None
        # state machine
        self.state = FA
        self.stored = FA
        self.hold_bits = 0
        self.quiet = self.lock = self.loss = self.window = 0
        self.lock_balance = self.slip_balance = self.settle = 0
        self.fails = 0
        # filter
        self.integ = 0
        self.fd1_acc = 0
        self.fd1_count = 0
        self.sum = 0
        self.snap = 0
        self.primed = False
        self.stages = [None, None, None]
        self.copy = [0] * DEFECT_DETECT_WORDS
        # verdict queue
        self.slots = [None] * VERDICT_WORDS
        self.line_stages = [None] * VERDICT_CLOCKS
        self.window_words = self.window_violations = self.window_balance = 0
        self.loss_pending = self.timeout_pending = False
        self.seen = None
        self.clock_count = 0
        self.verdicts = []
        # kind line, emptied by the resets alone
        self.kind_slots = [None] * VERDICT_WORDS
        self.kind_stages = [None] * VERDICT_CLOCKS
        # outputs
        self.out = dict(strobe=0, freq=0, kick=0, state=FA, acquired=0, lost=0, expired=0,
                        phase_valid=0, phase=0, acq_restart=0, residual_lost=0,
                        residual_offset=0, kind_valid=0, kind=0)

    def restart(self):
        self.state = FA
        self.stored = FA
        self.hold_bits = 0
        self.quiet = self.lock = self.loss = self.window = 0
        self.lock_balance = self.slip_balance = self.settle = 0
        self.fails = 0
        self.prev_ok = self.run_ok = False
        self.last_ok = [False, False]
        self.last_error = [0, 0]
        self.prev_bit = self.last_raw = self.run_len = 0
        self.unpaired = [0, 0]
        self.leak = 0
        self.fd1_acc = self.fd1_count = 0
        self.stages = [None, None, None]
        self.primed = False
        self.pending_sync = None
        self.pending_lost = False
        self.pending_restart = False
        self.acq_bits = 0
        self.measured = False

    # Detector stage
    def measure(self, word, cfg, held):
        blank = held or word['tag']
        bits, raw = word['bits'], word['raw']
        errors = []
        for lane in range(4):
            previous = self.prev_bit if lane == 0 else bits[lane - 1]
            if blank or bits[lane] == previous or (lane == 0 and not self.prev_ok):
                continue
            crossing = word['cross'][lane]
            errors.append((crossing if bits[lane] else -crossing, bits[lane]))

        level = cfg['loss_phase_level']
        slow = fast = 0
        for error, direction in errors:
            previous_error = self.last_error[direction]
            if self.last_ok[direction] and previous_error > level and error < -level:
                slow += 1
            if self.last_ok[direction] and previous_error < -level and error > level:
                fast += 1
            self.last_ok[direction], self.last_error[direction] = True, error
        if blank:
            self.last_ok = [False, False]
        errors = [error for error, _ in errors]

        # Signed violations per polarity (index 1 for a run of ones), then pairs of the same
        # sign as clock evidence and an opposite excess as an offset
        side = [0, 0]
        run_ok, last_raw, run_len = self.run_ok, self.last_raw, self.run_len
        for lane in range(4):
            if raw[lane] == last_raw:
                run_len = min(run_len + 1, 31)
            else:
                if run_ok and not blank:
                    side[last_raw] += int(run_len < cfg['run_min']) - int(run_len > cfg['run_max'])
                run_len, run_ok, last_raw = 1, True, raw[lane]
        self.run_ok = run_ok and not blank
        self.last_raw, self.run_len = last_raw, run_len

        short = long = offset = 0
        if blank:
            self.unpaired, self.leak = [0, 0], 0
        else:
            marks, spaces = self.unpaired[0] + side[1], self.unpaired[1] + side[0]
            pair = 0
            if marks > 0 and spaces > 0:
                pair = min(marks, spaces, PAIRS_PER_WORD)
            elif marks < 0 and spaces < 0:
                pair = max(marks, spaces, -PAIRS_PER_WORD)
            marks, spaces = marks - pair, spaces - pair
            short, long = 2 * max(pair, 0), 2 * max(-pair, 0)
            if abs(spaces - marks) >= OFFSET_LIMIT:
                offset = 1
                self.unpaired, self.leak = [0, 0], 0
            else:
                self.leak = (self.leak + 1) % UNPAIRED_LEAK_WORDS
                toward_zero = lambda v: v - (v > 0) + (v < 0) if self.leak == 0 else v
                limit = lambda v: max(-UNPAIRED_MAX, min(UNPAIRED_MAX, v))
                self.unpaired = [limit(toward_zero(marks)), limit(toward_zero(spaces))]

        self.prev_ok = not blank
        self.prev_bit = bits[3]

        return dict(
            hold_req=word['hold_req'], error_sum=sum(errors), transitions=len(errors),
            short=short, long=long, slow=slow, fast=fast, offset=offset,
            big=sum(abs(e) > level for e in errors),
            bad=sum(abs(e) > cfg['phase_lock_level'] for e in errors),
            sync=word['sync'], lost=word['lost'], restart=word['restart'])

    # Filter and state machine stage
    def update(self, m, cfg):
        s = self.state
        held = s in (HOLD, HE) or m['hold_req']
        acquiring = s in (FA, PA)
        tracking = lambda state: state == TR or (state in (HOLD, HE) and self.stored == TR)
        was_tracking = tracking(s)
        integ_before = self.integ
        fd2_apply = self.stages[2] is not None and acquiring and not held

        # stage 2 launch and snapshot
        sync = m['sync']
        launch = None
        if sync is not None:
            diff = signed(self.sum - self.snap, 40)
            error = sync['distance'] - cfg['frame_len']
            if (acquiring and not held and self.primed and not sync['first']
                    and abs(error) <= cfg['fd2_range']):
                launch = (clamp(diff >> 12, 24), error)
            self.snap = self.sum
            self.primed = True
        self.sum = (self.sum + integ_before) % (1 << 40)

        # loop filter and stage 1
        kick = 0
        if s in (FA, PA, TR) and m['hold_req']:
            self.integ = self.copy[DEFECT_DETECT_WORDS - 1]
        elif not held:
            kp, ki = (cfg['kp_track'], cfg['ki_track']) if s == TR else (cfg['kp_acq'], cfg['ki_acq'])
            e = m['error_sum']
            kick = clamp(e << kp, 22)
            d_i = clamp(e << ki, 22)
            d_f = 0
            evidence = m['short'] + m['slow'] - m['long'] - m['fast']
            fd1_end = s == FA and self.fd1_count + 1 >= cfg['fd1_window']
            if fd1_end:
                d_f = clamp((self.fd1_acc + evidence) << cfg['fd1_shift'], 22)
            if fd2_apply:
                target = self.stages[2]
                self.integ = clamp(integ_before + ((target - integ_before) >> cfg['fd2_shift']), 21)
            else:
                self.integ = clamp(integ_before + d_i + d_f, 21)

        # stage 2 pipeline
        third = None
        if self.stages[1] is not None:
            pa, pc = self.stages[1]
            third = clamp((pa >> 11) - (pc >> 1), 21)
        second = None
        if self.stages[0] is not None:
            ds, de = self.stages[0]
            second = (ds * cfg['frame_recip'], de * cfg['frame_recip'])
        self.stages = [launch, second, third]

        # state machine
        nxt = s
        acquired = lost = expired = 0
        quiet, lock, loss, window = self.quiet, self.lock, self.loss, self.window
        lock_balance, slip_balance = self.lock_balance, self.slip_balance
        settle = self.settle
        fails = self.fails
        if s == HOLD:
            if not m['hold_req']:
                nxt = self.stored
            else:
                if self.hold_bits + 4 >= cfg['hold_limit']:
                    nxt = HE
                    expired = 1
                self.hold_bits = min(self.hold_bits + 4, (1 << 17) - 1)
        elif s == HE:
            if not m['hold_req']:
                nxt = PA if self.stored == TR else self.stored
        elif m['hold_req']:
            nxt = HOLD
            self.stored = s
            self.hold_bits = 4
        elif s == FA:
            quiet = min(quiet + 1, 255) if (m['short'] + m['long'] + m['slow'] + m['fast']) == 0 else 0
            if fd2_apply or quiet >= cfg['freq_lock_words']:
                nxt = PA
        elif s == PA:
            loss = min(loss + m['short'] + m['long'], 255)
            window = min(window + 1, 255)
            lock = min(lock + 1, 255)
            lock_balance += 2 * m['bad'] - m['transitions']
            slip_balance += m['slow'] - m['fast']
            if loss > cfg['loss_viol_limit']:
                nxt = FA
            elif fd2_apply:
                lock = lock_balance = slip_balance = 0
            elif lock >= cfg['phase_lock_words']:
                if lock_balance <= -LOCK_MARGIN and abs(slip_balance) <= LOCK_SLIP_LIMIT:
                    nxt = TR
                    acquired = 1
                elif fails + 1 >= PHASE_ACQ_TRIES:
                    nxt = FA
                else:
                    lock = lock_balance = slip_balance = 0
                    fails += 1
        else:
            settled = settle >= TRACK_SETTLE_WORDS
            settle = min(settle + 1, TRACK_SETTLE_WORDS)
            if m['lost'] and settled:
                nxt = FA
                lost = 1

        # a committed loss of lock, which in a hold only changes where the hold returns
        if m['loss_commit']:
            assert was_tracking, "loss verdict committed outside tracking"
            lost = 1
            if nxt in (HOLD, HE):
                self.stored = FA
            else:
                nxt = FA

        # no-progress timer, restarted by the first accepted distance only, and the restart
        # from the nominal period
        counting = not held and s in (FA, PA)
        first = counting and launch is not None and not self.measured
        timeout = (counting and not first and nxt != TR
                   and self.acq_bits + 4 >= cfg['acq_timeout'])
        reacquire = m['restart'] or m['timeout_commit']
        if reacquire or nxt == TR or s == TR:
            self.acq_bits = 0
            self.measured = False
        elif first:
            self.acq_bits = 0
            self.measured = True
        elif counting:
            self.acq_bits = min(self.acq_bits + 4, (1 << 17) - 1)
        if reacquire:
            self.stored = FA
            acquired = 0
            if not m['hold_req']:
                nxt = FA
                self.hold_bits = 0
            self.integ = kick = 0
            self.stages = [None, None, None]
            self.primed = False
            self.copy = [0] * DEFECT_DETECT_WORDS

        fd1_clear = (held or reacquire or nxt != s or s != FA
                     or (s == FA and self.fd1_count + 1 >= cfg['fd1_window']))
        if fd1_clear:
            self.fd1_acc = self.fd1_count = 0
        else:
            self.fd1_acc += m['short'] + m['slow'] - m['long'] - m['fast']
            self.fd1_count += 1

        if held or reacquire or nxt != s:
            quiet = lock = loss = window = 0
            lock_balance = slip_balance = settle = fails = 0
        elif window >= cfg['loss_window']:
            window = loss = 0
        self.quiet, self.lock, self.loss, self.window = quiet, lock, loss, window
        self.lock_balance, self.slip_balance = lock_balance, slip_balance
        self.settle = settle
        self.fails = fails
        self.state = nxt

        self.copy = [self.integ] + self.copy[:-1]
        flush = tracking(nxt) != was_tracking or first or reacquire
        counted = s == TR and not held
        queued = dict(counted=int(counted), violations=m['short'] + m['long'], big=m['big'],
                      transitions=m['transitions'], timeout=int(timeout),
                      arrival=self.clock_count - 2)
        return (kick, acquired, lost, expired, int(m['timeout_commit']), int(lost or reacquire),
                queued, flush)

    def queue(self, c, entry, flush, take):
        """One clock of the verdict queue: the word leaving the line meets its defect mark,
        an unmarked TRACK word adds to the loss window, and a commit waits for the next
        processed word."""
        leaving = self.line_stages[-1]
        loss_commit = timeout_commit = False
        if leaving is not None:
            assert c['mark_valid'] and c['mark_index'] == leaving['index'], \
                "a word leaves the verdict line without its own defect mark"
            mark = c['mark_defect']
            if leaving['counted'] and not mark:
                words = self.window_words + 1
                violations = self.window_violations + leaving['violations']
                balance = self.window_balance + 2 * leaving['big'] - leaving['transitions']
                full = words >= self.work['loss_window']
                loss = violations > self.work['loss_viol_limit'] or (full and balance > 0)
                if loss or full:
                    words = violations = balance = 0
                self.window_words, self.window_violations = words, violations
                self.window_balance = balance
                loss_commit = loss and not flush
                if loss_commit:
                    self.verdicts.append(leaving['arrival'])
            timeout_commit = bool(leaving['timeout']) and not mark and not flush
        if flush:
            self.window_words = self.window_violations = self.window_balance = 0
            self.loss_pending = self.timeout_pending = False
            self.slots = [None] * VERDICT_WORDS
            self.line_stages = [None] * VERDICT_CLOCKS
            return
        self.loss_pending = loss_commit or (self.loss_pending and not take)
        self.timeout_pending = timeout_commit or (self.timeout_pending and not take)
        if entry is not None:
            self.line_stages = [self.slots[-1]] + self.line_stages[:-1]
            self.slots = [entry] + self.slots[:-1]
        else:
            self.line_stages = [None] + self.line_stages[:-1]

    def kinds(self, c, entry):
        """One clock of the kind line: the kind leaving in this clock belongs to the word at
        the framer input, and the word stepped in this clock enters with its new state."""
        leaving = self.kind_stages[-1]
        if leaving is not None:
            assert c['mark_valid'] and c['mark_index'] == leaving['index'], \
                "a kind leaves without its own word at the framer input"
        if entry is not None:
            self.kind_stages = [self.kind_slots[-1]] + self.kind_stages[:-1]
            self.kind_slots = [entry] + self.kind_slots[:-1]
        else:
            self.kind_stages = [None] + self.kind_stages[:-1]

    def clock(self, c, active, pending):
        """Apply the inputs of one clock; returns the outputs seen in that clock."""
        self.clock_count += 1
        seen = dict(self.out)
        if c['soft']:
            self.reset()
            return seen

        out = dict(strobe=0, freq=self.integ, kick=0, state=self.state, acquired=0, lost=0, expired=0,
                   phase_valid=0, phase=0, acq_restart=0, residual_lost=0, residual_offset=0,
                   kind_valid=0, kind=0)
        stepped = self.seen
        held_word = self.meas is not None and self.meas['hold_req']
        entry = None
        if self.seen is not None:
            entry = dict(index=self.seen, counted=0, violations=0, big=0, transitions=0,
                         timeout=0, arrival=None)
        flush = bool(c['switch_now'])
        take = self.meas is not None
        if self.meas is not None:
            m = dict(self.meas, loss_commit=self.loss_pending, timeout_commit=self.timeout_pending)
            kick, acquired, lost, expired, timeout, flagged, queued, word_flush = \
                self.update(m, self.work)
            out.update(strobe=1, kick=kick, acquired=acquired, lost=lost, expired=expired,
                       acq_restart=timeout, residual_lost=flagged,
                       residual_offset=self.meas['offset'])
            entry.update(queued)
            flush = flush or word_flush
            if queued['timeout']:
                self.verdicts.append(self.clock_count - 2)

            # A held or tagged word measures no transition, so one transition means neither
            if self.meas['transitions'] == 1:
                out.update(phase_valid=1, phase=self.meas['error_sum'])
        self.queue(c, entry, flush, take)
        self.seen = c['index'] if c['valid'] else None
        if c['switch_now']:
            self.restart()

        # The kind of a word is the state after its step, a restart in the same clock included
        kind_entry = None
        if stepped is not None:
            kind_entry = dict(index=stepped, kind=self.state)
            assert not held_word or c['switch_now'] or self.state in (HOLD, HE), \
                "a word with a freeze request is not a holding word"
        self.kinds(c, kind_entry)
        leaving = self.kind_stages[-1]
        if leaving is not None:
            out.update(kind_valid=1, kind=leaving['kind'])

        ignore = c['load_active'] or c['switch_now']
        word = c['valid'] and not ignore
        self.meas = None
        if word:
            cfg = pending if c['tag'] else self.work
            sync = c['sync'] if c['sync'] is not None else self.pending_sync
            lost = c['lost'] or self.pending_lost
            restart = c['restart'] or self.pending_restart
            held = self.state in (HOLD, HE) or c['hold_req']
            w = dict(c, sync=sync, lost=lost, restart=restart)
            self.meas = self.measure(w, cfg, held)
            self.pending_sync, self.pending_lost, self.pending_restart = None, False, False
        elif not c['switch_now']:
            if c['sync'] is not None:
                self.pending_sync = c['sync']
            if c['lost']:
                self.pending_lost = True
            if c['restart']:
                self.pending_restart = True

        if c['load_active']:
            self.work = dict(active)
        elif c['switch_now'] or (word and c['tag']):
            self.work = dict(pending)

        out.update(freq=self.integ, state=self.state)
        self.out = out
        return seen


# Stimulus
def idle(**kw):
    c = dict(soft=0, load_active=0, switch_now=0, hold_req=0, sync=None, lost=0, restart=0, valid=0,
             tag=0, raw=[0] * 4, bits=[0] * 4, sample=[0] * 4, mid=[0] * 4, defect=0, index=0,
             mark_valid=0, mark_index=0, mark_defect=0)
    c.update(kw)
    return c


class Stream:
    """Decision words from a run-length-limited bit stream with chosen crossing errors."""

    def __init__(self, rng, run_min=3, run_max=8):
        self.rng = rng
        self.run_min, self.run_max = run_min, run_max
        self.bit = 0
        self.left = rng.randint(run_min, run_max)
        self.last = 0

    def word(self, error=8, spread=4, violation=False, late_fall=False, **kw):
        """late_fall moves every falling edge of the raw bits one bit later, as a slicing
        level below the signal does: marks grow by one bit and spaces shrink by one."""
        bits = []
        for _ in range(4):
            if self.left == 0:
                self.bit ^= 1
                self.left = self.rng.randint(self.run_min, self.run_max)
            bits.append(self.bit)
            self.left -= 1
        raw = list(bits)
        if violation:
            raw[self.rng.randrange(4)] ^= 1
        if late_fall:
            raw = [1 if bits[lane] == 0 and (bits[lane - 1] if lane else self.last) else raw[lane]
                   for lane in range(4)]
        self.last = bits[3]
        # crossing values are signed so that a rising edge sees +error
        sample = [self.rng.randint(error - spread, error + spread) * (1 if b else -1) for b in bits]
        mid = [self.rng.randint(error - spread, error + spread) * (1 if b else -1) for b in bits]
        return idle(valid=1, raw=raw, bits=bits, sample=sample, mid=mid, **kw)

    def edge(self, error, **kw):
        """A word with one transition, into lane 2, whose phase error is exactly error."""
        old = self.bit
        new = old ^ 1
        bits = [old, old, new, new]
        sample = [8 if b else -8 for b in bits]
        sample[2] = error if new else -error
        mid = list(sample)
        self.bit = new
        self.left = self.rng.randint(max(self.run_min - 2, 1), self.run_max - 2)
        return idle(valid=1, raw=list(bits), bits=bits, sample=sample, mid=mid, **kw)


def base_words(**over):
    """Register words of a small, fast-moving configuration for directed tests."""
    # Lock windows of 8 words, because runs of 3 bits or more give at most 7 transitions in
    # 5 words and LOCK_MARGIN asks for 8 more good transitions than poor ones
    f = dict(target=1, kp_acq=6, ki_acq=4, kp_track=5, ki_track=2, run_min=3, run_max=11,
             fd1_shift=10, fd1_window=4, fd2_range=40, fd2_shift=0, freq_lock_words=6,
             phase_lock_level=40, phase_lock_words=8, hold_limit=40, frame_recip=17368,
             loss_viol_limit=3, loss_window=16, loss_phase_level=90, acq_timeout=ACQ_TIMEOUT_MIN,
             frame_len=1932)
    f.update(over)
    return {
        MW_DETECT_CTRL: f['target'],
        MW_TL_GAIN: f['kp_acq'] | f['ki_acq'] << 8 | f['kp_track'] << 16 | f['ki_track'] << 24,
        MW_TL_FD1: f['run_min'] | f['run_max'] << 8 | f['fd1_shift'] << 16 | f['fd1_window'] << 24,
        MW_TL_FD2: f['fd2_range'] | f['fd2_shift'] << 24,
        MW_TL_LOCK: f['freq_lock_words'] | f['phase_lock_level'] << 8 | f['phase_lock_words'] << 16,
        MW_TL_HOLD: f['hold_limit'] | f['frame_recip'] << 16,
        MW_TL_LOSS: f['loss_viol_limit'] | f['loss_window'] << 8 | f['loss_phase_level'] << 16,
        MW_TL_ACQ: f['acq_timeout'],
        MW_FRAME_LEN: f['frame_len'],
    }


class Script:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.lines = []          # ('C', entry, word, value) or ('K', clock dict)
        self.stream = Stream(self.rng)
        self.notes = {}
        self.tracked = []        # clocks that end a to_track(), which TRACK must meet

    def note(self, name):
        """Remember the clock of the next line under a name, for the case's check."""
        self.notes[name] = sum(line[0] == 'K' for line in self.lines)

    def config(self, entry, words):
        for word, value in sorted(words.items()):
            self.lines.append(('C', entry, word, value))

    def add(self, c):
        self.lines.append(('K', c))

    def idle(self, n=1, **kw):
        for _ in range(n):
            self.add(idle(**kw))

    def words(self, n, gap=0, **kw):
        for _ in range(n):
            self.add(self.stream.word(**kw))
            for _ in range(gap if gap >= 0 else self.rng.randint(0, -gap)):
                self.add(idle(hold_req=kw.get('hold_req', 0)))

    def dense(self, n, **kw):
        """Words on runs of run_min bits, which carry enough transitions for a lock window of
        phase_lock_words words to pass LOCK_MARGIN."""
        stream = self.stream
        longest = stream.run_max
        stream.run_max = stream.run_min
        stream.left = min(stream.left, stream.run_max)
        self.words(n, **kw)
        stream.run_max = longest

    def start(self, active, pending=None):
        self.config(0, active)
        self.config(1, pending or active)
        self.idle(2)
        self.add(idle(load_active=1))
        self.idle(1)


def to_track(s):
    s.dense(12)                       # quiet words end FREQ_ACQ
    s.dense(10, error=6, spread=3)    # good words end PHASE_ACQ
    s.tracked.append(sum(line[0] == 'K' for line in s.lines))


def case_hold(s):
    s.start(base_words())
    to_track(s)
    s.words(6, hold_req=1)
    s.words(10)
    s.words(8, hold_req=1, gap=-2)
    s.words(20, gap=-3)


def case_hold_limit(s):
    s.start(base_words(hold_limit=24))
    to_track(s)
    s.words(12, hold_req=1)
    s.words(6, hold_req=1, gap=-3)
    s.dense(20)
    s.start(base_words(hold_limit=0))
    s.words(3, hold_req=1)
    s.words(4)


def case_acq_hold(s):
    s.start(base_words(phase_lock_words=12))
    s.words(3)
    s.words(3, hold_req=1)            # from FREQ_ACQ
    s.words(4, violation=True)
    s.words(12)
    s.dense(4, error=6, spread=3)
    s.words(3, hold_req=1)            # from PHASE_ACQ
    s.dense(12, error=6, spread=3)
    s.words(30, hold_req=1)           # expires, then PHASE_ACQ
    s.dense(20, error=6, spread=3)


def case_loss(s):
    s.start(base_words())
    to_track(s)
    s.words(10, violation=True)       # violations lose lock
    s.words(12)                       # wait out the verdict latency
    to_track(s)
    s.words(20, error=140, spread=10)  # large phase errors lose lock
    s.words(12)                       # wait out the verdict latency
    to_track(s)
    s.words(5)
    s.add(idle(lost=1))               # too soon after TRACK entry, ignored
    s.words(20)
    s.add(idle(lost=1))               # a frame loss in TRACK loses lock
    s.words(12)
    s.add(idle(lost=1))               # ignored outside TRACK
    s.words(10)


def case_offset(s):
    s.start(base_words(loss_viol_limit=3, loss_window=16))
    s.stream = Stream(s.rng, 3, 4)
    to_track(s)
    s.words(80, late_fall=True)       # short spaces alone: offset flags, TRACK kept
    s.words(10)
    s.words(6, violation=True)        # short marks and spaces together lose lock
    to_track(s)
    s.words(30, late_fall=True, hold_req=0)
    s.words(3, hold_req=1, late_fall=True)  # held words clear the unpaired counts
    s.words(30, late_fall=True)


def case_lock(s):
    s.start(base_words(phase_lock_level=40, phase_lock_words=16, loss_window=16,
                       loss_viol_limit=8))
    s.words(6)                        # quiet words end FREQ_ACQ
    edges = lambda errors: [s.add(s.stream.edge(e)) for e in errors]
    edges([50] * 9 + [10] * 7)        # one bad transition too many
    s.note('margin')
    edges([50] * 5 + [10] * 11)       # a balance of -6 falls short of the margin
    s.note('pass')
    edges([50] * 4 + [10] * 12)       # -8 passes
    edges([8] * 16)
    edges([95] * 8 + [6] * 8)         # loss window at the limit
    edges([95] * 9 + [6] * 7)         # one big error too many loses lock
    s.words(6)
    edges([100, 100, -100, -100, 5, 5, 100, 5, -100] + [5] * 7)  # three slow slips fail
    edges([100, 100, -100, -100] + [5] * 12)  # two are allowed
    edges([-100, -100, 100, 100] + [5] * 12)
    s.words(30)


def case_retry(s):
    s.start(base_words(phase_lock_words=8, freq_lock_words=6))
    sync = lambda distance, first=0: dict(distance=distance, first=first)
    s.add(s.stream.word(sync=sync(0, 1)))
    s.words(6)                                  # quiet words end FREQ_ACQ
    s.words(32, error=70, spread=5)             # four failed windows, back to FREQ_ACQ
    s.note('second')
    s.words(6)
    s.words(24, error=70, spread=5)             # three failed windows
    s.dense(8, error=6, spread=3)               # the fourth window locks
    s.note('locked')
    s.words(30)
    s.words(14, violation=True)                 # loss of lock
    s.words(12)                                 # wait out the verdict latency
    s.words(6)
    s.words(16, error=70, spread=5)             # two failed windows
    s.words(2, hold_req=1)                      # HOLD clears the count
    s.words(30, error=70, spread=5)
    s.add(s.stream.word(error=70, spread=5, sync=sync(1932 + 12)))
    s.words(1, error=70, spread=5)              # fourth failure since HOLD, back to FREQ_ACQ
    s.words(1, error=6, spread=3)               # stage 2 launched in PHASE_ACQ ends FREQ_ACQ
    s.words(24, error=70, spread=5)             # three failed windows
    s.words(9, error=70, spread=5, violation=True)  # violations, back to FREQ_ACQ
    s.note('again')
    s.words(4)
    s.words(24, error=70, spread=5)             # the count starts again
    s.dense(8, error=6, spread=3)
    s.note('end')
    s.words(12)


def case_lock_fd2(s):
    # A stage-2 result applied in the last words of a lock window that would pass restarts
    # the window, and one applied in the fourth window keeps the three failures before it
    s.start(base_words(phase_lock_words=8, freq_lock_words=6))
    sync = lambda distance, first=0: dict(distance=distance, first=first)
    s.add(s.stream.word(sync=sync(0, 1)))
    s.words(6)                                  # quiet words end FREQ_ACQ
    s.note('window')
    s.dense(2, error=6, spread=3)
    s.note('launch')
    s.add(s.stream.word(error=6, spread=3, sync=sync(1932 + 12)))
    s.dense(12, error=6, spread=3)              # applied on the sixth word, locks 8 later
    s.note('locked')
    s.words(30)

    s.add(s.stream.word(restart=1))
    s.add(s.stream.word(sync=sync(0, 1)))
    s.words(6)
    s.words(26, error=70, spread=5)             # three failed windows
    s.note('late_launch')
    s.add(s.stream.word(error=70, spread=5, sync=sync(1932 - 12)))
    s.words(13, error=70, spread=5)             # the restarted window is the fourth failure
    s.note('retry')
    s.words(12)


def case_slip(s):
    s.start(base_words(fd1_window=2, freq_lock_words=40, loss_phase_level=90))
    s.words(3)
    edges = lambda errors: [s.add(s.stream.edge(e)) for e in errors]
    # Edges alternate in direction, so a slip compares every second edge
    edges([100, 5, -90, 5, -100, 5, 90, 5])   # at the slip level, no slip
    edges([100, 5, -91, 5, -100, 5, 91, 5])   # just past it, one slip each way
    edges([91, 91, -91, -91, 90, 5, -91, 5])  # one slow slip in each direction
    edges([100, -100, 100, -100, 100, -100])  # neighbours alternate, as short marks give
    s.words(6)


def case_fd2(s):
    s.start(base_words(fd2_shift=0, freq_lock_words=255, phase_lock_level=0))
    s.words(4)
    sync = lambda distance, first=0: dict(distance=distance, first=first)
    s.add(idle(sync=sync(0, 1)))
    s.words(483, gap=-1)
    s.add(s.stream.word(sync=sync(1894)))           # corrected
    s.words(483)
    s.add(s.stream.word(sync=sync(1932 + 41)))      # outside the range, discarded
    s.words(483)
    s.add(s.stream.word(sync=sync(1950)))           # corrected again
    s.words(6)
    s.start(base_words(fd2_shift=2, freq_lock_words=255, phase_lock_level=0))
    s.add(s.stream.word(sync=sync(0, 1)))
    s.words(200, gap=-1)
    s.add(idle(sync=sync(1920)))
    s.words(10)

    # CD frames are short enough for a correction while still in FREQ_ACQ, which ends it
    s.add(idle(soft=1))
    s.start(base_words(fd2_shift=0, freq_lock_words=255, phase_lock_level=0, frame_len=588,
                       frame_recip=57065, fd2_range=24))
    s.add(s.stream.word(sync=sync(0, 1)))
    s.words(146)
    s.add(s.stream.word(sync=sync(575)))
    s.words(10)


def case_switch(s):
    s.start(base_words(), base_words(kp_track=8, hold_limit=12, target=0))
    to_track(s)
    s.add(idle(switch_now=1))
    s.words(8)
    to_track(s)
    s.add(s.stream.word(switch_now=1))
    s.words(4)
    s.words(3, tag=1)
    s.words(10)
    s.add(s.stream.word(soft=1))
    s.idle(2, soft=1)
    s.start(base_words())
    s.words(12)



def case_phase(s):
    word = lambda bits, sample=(0,) * 4, mid=(0,) * 4, **kw: idle(
        valid=1, raw=list(bits), bits=list(bits), sample=list(sample), mid=list(mid), **kw)
    s.start(base_words(freq_lock_words=255), base_words(freq_lock_words=255, target=0))

    # PR(a,b,b,a), one transition into each lane, lane 0 across a bubble
    s.add(word([1, 1, 1, 1]))
    s.add(word([0, 0, 1, 1], (-20, 7, 12, 30)))        # two transitions, none exported
    s.add(word([1, 1, 1, 0], (0, 0, 0, -512)))
    s.idle(2)
    s.add(word([1, 1, 1, 1], (-300, 0, 0, 0)))
    s.add(word([1, 0, 0, 0], (0, 511, 0, 0)))
    s.add(word([0, 0, 1, 1], (0, 0, -512, 0)))
    s.add(word([1, 0, 1, 0], (9, 9, 9, 9)))             # four transitions

    # held words, the word leaving HOLD, then a tagged word
    s.add(word([1, 1, 0, 0], (0, 0, 33, 0), hold_req=1))
    s.add(word([0, 1, 1, 1], (0, -44, 0, 0), hold_req=1))
    s.add(word([1, 1, 1, 0], (0, 0, 0, 21)))
    s.add(word([0, 0, 0, 1], (0, 0, 0, -17)))
    s.add(word([1, 1, 0, 0], (0, 0, 5, 0), tag=1))

    # PR(a,b,a) from the tagged word on, lane 0 from the previous midpoint
    s.add(word([1, 1, 1, 1], mid=(0, 0, 0, 37)))
    s.add(word([0, 0, 0, 0], mid=(0, 0, 0, -6)))
    s.add(word([1, 1, 1, 1], mid=(0, 0, 0, 0)))
    s.add(word([1, 0, 0, 0], mid=(-19, 0, 0, 0)))

    # a soft reset with two words in flight, then words in load and switch clocks
    s.add(word([0, 1, 1, 1], mid=(25, 0, 0, 0)))
    s.add(word([1, 1, 0, 0], mid=(0, -26, 0, 0)))
    s.add(word([0, 0, 1, 1], mid=(0, 27, 0, 0), soft=1))
    s.idle(1)
    s.add(word([1, 1, 0, 0], (0, 0, -28, 0), load_active=1))
    s.add(word([0, 0, 0, 0]))
    s.add(word([0, 0, 1, 1], (0, 0, 29, 0)))
    s.add(word([1, 1, 1, 0], (0, 0, 0, -30), switch_now=1))
    s.add(word([0, 1, 1, 1], mid=(31, 0, 0, 0)))
    s.add(word([1, 1, 0, 0], mid=(0, -32, 0, 0)))
    s.add(word([0, 0, 1, 1], mid=(0, 33, 0, 0)))
    s.idle(4)

def case_acq_restart(s):
    s.start(base_words(freq_lock_words=255, acq_timeout=64))
    s.words(32)                       # the verdict of the 16th word restarts acquisition
    s.words(6, hold_req=1)            # HOLD pauses the timer
    s.words(30)                       # and the verdict of the 12th word after it restarts again

    # Restart requests
    s.start(base_words())
    to_track(s)
    s.add(s.stream.word(restart=1))   # in TRACK
    to_track(s)
    s.add(idle(restart=1))            # waits for the next word
    s.idle(2)
    s.words(3)
    to_track(s)
    s.words(2, hold_req=1)
    s.add(s.stream.word(hold_req=1, restart=1))   # a held word stays in HOLD
    s.words(2, hold_req=1)
    s.words(8)                        # and HOLD returns to FREQ_ACQ
    to_track(s)
    s.words(2, hold_req=1)
    s.add(s.stream.word(restart=1))   # on the word that leaves HOLD
    s.words(4)
    s.add(idle(restart=1))
    s.add(idle(switch_now=1))         # a command switch drops a pending request
    s.words(6)


def case_loss_defect(s):
    s.start(base_words(loss_viol_limit=3, loss_window=16))
    to_track(s)
    s.words(24)

    # Violations that a dropout makes before its flag rises: the pre-guard marks their words,
    # so the verdict is dropped and the loop coasts through the hold back to TRACK
    s.note('dropout')
    s.words(4, violation=True, defect=1)
    s.words(6, violation=True, defect=1, hold_req=1)
    s.words(4, defect=1, hold_req=1)
    s.words(40)
    s.note('dropout_end')

    # The same violations with no defect lose lock a fixed latency after the verdict
    s.note('clean')
    s.words(6, violation=True)
    s.words(30)
    s.note('clean_end')

    # A clean window's verdict committed in a hold that starts after the window and its
    # pre-guard: the hold returns to FREQ_ACQ
    to_track(s)
    s.words(24)
    s.note('hold')
    s.words(6, violation=True)
    s.words(2)
    s.words(24, defect=1, hold_req=1)
    s.words(12)
    s.note('hold_end')


def case_acq_defect(s):
    # The timer expires inside a defect's marks: every verdict is dropped, and the first
    # clean expiring word restarts acquisition
    s.start(base_words(freq_lock_words=255, acq_timeout=64))
    s.words(12)
    s.note('marked')
    s.words(20, defect=1)
    s.note('clean')
    s.words(30)


def case_acq_slow(s):
    # Stage 2 accepts a distance every 40 words while phase acquisition keeps failing. The
    # first distance restarts the 50-word timer and the later ones do not, so the loop is
    # restarted about 50 words after it.
    s.start(base_words(freq_lock_words=255, acq_timeout=200, frame_len=160, fd2_range=8))
    sync = lambda distance, first=0: dict(distance=distance, first=first)
    s.add(s.stream.word(sync=sync(0, 1)))
    for k in range(6):
        s.note(f'sync{k}')
        s.words(39, error=70, spread=5)
        s.add(s.stream.word(error=70, spread=5, sync=sync(159 + k % 3)))
    s.words(20, error=6, spread=3)


def case_acq_expired(s):
    s.start(base_words(hold_limit=24, freq_lock_words=255))
    s.words(3)
    s.words(10, hold_req=1)           # the hold expires in FREQ_ACQ
    s.words(6)                        # and returns to FREQ_ACQ
    s.start(base_words(hold_limit=24, phase_lock_words=12))
    s.words(8)
    s.words(3, error=70, spread=5)
    s.words(10, hold_req=1)           # expires in PHASE_ACQ
    s.words(3, error=70, spread=5)    # back to PHASE_ACQ
    s.dense(20, error=6, spread=3)
    s.words(10, hold_req=1)           # expires in TRACK
    s.words(3)                        # PHASE_ACQ


def case_random(s, count=20000):
    # Short runs and a lock level above most of the drawn errors, so that lock windows still
    # pass LOCK_MARGIN often enough for the loop to track, lose lock and time out
    rng = s.rng
    active = base_words(loss_viol_limit=6, freq_lock_words=10, phase_lock_level=120)
    s.start(active, base_words(kp_acq=9, ki_acq=6, hold_limit=16, target=0, fd2_shift=1,
                               acq_timeout=96, phase_lock_level=120))
    s.stream = Stream(rng, 2, 5)
    hold = 0
    last_sync = -100
    for clock in range(count):
        r = rng.random()
        if r < 0.02:
            hold ^= 1
        kw = {}
        if rng.random() < 0.01:
            sync = dict(distance=rng.randint(1900, 1960), first=int(rng.random() < 0.1))
            # the framer reports at most one sync per frame, so two never wait together
            if clock - last_sync >= 16:
                kw['sync'] = sync
                last_sync = clock
        if rng.random() < 0.005:
            kw['lost'] = 1
        if rng.random() < 0.001:
            kw['restart'] = 1
        special = rng.random()
        if special < 0.002:
            kw['switch_now'] = 1
        elif special < 0.003:
            # the registers load the active entry in the clock after a soft reset
            s.add(idle(soft=1, hold_req=hold))
            kw['load_active'] = 1
        elif special < 0.004:
            kw['load_active'] = 1
        if rng.random() < 0.75:
            c = s.stream.word(error=rng.choice([5, 20, 60, 110]), spread=rng.choice([3, 30, 100]),
                              violation=rng.random() < 0.05, hold_req=hold,
                              tag=int(rng.random() < 0.01),
                              defect=int(hold or rng.random() < 0.03), **kw)
        else:
            c = idle(hold_req=hold, **kw)
        s.add(c)


CASES = dict(hold=case_hold, hold_limit=case_hold_limit, acq_hold=case_acq_hold, loss=case_loss,
             loss_defect=case_loss_defect, acq_defect=case_acq_defect,
             lock=case_lock, lock_fd2=case_lock_fd2, retry=case_retry, slip=case_slip, fd2=case_fd2, switch=case_switch, phase=case_phase,
             acq_restart=case_acq_restart, acq_slow=case_acq_slow, acq_expired=case_acq_expired,
             offset=case_offset, random=case_random)


# What a case must show, checked on its expected outputs: (state, acq_restart, lost flag,
# offset flag)
# A verdict of a word that arrives in clock t acts with the word of clock t + 17 when a
# word arrives every clock, and that word's pulses show 2 clocks later
VERDICT_TO_PULSE = VERDICT_WORDS + MARK_DELAY + 2


def between(notes, start, end):
    return range(notes[start], notes[end])


def shows_loss_after_defect(rows, notes, verdicts):
    lost = [k for k, row in enumerate(rows) if row[3]]
    dropout = between(notes, 'dropout', 'dropout_end')
    assert not [k for k in lost if k in dropout], "the dropout was taken for a loss of lock"
    assert any(rows[k][0] == HOLD for k in dropout) and rows[notes['dropout_end']][0] == TR
    clean = [k for k in lost if k in between(notes, 'clean', 'clean_end')]
    first = min(v for v in verdicts if v >= notes['clean'])
    assert clean == [first + VERDICT_TO_PULSE], (clean, first)
    held = [k for k in lost if k in between(notes, 'hold', 'hold_end')]
    first = min(v for v in verdicts if v >= notes['hold'])
    assert held == [first + VERDICT_TO_PULSE] and rows[held[0]][0] in (HOLD, HE), held
    exits = [rows[k + 1][0] for k in between(notes, 'hold', 'hold_end')
             if rows[k][0] in (HOLD, HE) and rows[k + 1][0] not in (HOLD, HE)]
    assert exits == [FA], exits


def shows_acq_after_defect(rows, notes, verdicts):
    restarts = [k for k, row in enumerate(rows) if row[1]]
    first_clean = min(v for v in verdicts if v >= notes['clean'])
    assert restarts == [first_clean + VERDICT_TO_PULSE], (restarts, first_clean)


def shows_restarts(rows):
    restarts = [k for k, row in enumerate(rows) if row[1]]
    assert len(restarts) == 2 and restarts[1] - restarts[0] > 16, restarts
    assert sum(row[2] for row in rows) == 2 + 4, "lost flags of two timer and four requested restarts"


def shows_slow_lock(rows, notes, verdicts):
    restarts = [k for k, row in enumerate(rows) if row[1]]
    first_distance = notes['sync1']
    assert restarts, "an acquisition that kept measuring frames was never restarted"
    assert restarts[0] - first_distance <= 50 + 40 + VERDICT_TO_PULSE, (restarts, first_distance)


def shows_lock_margin(rows, notes, verdicts):
    short = rows[notes['margin']:notes['pass'] + 4]
    assert not any(row[0] == TR for row in short), "a window inside the margin locked"
    assert any(row[0] == TR for row in rows[notes['pass'] + 4:notes['pass'] + 24]), "no lock at -8"


def shows_retries(rows, notes, verdicts):
    entries = [k for k in range(1, len(rows)) if rows[k][0] == TR and rows[k - 1][0] != TR]
    assert len(entries) == 2, entries
    assert notes['second'] < entries[0] <= notes['locked'] + 4, (entries, notes)
    assert notes['again'] < entries[1] <= notes['end'] + 4, (entries, notes)
    assert sum(row[3] for row in rows) == 1, "a failed lock window was taken for a loss of lock"


def shows_lock_restart(rows, notes, verdicts):
    entries = [k for k in range(1, len(rows)) if rows[k][0] == TR and rows[k - 1][0] != TR]
    apply = notes['launch'] + 3
    assert entries and entries[0] > apply + 8, (entries, apply)
    assert entries[0] <= notes['locked'], (entries, notes)
    returns = [k for k in range(1, len(rows)) if rows[k][0] == FA and rows[k - 1][0] == PA
               and k > notes['late_launch']]
    apply = notes['late_launch'] + 3
    assert returns and apply + 8 <= returns[0] <= apply + 12, (returns, apply)
    assert sum(row[3] for row in rows) == 0, "a failed lock window was taken for a loss of lock"


def shows_expired_returns(rows):
    exits = [rows[k + 1][0] for k in range(len(rows) - 1) if rows[k][0] == HE and rows[k + 1][0] != HE]
    assert exits == [FA, PA, PA], exits


def shows_offset_kept(rows):
    first_track = next(k for k, row in enumerate(rows) if row[0] == TR)
    losses = [k for k in range(1, len(rows)) if rows[k - 1][0] == TR and rows[k][0] != TR
              and rows[k][0] != HOLD]
    offsets = [k for k, row in enumerate(rows) if row[3]]
    assert len(offsets) >= 3, offsets
    assert losses and all(k > offsets[1] for k in losses[:1]), (losses, offsets)
    assert offsets[0] > first_track


CHECKS = dict(acq_restart=shows_restarts, acq_expired=shows_expired_returns,
              offset=shows_offset_kept)
NOTED_CHECKS = dict(loss_defect=shows_loss_after_defect, acq_defect=shows_acq_after_defect,
                    acq_slow=shows_slow_lock, lock=shows_lock_margin, retry=shows_retries,
                    lock_fd2=shows_lock_restart)


class ProjectModel:
    """Clock-by-clock adapter around the project model in dv/model/sw_model."""

    def __init__(self):
        self.unit = timing_loop.TimingLoop(None)
        self.controls = {}
        self.events = {}
        self.flags = {}
        self.cut = set()

    def clock(self, t, c, active_words, pending_words):
        unit = self.unit
        unit.set_pending(regs.decode([pending_words.get(w, 0) for w in range(64)]))
        if c['sync'] is not None:
            unit.sync(t, SyncEvent(valid=1, distance=c['sync']['distance'], first=c['sync']['first']))
        if c['lost']:
            unit.frame_lost(t)
        if c['restart']:
            unit.restart(t)
        if c['soft']:
            unit.soft_reset(t)
            self.cut.add(t + 1)
        if c['load_active']:
            unit.load(t, regs.decode([active_words.get(w, 0) for w in range(64)]))
        if c['switch_now']:
            unit.load(t, regs.decode([pending_words.get(w, 0) for w in range(64)]), restart=True)
        if c['mark_valid'] and not c['soft']:
            unit.defect_mark(t, c['mark_index'], c['mark_defect'])
        if c['valid'] and not c['soft']:
            word = DecisionWord(valid=1, sample=tuple(c['sample']), crossing=tuple(c['cross']),
                                raw=sum(b << i for i, b in enumerate(c['raw'])),
                                bits=sum(b << i for i, b in enumerate(c['bits'])),
                                tag=SwitchTag(active=c['tag']), index=c['index'])
            for when, ctrl in unit.push(t, word, c['hold_req']):
                self.controls[when] = ctrl
            residual = unit.residuals.get(c['index'])
            self.flags[t + timing_loop.LATENCY] = (residual.lost, residual.offset) if residual else (0, 0)
        for when, name, value in unit.take_events():
            self.events.setdefault(when, {})[name] = value

        # A soft reset drops the word still in the pipeline
        ctrl = self.controls.pop(t, None)
        events = self.events.pop(t, {})
        phase = unit.phase_error(t)
        flagged, offset = self.flags.pop(t, (0, 0))
        if t in self.cut:
            ctrl, events, phase, flagged, offset = None, {}, None, 0, 0
        return dict(strobe=1 if ctrl else 0, freq=unit.freq(t), kick=ctrl.kick if ctrl else 0,
                    state=unit.lock_state(t), acquired=events.get('lock_acquired', 0),
                    lost=events.get('lock_lost', 0), expired=events.get('hold_expired', 0),
                    phase_valid=int(phase is not None), phase=phase or 0,
                    acq_restart=events.get('acq_restart', 0), residual_lost=flagged,
                    residual_offset=offset)


class Crossings:
    """The crossing field that the threshold detector puts into each decision word: the
    sample on PR(a,b,b,a) and the mid-point before the bit on PR(a,b,a), lane 0 from lane 3
    of the previous valid word, on the target of the entry that the word belongs to."""

    def __init__(self):
        self.target = 0
        self.last_mid = 0

    def clock(self, c, active, pending):
        if c['load_active']:
            self.target = active['target']
        elif c['switch_now'] or (c['valid'] and c['tag']):
            self.target = pending['target']
        if self.target == 1:
            cross = list(c['sample'])
        else:
            cross = [self.last_mid] + list(c['mid'][:3])
        if c['valid']:
            self.last_mid = c['mid'][3]
        if c['soft']:
            self.target = self.last_mid = 0
        return cross


def schedule_marks(script):
    """Index every decision word and give each its defect mark where the top level does, 5
    clocks after decision word k + 12, both counted since the last soft reset."""
    clocks = [line[1] for line in script.lines if line[0] == 'K']
    index = 0
    words = []
    for t, c in enumerate(clocks):
        if c['soft']:
            words = []
            continue
        if not c['valid']:
            continue
        c['index'] = index
        index = (index + 4) & 0xFFFF
        words.append((t, c))
        if len(words) > VERDICT_WORDS:
            _, word = words[-1 - VERDICT_WORDS]
            when = t + MARK_DELAY
            if when < len(clocks) and not any(clocks[k]['soft'] for k in range(t, when + 1)):
                clocks[when].update(mark_valid=1, mark_index=word['index'],
                                    mark_defect=int(bool(word['defect'])))


def render(script):
    schedule_marks(script)
    model = TimingLoop()
    project = ProjectModel()
    crossings = Crossings()
    entries = [{}, {}]
    stim, expect = [], []
    disagreements = []
    for line in script.lines:
        if line[0] == 'C':
            _, entry, word, value = line
            entries[entry][word] = value
            stim.append(f"C {entry:x} {word:x} {value:08x}")
            continue
        c = line[1]
        c['cross'] = crossings.clock(c, fields(entries[0]), fields(entries[1]))
        sync = c['sync']
        local = model.clock(c, fields(entries[0]), fields(entries[1]))
        seen = project.clock(len(expect), c, entries[0], entries[1])
        shared = {name: local[name] for name in seen}
        if seen != shared and len(disagreements) < 5:
            disagreements.append((len(expect), seen, shared))
        lanes = lambda values: ' '.join(sample_hex(v) for v in values)
        mask = lambda values: sum(b << i for i, b in enumerate(values))
        stim.append(
            "K {:x} {:x} {:x} {:x} {:x} {:x} {:04x} {:x} {:x} {:x} {:x} {:x} {} {} {:x} {:04x} {:x} "
            "{:04x} {:x}".format(
                c['soft'], c['load_active'], c['switch_now'], c['hold_req'],
                int(sync is not None), sync['first'] if sync else 0, sync['distance'] if sync else 0,
                c['lost'], c['valid'], c['tag'], mask(c['raw']), mask(c['bits']),
                lanes(c['sample']), lanes(c['cross']), c['restart'], c['index'], c['mark_valid'],
                c['mark_index'], c['mark_defect']))
        # The project model has no kind line, so the kinds come from the local implementation
        expect.append("{:x} {:06x} {:x} {:06x} {:x} {:x} {:x} {:x} {:x} {:03x} {:x} {:x} {:x} "
                      "{:x} {:x}".format(
                          seen['strobe'], seen['freq'] & 0x1fffff, seen['strobe'],
                          seen['kick'] & 0x3fffff, seen['state'], seen['acquired'], seen['lost'],
                          seen['expired'], seen['phase_valid'], seen['phase'] & 0xfff,
                          seen['acq_restart'], seen['residual_lost'], seen['residual_offset'],
                          local['kind_valid'], local['kind']))
    return stim, expect, disagreements, model


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('case', choices=sorted(CASES))
    parser.add_argument('--out', required=True, type=Path)
    parser.add_argument('--seed', type=int, default=1)
    args = parser.parse_args()

    script = Script(args.seed)
    CASES[args.case](script)
    stim, expect, disagreements, model = render(script)
    for clock, seen, local in disagreements:
        print(f"clock {clock}: project model {seen}, local implementation {local}")
    write_vectors(args.out, stim, expect)
    states = [int(line.split()[4]) for line in expect]
    missed = [k for k in script.tracked if TR not in states[k - 8:k + 3]]
    assert not missed, f"to_track() ended outside TRACK at clocks {missed}"
    if args.case in CHECKS:
        rows = [(int(f[4], 16), int(f[10], 16), int(f[11], 16), int(f[12], 16))
                for f in (line.split() for line in expect)]
        CHECKS[args.case](rows)
    if args.case in NOTED_CHECKS:
        rows = [(int(f[4], 16), int(f[10], 16), int(f[11], 16), int(f[6], 16))
                for f in (line.split() for line in expect)]
        NOTED_CHECKS[args.case](rows, script.notes, model.verdicts)
    print(f"{args.case}: {len(expect)} clocks, states seen {sorted(set(states))}")
    if disagreements:
        sys.exit(f"{args.case}: the project model and the local implementation disagree")


if __name__ == '__main__':
    main()
