#!/usr/bin/env python3
"""Stimulus and expected files for the lock-quality check unit tests, from doc/units/lqc.rst."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / 'common'))
from unit_vectors import hex_field, write_vectors  # noqa: E402

FA, PA, TR, HOLD, HE = 0, 1, 2, 3, 4
LANES = 4
REINIT_LEAD_BITS = 128
ERROR_W = 11
PHASE_SUM_W = 15

SAMPLE_W = 10
SETTLE_WORDS = 512
THRESHOLD, VITERBI = 0, 1
ABA, ABBA = 0, 1

# Alignment the unit's default parameters expect, as on the unit page. The framer-input
# word arrives 12 words plus 3 clocks after its residual entered, and is stepped two words
# later.
RESIDUAL_WORDS, RESIDUAL_CLOCKS = 14, 3
ADEQ_ERROR_WORDS, ADEQ_ERROR_CLOCKS = 14, 2
BRANCH_ERROR_CLOCKS = 2
CHECK_WORDS = 2
DETECT_WORDS = RESIDUAL_WORDS - CHECK_WORDS
JUDGE_CLOCKS = 4
TL_CLOCKS = 2

MW_DETECT_CTRL, MW_LQC_CTRL, MW_LQC_LIMIT = 18, 52, 53
# Residual burst: the mean square of two words against msq_limit times the detector's scale,
# and the words a verdict waits for one
BURST_SCALE = {THRESHOLD: 128, VITERBI: 48}
REACH_WORDS = 3
BURST_WORDS_MAX = 4
BURST_COUNT_MAX = 7


def lqc_words(shift, settle, viol, mean, msq, phase, detector=VITERBI, target=ABBA):
    return {
        MW_DETECT_CTRL: (detector << 3) | target,
        MW_LQC_CTRL: shift | (settle << 8) | (viol << 16),
        MW_LQC_LIMIT: mean | (msq << 8) | (phase << 16),
    }


def decode(words):
    detect = words.get(MW_DETECT_CTRL, 0)
    ctrl = words.get(MW_LQC_CTRL, 0)
    limit = words.get(MW_LQC_LIMIT, 0)
    return dict(
        shift=min(5, max(3, ctrl & 7)),
        settle=max(1, (ctrl >> 8) & 0xF),
        viol=(ctrl >> 16) & 0xFF,
        mean=limit & 0xFF,
        msq=(limit >> 8) & 0xFF,
        phase=(limit >> 16) & 0xFF,
        detector=(detect >> 3) & 1,
        target=detect & 1,
    )


RESET_CFG = decode({})


def sd(a, b):
    diff = (a - b) & 0xFFFF
    return diff - 0x10000 if diff & 0x8000 else diff


class Check:
    """The check as the unit page states it, one call per stepped word in word order."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.work = dict(RESET_CFG)
        self.staged = dict(RESET_CFG)
        self.settle = 15
        self.hold = SETTLE_WORDS
        self.escalation = 'reinit'
        self.open = False
        self.outstanding = False
        self.reinit_index = 0
        self.prev_locked = False
        self.ok = 0
        self.last_bit = None
        self.pair = (0, 0)
        self.held = None

    def load(self, cfg):
        self.work = dict(cfg)
        self.settle = cfg['settle']
        self.hold = SETTLE_WORDS
        self.escalation = 'reinit'

    def decision(self, w):
        """Crossings of decision word w, kept in the word for its step."""
        dec = w['dec']
        mask, values = 0, [0] * LANES
        for lane in range(LANES):
            bit = (dec['bits'] >> lane) & 1
            before = (dec['bits'] >> (lane - 1)) & 1 if lane else self.last_bit
            if before is None or before == bit:
                continue
            mask |= 1 << lane
            values[lane] = dec['crossing'][lane]
        w['cross'] = (mask, values)
        self.last_bit = (dec['bits'] >> 3) & 1

    def word(self, w, pending, stale=False):
        """Events of stepped word w: a verdict, a re-init, a failure and a restart. A window
        that closes on a stale word (flushed by a command switch) is not held."""
        verdict = reinit = None
        fail = restart = False

        # Working copy
        if w['restart']:
            cfg = dict(self.staged)
        elif w['tag']:
            cfg = dict(pending)
        else:
            cfg = self.work
        self.work = cfg

        if w['restart']:
            self.settle = cfg['settle']
            self.hold = SETTLE_WORDS
            self.escalation = 'reinit'
            self.outstanding = False
            self.prev_locked = False
            self.ok = 0
            self.open = False
            self.held = None

        # A tagged word starts the settle time again, as a load does
        if w['tag']:
            self.hold = SETTLE_WORDS
            self.escalation = 'reinit'

        # Loss of lock, as flagged by the timing loop
        index = w['index']
        if w['lost']:
            reinit = (1, 1, 1, (index + REINIT_LEAD_BITS) & 0xFFFF)
            self.outstanding = True
            self.reinit_index = reinit[3]
            self.settle = cfg['settle']
        elif w['slicing'] and not w['frozen']:
            # A slicing offset restarts the baseline alone, unless software froze it
            reinit = (1, 0, 0, (index + REINIT_LEAD_BITS) & 0xFFFF)
            self.outstanding = True
            self.reinit_index = reinit[3]
            self.settle = cfg['settle']
        locked = w['lock'] in (TR, HOLD)
        if not locked:
            self.settle = cfg['settle']

        # Contributions
        s1 = m = s2 = n = 0
        erase = w['erase']
        source = w['branch'] if cfg['detector'] == VITERBI else w['adeq']
        for lane in range(LANES):
            if source['used'][lane] and not erase[lane]:
                e = source['error'][lane]
                c = max(-255, min(255, e))
                s2 += c * c
                n += 1
                if cfg['detector'] == VITERBI:
                    s1 += e
                    m += 1
        if cfg['detector'] == THRESHOLD:
            mask, values = w['cross']
            for lane in range(LANES):
                if (mask >> lane) & 1 and not erase[lane]:
                    s1 += values[lane]
                    m += 1
        if not self.open:
            self.open = True
            self.count = 0
            self.sums = [0] * 7
            self.first = index
            self.acquiring = False
            self.defective = False
            self.bursts = 0
        self.count += 1
        self.defective |= bool(w['defect'])
        for slot, value in enumerate((s1, s2, n, w['phase_sum'], w['phase_count'],
                                      w['violations'], m)):
            self.sums[slot] += value
        self.acquiring |= not locked or bool(w['lost'])

        # Burst over this word and the one before, and the held verdict
        pair_s2, pair_n = self.pair[0] + s2, self.pair[1] + n
        self.pair = (s2, n)
        burst = pair_s2 > BURST_SCALE[cfg['detector']] * cfg['msq'] * pair_n
        self.bursts = min(self.bursts + int(burst), BURST_COUNT_MAX)
        if self.held is not None:
            last, erase_held, wait = self.held
            erase_held |= int(burst)
            self.held = (last, erase_held, wait - 1) if wait > 1 else None
            if wait == 1:
                verdict = (last, erase_held)
                self.ok = 1 - erase_held

        # Window close
        size = 1 << cfg['shift']
        if self.count >= size:
            self.open = False
            S1, S2, N, P, Np, V, M = self.sums
            blind = self.outstanding and sd(self.first, self.reinit_index) < 0
            if not blind:
                self.outstanding = False
            short_burst = 0 < self.bursts <= BURST_WORDS_MAX
            judged = (not self.acquiring and not self.defective and not short_burst and not blind
                      and N >= 2 * size)
            settling = self.hold > 0
            if judged:
                self.hold = max(0, self.hold - self.count)
            fail_mean = M > 0 and abs(S1) > cfg['mean'] * M
            fail_msq = S2 > 64 * cfg['msq'] * N
            fail_phase = Np > 0 and abs(P) > cfg['phase'] * Np
            fail_viol = V > cfg['viol']
            last = (index + 3) & 0xFFFF
            if judged and (fail_mean or fail_msq or fail_phase or fail_viol):
                erase_window = 1
                fail = True
                self.settle = cfg['settle']
                if (fail_mean or fail_msq) and not settling:
                    if self.escalation == 'reinit':
                        if fail_msq:
                            reinit = (0, 1, 1, (index + REINIT_LEAD_BITS) & 0xFFFF)
                            self.outstanding = True
                            self.reinit_index = reinit[3]
                        self.hold = SETTLE_WORDS
                        self.escalation = 'restart'
                    elif self.escalation == 'restart':
                        restart = True
                        self.hold = SETTLE_WORDS
                        self.escalation = 'spent'
            elif judged:
                erase_window = int(self.settle > 0)
                if self.settle:
                    self.settle -= 1
                elif not self.bursts:
                    self.escalation = 'reinit'
            else:
                erase_window = 1
            erase_window |= int(self.bursts > 0)
            if not stale:
                self.held = (last, erase_window, REACH_WORDS)

        if reinit is not None:
            self.hold = SETTLE_WORDS
        self.prev_locked = locked
        return verdict, reinit, fail, restart


class Scenario:
    """A run of segments, each started by a reset and loaded from the active entry."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.segments = []

    def segment(self, words, reset='hard', gap=0.3, switches=(), configs=(), cut=None, frozen=0):
        """words: the words of the check in order; switches: numbers of switch words;
        configs: (word number or None, entry, mode words) applied in the clock of that word's
        decision, None meaning the reset clock; cut: number of the word whose decision clock
        starts the next segment's reset, with the traffic still running. frozen holds the
        software baseline freeze over the whole segment."""
        for w in words:
            w['frozen'] = frozen
        self.segments.append(dict(words=words, reset=reset, gap=gap, switches=switches,
                                  configs=configs, cut=cut, frozen=frozen))


def make_word(rng, index, lock=TR, noise=2, offset=0, used=0xF, erase=0, phase_bias=0,
              phase_noise=3, violations=0, tag=False, tag_lane=0, cross=0, cross_noise=4,
              slicing=0, defect=0):
    def errors(bias, spread):
        return [max(-1024, min(1023, bias + rng.randint(-spread, spread))) for _ in range(LANES)]

    def samples():
        return [max(-512, min(511, cross + rng.randint(-cross_noise, cross_noise)))
                for _ in range(LANES)]

    mask = [(used >> lane) & 1 for lane in range(LANES)]
    count = rng.randint(0, 4) if any(mask) else 0
    phase = sum(phase_bias + rng.randint(-phase_noise, phase_noise) for _ in range(count))
    return dict(index=index & 0xFFFF, lock=lock, lost=0, slicing=slicing, frozen=0, restart=False,
                tag=tag, tag_lane=tag_lane,
                phase_sum=max(-(1 << 14), min((1 << 14) - 1, phase)), phase_count=count,
                violations=violations, erase=[(erase >> lane) & 1 for lane in range(LANES)],
                defect=defect,
                adeq=dict(error=errors(offset, noise), used=mask),
                branch=dict(error=errors(offset, noise), used=mask),
                dec=dict(bits=rng.randrange(16), sample=samples(), crossing=samples()))


def build(scenario):
    """Clock-by-clock stimulus and expected lines of the scenario."""
    rng = scenario.rng
    clock_stim = {}
    clock_config = {}
    resets = {}
    loads = set()
    switch_clocks = set()
    frozen_at = {}
    events = []
    clock = 0

    for seg in scenario.segments:
        words = seg['words']
        pad_words = RESIDUAL_WORDS
        count = len(words) + pad_words
        reset_at = clock
        resets[reset_at] = seg['reset'] if clock else 'hard'
        load_at = reset_at + 2
        loads.add(load_at)

        # Source clocks of the residual stream, with bubbles
        source = []
        at = load_at + 3
        for _ in range(count):
            source.append(at)
            at += 1 + (rng.randint(1, 3) if rng.random() < seg['gap'] else 0)

        # Trailing words carry the last judged ones through the delay lines
        last = words[-1]
        pad = [make_word(rng, last['index'] + LANES * (1 + i), lock=last['lock'])
               for i in range(pad_words)]
        stream = words + pad
        # A cut needs the next segment's reset to end it
        cut = seg['cut'] if seg is not scenario.segments[-1] else None
        if cut is None:
            end_clock = source[-1] + RESIDUAL_CLOCKS + JUDGE_CLOCKS + 3
        else:
            end_clock = source[cut] - TL_CLOCKS

        # switch_now in the clock of the switch word's decision or in a clock just before
        # it that has no decision
        marks = set()
        for number in seg['switches']:
            decision_at = source[number] - TL_CLOCKS
            earliest = source[number - 1] - TL_CLOCKS + 1 if number > 0 else decision_at
            at = rng.choice(sorted({earliest, decision_at}))
            if at >= end_clock:
                continue
            switch_clocks.add(at)
            marks.add(number)
            events.append((at, 0, 'switch', None))

        for number, entry, change in seg['configs']:
            at = reset_at if number is None else source[number] - TL_CLOCKS
            clock_config.setdefault(at, []).append((entry, change))
        for at in range(reset_at, end_clock):
            frozen_at[at] = seg['frozen']

        # The error stream leads with the word before word 0, which the unit drops
        first = stream[0]
        lead = make_word(rng, first['index'] - LANES, offset=500, noise=500)
        clock_stim.setdefault(source[0] - 1, {})['adeq'] = lead
        for j, w in enumerate(stream):
            w['restart'] = j in marks
        # The timing loop flags the word with which it leaves TRACK or HOLD for FREQ_ACQ
        for w, following in zip(stream, stream[1:]):
            w['lost'] = int(w['lock'] in (TR, HOLD) and following['lock'] == FA
                            and not following['restart'])
        for j, w in enumerate(stream):
            decision_at = source[j] - TL_CLOCKS
            if decision_at < end_clock:
                clock_stim.setdefault(decision_at, {})['decision'] = w
                events.append((decision_at, 1, 'decision', w))
            if source[j] < end_clock:
                clock_stim.setdefault(source[j], {})['residual'] = w
            adeq_at = source[j] + RESIDUAL_CLOCKS - ADEQ_ERROR_CLOCKS
            if adeq_at < end_clock:
                clock_stim.setdefault(adeq_at, {})['adeq'] = w
            if j < len(words) + CHECK_WORDS:
                detect_at = source[j + DETECT_WORDS] + RESIDUAL_CLOCKS
                w['arrive_at'] = detect_at
                if detect_at < end_clock:
                    clock_stim.setdefault(detect_at, {})['detect'] = w
            if j < len(words):
                step_at = source[j + RESIDUAL_WORDS] + RESIDUAL_CLOCKS
                branch_at = step_at - BRANCH_ERROR_CLOCKS
                if branch_at < end_clock:
                    clock_stim.setdefault(branch_at, {})['branch'] = w
                if step_at < end_clock:
                    events.append((step_at, 2, 'word', w))
        clock = end_clock

    last_clock = clock + 2

    # Model pass in clock order
    check = Check()
    entries = dict(active={}, pending={})
    expect = {}
    ok_changes = {}
    by_clock = {}
    for at, order, kind, w in sorted(events, key=lambda e: (e[0], e[1])):
        by_clock.setdefault(at, []).append((kind, w))
    for t in range(last_clock):
        if t in resets:
            check.reset()
            hard = resets[t] == 'hard'
            for later in list(expect):
                if later > t or (hard and later == t):
                    del expect[later]
            for later in list(ok_changes):
                if later > t:
                    del ok_changes[later]
            ok_changes[t if hard else t + 1] = 0
        for entry, change in clock_config.get(t, []):
            entries[entry].update(change)
        if t in loads:
            check.load(decode(entries['active']))
        for kind, w in by_clock.get(t, []):
            if kind == 'switch':
                check.staged = decode(entries['pending'])
                continue
            if kind == 'decision':
                check.decision(w)
                continue
            # The framer has flushed a word when a command switch came between its arrival
            # and the verdict that the word closes or gives, so the verdict is dropped
            stale = any(w['arrive_at'] <= at < t + JUDGE_CLOCKS - 1 for at in switch_clocks)
            verdict, reinit, fail, restart = check.word(w, decode(entries['pending']), stale)
            if any(w['arrive_at'] <= at < t + JUDGE_CLOCKS for at in switch_clocks):
                verdict = None
            out = expect.setdefault(t + JUDGE_CLOCKS, {})
            out.update(verdict=verdict, reinit=reinit, fail=int(fail), restart=int(restart))
            ok_changes[t + JUDGE_CLOCKS] = check.ok

    # Lines
    stim_lines, expect_lines = [], []
    held = {}
    for at, kind in resets.items():
        held[at] = held[at + 1] = kind
    ok = 0
    for t in range(last_clock):
        for entry, change in clock_config.get(t, []):
            for mw, value in sorted(change.items()):
                stim_lines.append(f"C {0 if entry == 'active' else 1} {mw:x} {value:x}")
        stim = clock_stim.get(t, {})
        fields = [int(held.get(t) != 'hard'), int(held.get(t) == 'soft'), int(t in loads),
                  int(t in switch_clocks)]
        r = stim.get('residual')
        if r:
            fields += [1, r['index'], r['lock'], hex_field(r['phase_sum'], PHASE_SUM_W),
                       r['phase_count'], r['violations'], r['lost']]
        else:
            fields += [0] * 7
        d = stim.get('detect')
        if d:
            fields += [1, d['index'], (int(d['tag']) << 4) | (d['tag_lane'] << 2),
                       sum(b << i for i, b in enumerate(d['erase']))]
        else:
            fields += [0] * 4
        defect_mark = int(bool(d and d['defect']))
        a = stim.get('adeq')
        if a:
            e = a['adeq']
            fields += [1, a['index'], sum(b << i for i, b in enumerate(e['used']))]
            fields += [hex_field(x, ERROR_W) for x in e['error']]
        else:
            fields += [0] * 7
        c = stim.get('decision')
        if c:
            dec = c['dec']
            fields += [1, c['index'], dec['bits'], (int(c['tag']) << 4) | (c['tag_lane'] << 2)]
            fields += [hex_field(x, SAMPLE_W) for x in dec['sample'] + dec['crossing']]
        else:
            fields += [0] * 12
        b = stim.get('branch')
        if b:
            e = b['branch']
            fields += [1, b['index'], sum(bit << i for i, bit in enumerate(e['used']))]
            fields += [hex_field(x, ERROR_W) for x in e['error']]
        else:
            fields += [0] * 7
        fields += [r['slicing'] if r else 0, frozen_at.get(t, 0), defect_mark]
        stim_lines.append("K " + " ".join(f if isinstance(f, str) else f"{f:x}" for f in fields))

        if t in ok_changes:
            ok = ok_changes[t]
        out = expect.get(t, {})
        verdict = out.get('verdict')
        reinit = out.get('reinit')
        values = [1, verdict[0], verdict[1]] if verdict else [0, 0, 0]
        values += [1, *reinit] if reinit else [0] * 5
        values += [out.get('fail', 0), int(reinit is not None), ok, out.get('restart', 0)]
        expect_lines.append(" ".join(f"{v:x}" for v in values))
    return stim_lines, expect_lines


# Cases

BASE_CFG = dict(shift=3, settle=2, viol=4, mean=4, msq=8, phase=16, detector=VITERBI,
                target=ABBA)


def entry(**change):
    cfg = dict(BASE_CFG, **change)
    return lqc_words(cfg['shift'], cfg['settle'], cfg['viol'], cfg['mean'], cfg['msq'],
                     cfg['phase'], cfg['detector'], cfg['target'])


def run_words(rng, start, count, **kind):
    return [make_word(rng, start + LANES * k, **kind) for k in range(count)]


def case_offset(sc, rng):
    # Offsets flagged in TRACK and in FREQ_ACQ restart the baseline alone, and bits before
    # the restart index are blind and erased
    words = run_words(rng, 0x3000, 60)
    words += [make_word(rng, 0x3000 + 4 * 60, slicing=1)]
    words += run_words(rng, 0x3000 + 4 * 61, 70)
    words += [make_word(rng, 0x3000 + 4 * 131, slicing=1)]
    words += run_words(rng, 0x3000 + 4 * 132, 10, offset=30)
    words += run_words(rng, 0x3000 + 4 * 142, 30, lock=FA)
    words += [make_word(rng, 0x3000 + 4 * 172, lock=FA, slicing=1)]
    words += run_words(rng, 0x3000 + 4 * 173, 80)
    sc.segment(words, configs=[(None, 'active', entry(settle=1))])
    # The same with the baseline frozen by software, where the flag restarts nothing
    words = run_words(rng, 0x5000, 60)
    words += [make_word(rng, 0x5000 + 4 * 60, slicing=1)]
    words += run_words(rng, 0x5000 + 4 * 61, 40, offset=30)
    words += run_words(rng, 0x5000 + 4 * 101, 40)
    sc.segment(words, configs=[(None, 'active', entry(settle=1))], frozen=1)
    # An offset flag on a defect-marked word still restarts the baseline, and its window is
    # skipped
    words = run_words(rng, 0x7000, 60)
    words += run_words(rng, 0x7000 + 4 * 60, 3, defect=1)
    words += [make_word(rng, 0x7000 + 4 * 63, slicing=1, defect=1)]
    words += run_words(rng, 0x7000 + 4 * 64, 60)
    sc.segment(words, configs=[(None, 'active', entry(settle=1))])


def case_clean(sc, rng):
    words = run_words(rng, 0x0100, 120)
    sc.segment(words, configs=[(None, 'active', entry(shift=3, settle=2))])
    words = run_words(rng, 0xFF00, 200, noise=3)
    sc.segment(words, reset='soft', gap=0.0, configs=[(None, 'active', entry(shift=5, settle=1))])


def case_mean(sc, rng):
    words = run_words(rng, 0x2000, 48) + run_words(rng, 0x2000 + 4 * 48, 16, offset=20)
    words += run_words(rng, 0x2000 + 4 * 64, 100)
    sc.segment(words, configs=[(None, 'active', entry())])
    words = run_words(rng, 0x4000, 64) + run_words(rng, 0x4000 + 4 * 64, 40, offset=-9)
    words += run_words(rng, 0x4000 + 4 * 104, 80)
    sc.segment(words, reset='soft', configs=[(None, 'active', entry(shift=5, mean=6))])


def case_msq(sc, rng):
    words = run_words(rng, 0x3000, 48) + run_words(rng, 0x3000 + 4 * 48, 24, noise=60)
    words += run_words(rng, 0x3000 + 4 * 72, 20, noise=400) + run_words(rng, 0x3000 + 4 * 92, 80)
    sc.segment(words, configs=[(None, 'active', entry(msq=8))])

    # Errors of +-8 put S2 exactly on the bound 64 * N at MSQ_LIMIT 1, which must pass, on
    # the branch error with the Viterbi selected and on the LMS error with the threshold
    # detector
    words = run_words(rng, 0x3800, 80)
    for word in words[16:64]:
        word['adeq']['error'] = [8, -8, 8, -8]
        word['branch']['error'] = [8, -8, 8, -8]
    sc.segment(words, reset='soft', configs=[(None, 'active', entry(msq=1))])

    words = run_words(rng, 0x3C00, 80)
    for word in words[16:64]:
        word['adeq']['error'] = [8, -8, 8, -8]
    sc.segment(words, reset='soft', configs=[(None, 'active', entry(detector=THRESHOLD, msq=1))])


def case_phase(sc, rng):
    words = run_words(rng, 0x5000, 48) + run_words(rng, 0x5000 + 4 * 48, 24, phase_bias=40)
    words += run_words(rng, 0x5000 + 4 * 72, 60)
    sc.segment(words, configs=[(None, 'active', entry(phase=16))])


def case_viol(sc, rng):
    words = run_words(rng, 0x6000, 48)
    words += [make_word(rng, 0x6000 + 4 * (48 + k), violations=rng.randint(0, 3)) for k in range(32)]
    words += run_words(rng, 0x6000 + 4 * 80, 60, violations=0)
    sc.segment(words, configs=[(None, 'active', entry(viol=4))])


def case_settle(sc, rng):
    words = run_words(rng, 0x7000, 21, lock=FA) + run_words(rng, 0x7000 + 4 * 21, 30, lock=PA)
    words += run_words(rng, 0x7000 + 4 * 51, 60)
    words += run_words(rng, 0x7000 + 4 * 111, 5, lock=HOLD, used=0)
    words += run_words(rng, 0x7000 + 4 * 116, 9, lock=HE, used=0)
    words += run_words(rng, 0x7000 + 4 * 125, 20, lock=PA) + run_words(rng, 0x7000 + 4 * 145, 70)
    sc.segment(words, configs=[(None, 'active', entry(settle=3))])


def case_loss(sc, rng):
    words = run_words(rng, 0xFFC0, 60) + run_words(rng, 0xFFC0 + 4 * 60, 37, lock=FA)
    words += run_words(rng, 0xFFC0 + 4 * 97, 20, lock=PA) + run_words(rng, 0xFFC0 + 4 * 117, 60)
    words += run_words(rng, 0xFFC0 + 4 * 177, 3, lock=HOLD, used=0)
    words += run_words(rng, 0xFFC0 + 4 * 180, 1, lock=FA) + run_words(rng, 0xFFC0 + 4 * 181, 60)
    sc.segment(words, configs=[(None, 'active', entry(settle=1))])


def case_defect(sc, rng):
    words = run_words(rng, 0x8000, 40)
    words += run_words(rng, 0x8000 + 4 * 40, 3, used=0b0011)
    words += run_words(rng, 0x8000 + 4 * 43, 30, lock=HOLD, used=0)
    words += run_words(rng, 0x8000 + 4 * 73, 7, used=0b1000)
    words += run_words(rng, 0x8000 + 4 * 80, 60)
    words += run_words(rng, 0x8000 + 4 * 140, 20, offset=30, used=0)
    words += run_words(rng, 0x8000 + 4 * 160, 40)
    # Dropout: the equalizer still marks its lanes used, the framer-input word erases them
    words += run_words(rng, 0x8000 + 4 * 200, 24, offset=40, noise=200, erase=0xF)
    words += run_words(rng, 0x8000 + 4 * 224, 6, erase=0b0101)
    words += run_words(rng, 0x8000 + 4 * 230, 10, offset=30, used=0b0011, erase=0b1100)
    words += run_words(rng, 0x8000 + 4 * 240, 40)
    sc.segment(words, configs=[(None, 'active', entry(shift=4))])


def case_defect_guard(sc, rng):
    # Decisions spoiled just ahead of a dropout: the window that the defect's guard reaches is
    # skipped, and the same errors with no defect fail their window
    start = 0x4000
    words = run_words(rng, start, 64)
    words += run_words(rng, start + 4 * 64, 6, noise=90)
    words += run_words(rng, start + 4 * 70, 10, noise=200, erase=0xF, defect=1)
    words += run_words(rng, start + 4 * 80, 16)
    words += run_words(rng, start + 4 * 96, 6, noise=90)
    words += run_words(rng, start + 4 * 102, 42)
    sc.segment(words, gap=0.0, configs=[(None, 'active', entry(settle=1))])


def case_burst(sc, rng):
    # Residual bursts: two words at the start of a window skip it and erase the window before,
    # one word in mid-window skips only its own, and six words are judged and fail. With the
    # threshold detector the scale is 128, so a burst of 50 passes and one of 70 does not.
    start = 0x5000
    words = run_words(rng, start, 40)
    words += run_words(rng, start + 4 * 40, 2, noise=60)
    words += run_words(rng, start + 4 * 42, 34)
    words += run_words(rng, start + 4 * 76, 1, noise=60)
    words += run_words(rng, start + 4 * 77, 27)
    words += run_words(rng, start + 4 * 104, 6, noise=60)
    words += run_words(rng, start + 4 * 110, 42)
    sc.segment(words, gap=0.0, configs=[(None, 'active', entry(settle=1))])
    words = run_words(rng, 0x6000, 40)
    words += run_words(rng, 0x6000 + 4 * 40, 2, noise=50)
    words += run_words(rng, 0x6000 + 4 * 42, 30)
    words += run_words(rng, 0x6000 + 4 * 72, 2, noise=70)
    words += run_words(rng, 0x6000 + 4 * 74, 38)
    sc.segment(words, configs=[(None, 'active', entry(settle=1, detector=THRESHOLD))])


def case_reset(sc, rng):
    words = run_words(rng, 0x9000, 120)
    sc.segment(words, configs=[(None, 'active', entry())], cut=57)
    words = run_words(rng, 0x0000, 120, offset=2)
    sc.segment(words, reset='soft', cut=83)
    words = run_words(rng, 0x1234, 90, offset=30)
    sc.segment(words, reset='hard', cut=44)
    words = run_words(rng, 0x0040, 100)
    sc.segment(words, reset='soft')


def case_switch(sc, rng):
    # Frame-boundary switch at lane 2: W shrinks from 32 to 8 and the mean limit from 4 to
    # 2 at the tag, so the offset of 3 passes before it and fails after it
    start = 0xA000
    words = run_words(rng, start, 50, offset=3, noise=1)
    words += [make_word(rng, start + 4 * 50, offset=3, noise=1, tag=True, tag_lane=2)]
    words += run_words(rng, start + 4 * 51, 70, offset=3, noise=1)
    configs = [(None, 'active', entry(shift=5)),
               (None, 'pending', entry(shift=3, settle=1, mean=2)),
               (80, 'pending', entry(shift=4, settle=3, mean=1))]
    sc.segment(words, configs=configs)

    # Command switches to a looser mean limit, once with traffic in acquisition, where the
    # mean-square limit of 64 * 20 passes the offset of 25
    start = 0xB000
    words = run_words(rng, start, 60, offset=25)
    words += run_words(rng, start + 4 * 60, 10, lock=FA, offset=25)
    words += run_words(rng, start + 4 * 70, 80, offset=25)
    configs = [(None, 'active', entry(shift=3, msq=20)),
               (None, 'pending', entry(shift=4, settle=2, mean=30, msq=20))]
    sc.segment(words, configs=configs, switches=(60,))

    start = 0xC000
    words = run_words(rng, start, 100, offset=25)
    configs = [(None, 'active', entry(shift=3, mean=30, msq=20)),
               (None, 'pending', entry(shift=3, settle=1, msq=20))]
    sc.segment(words, configs=configs, switches=(37,))

    # A tagged word past the settle time starts it again, so a mean-square failure 40 words
    # after it only erases, and the next one, past the new settle time, re-inits
    start = 0x2000
    words = run_words(rng, start, 560)
    words += [make_word(rng, start + 4 * 560, tag=True, tag_lane=1)]
    words += run_words(rng, start + 4 * 561, 39)
    words += run_words(rng, start + 4 * 600, 16, noise=300)
    words += run_words(rng, start + 4 * 616, 520)
    words += run_words(rng, start + 4 * 1136, 16, noise=300)
    words += run_words(rng, start + 4 * 1152, 40)
    configs = [(None, 'active', entry(settle=1)), (None, 'pending', entry(settle=1))]
    sc.segment(words, reset='soft', gap=0.1, configs=configs)


def case_crossing(sc, rng):
    # Threshold detector: the LMS error carries an offset that must not matter, and the
    # crossing values move by 20, first on PR(a,b,b,a) samples, then on PR(a,b,a) mid-points
    start = 0xD000
    words = run_words(rng, start, 48, offset=30) + run_words(rng, start + 4 * 48, 16, cross=20)
    words += run_words(rng, start + 4 * 64, 60, cross=-2)
    sc.segment(words, configs=[(None, 'active', entry(detector=THRESHOLD, target=ABBA, mean=6))])
    start = 0xE000
    words = run_words(rng, start, 40) + run_words(rng, start + 4 * 40, 24, cross=-20, erase=0b0010)
    words += run_words(rng, start + 4 * 64, 20, cross=-20, erase=0xF)
    words += run_words(rng, start + 4 * 84, 50, cross=1, noise=60)
    sc.segment(words, reset='soft',
               configs=[(None, 'active', entry(detector=THRESHOLD, target=ABA, mean=6))])


def case_escalate(sc, rng):
    # Past the settle time a mean failure starts the settle time again, an unflagged window
    # rearms, a mean-square failure re-inits the taps and levels, the failures after the
    # next settle time restart acquisition once and then only erase
    start = 0x1000
    words = run_words(rng, start, 600)
    words += run_words(rng, start + 4 * 600, 24, offset=20)
    words += run_words(rng, start + 4 * 624, 560)
    words += run_words(rng, start + 4 * 1184, 16, noise=300)
    words += run_words(rng, start + 4 * 1200, 560, offset=9)
    words += run_words(rng, start + 4 * 1760, 40)
    words += run_words(rng, start + 4 * 1800, 16, offset=-15)
    words += run_words(rng, start + 4 * 1816, 40)
    sc.segment(words, gap=0.1, configs=[(None, 'active', entry(settle=1))])

    # The same on the threshold detector, with a loss of lock after the restart
    start = 0x6000
    words = run_words(rng, start, 560) + run_words(rng, start + 4 * 560, 24, cross=25)
    words += run_words(rng, start + 4 * 584, 540, cross=25)
    words += run_words(rng, start + 4 * 1124, 12, lock=FA, cross=25)
    words += run_words(rng, start + 4 * 1136, 80, cross=25)
    sc.segment(words, reset='soft', gap=0.0,
               configs=[(None, 'active', entry(detector=THRESHOLD, settle=2, mean=8))])


def case_random(sc, rng):
    for segment in range(6):
        words = []
        index = rng.randrange(1 << 16)
        lock = TR
        while len(words) < 300:
            span = rng.randint(4, 40)
            kind = rng.random()
            if kind < 0.05:
                lock = rng.choice((FA, PA, HE))
            elif kind < 0.4:
                lock = TR
            calm = rng.random() < 0.7
            params = dict(lock=lock, noise=rng.choice((1, 3, 3) if calm else (20, 90)),
                          offset=0 if calm else rng.choice((3, -6, 15)),
                          used=rng.choice((0xF, 0xF, 0xF, 0xF, 0, 0b0110)),
                          erase=rng.choice((0, 0, 0, 0, 0xF, 0b1001)),
                          defect=int(rng.random() < 0.1),
                          phase_bias=0 if calm else rng.choice((5, -30)),
                          violations=rng.choice((0, 0, 0, 1)))
            if params['used'] == 0 and lock == TR:
                params['lock'] = HOLD
            words += run_words(rng, index + 4 * len(words), span, **params)
        if rng.random() < 0.5:
            words[rng.randrange(20, 200)]['tag'] = True
        cfg = dict(shift=rng.randint(3, 5), settle=rng.randint(1, 4), viol=rng.randint(2, 8),
                   mean=rng.randint(1, 31), msq=rng.randint(1, 255), phase=rng.randint(1, 64),
                   detector=rng.randint(0, 1), target=rng.randint(0, 1))
        pending = dict(shift=rng.randint(0, 7), settle=rng.randint(0, 15), viol=rng.randint(0, 8),
                       mean=rng.randint(0, 255), msq=rng.randint(0, 255), phase=rng.randint(0, 255),
                       detector=rng.randint(0, 1), target=rng.randint(0, 1))
        configs = [(None, 'active', entry(**cfg)), (None, 'pending', entry(**pending))]
        switches = (rng.randrange(50, 250),) if rng.random() < 0.4 else ()
        cut = rng.randrange(100, 300) if rng.random() < 0.3 else None
        sc.segment(words, reset=rng.choice(('hard', 'soft')), gap=rng.choice((0.0, 0.3, 0.7)),
                   configs=configs, switches=switches, cut=cut)


CASES = dict(clean=case_clean, mean=case_mean, msq=case_msq, phase=case_phase, viol=case_viol,
             settle=case_settle, loss=case_loss, defect=case_defect, defect_guard=case_defect_guard,
             reset=case_reset,
             switch=case_switch, burst=case_burst, crossing=case_crossing, escalate=case_escalate,
             offset=case_offset, random=case_random)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('case', choices=sorted(CASES))
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    rng = random.Random(f"{args.case}-{args.seed}")
    scenario = Scenario(rng.randrange(1 << 30))
    CASES[args.case](scenario, rng)
    stim, expect = build(scenario)
    write_vectors(args.out, stim, expect)
    if args.case == 'burst':
        lines = [line.split() for line in expect]
        erased = {int(f[1], 16) for f in lines if f[0] == '1' and f[2] == '1'}
        failed = [f for f in lines if f[8] == '1']
        for window in (4, 5, 9, 13):
            assert 0x5000 + 4 * (8 * window + 7) + 3 in erased, window
        for window in (3, 6, 8, 10):
            assert 0x5000 + 4 * (8 * window + 7) + 3 not in erased, window
        assert 0x6000 + 4 * (8 * 5 + 7) + 3 not in erased
        assert 0x6000 + 4 * (8 * 9 + 7) + 3 in erased
        assert len(failed) == 1, len(failed)
    if args.case == 'defect_guard':
        # The failure pulses with the closing word, and its verdict follows REACH_WORDS words
        # later
        lines = [line.split() for line in expect]
        failed = [f for f in lines if f[8] == '1']
        erased = [int(f[1], 16) for f in lines if f[0] == '1' and f[2] == '1']
        assert len(failed) == 1 and 0x4000 + 4 * 103 + 3 in erased, len(failed)


if __name__ == '__main__':
    main()
