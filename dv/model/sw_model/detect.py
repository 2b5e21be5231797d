"""Threshold detector, RLL corrector and the word-gated delay line to the framer."""

from collections import deque
from dataclasses import replace
from types import SimpleNamespace

from .words import DecisionWord, DetectWord

DECISION_WORDS = 2
DECISION_CLOCKS = 2
DELAY_WORDS = 12
DELAY_CLOCKS = 4
LOCK_TRACK = 2
TARGET_ABBA = 1
RUN_SAT = 7


def clamp(value, low=-512, high=511):
    return low if value < low else high if value > high else value


def slice_bit(value):
    return 1 if value >= 0 else 0


def working_copy(detect_cfg):
    return SimpleNamespace(
        target=detect_cfg.target,
        d=2 if detect_cfg.rll else 1,
        rll_enable=detect_cfg.rll_enable,
    )


RESET_COPY = SimpleNamespace(target=0, d=1, rll_enable=0)


class Detect:
    def __init__(self, cfg=None):
        self.copy = working_copy(cfg.detect) if cfg is not None else RESET_COPY
        self.crossing_target = self.copy.target
        self.load_clock = None
        self.pending_cfg = cfg
        self.loads = []
        self._clear()

    def _clear(self):
        # Per-bit arrays, indexed from the first bit after the last reset
        self.y = []
        self.mode = []
        self.fresh = []
        self.m = []
        self.raw = []
        self.fa = []
        self.out = []
        self.flipped = []
        self.stepped = 0
        self.run = SimpleNamespace(c=0, length=0, previous=0)
        self.words = deque()  # (clock, bit word) waiting for two later words
        self.line = deque()  # decision words in the delay line

    # Controls

    def load(self, clock, cfg, restart=False):
        """load_active or switch_now in this clock: words after this clock use cfg, and the
        crossings of the word on decision_o in this clock already use its target."""
        self.loads.append((clock, cfg))
        self.crossing_target = cfg.detect.target
        self.load_clock = clock

    def set_pending(self, cfg):
        self.pending_cfg = cfg

    def soft_reset(self, clock):
        self.copy = RESET_COPY
        self.crossing_target = RESET_COPY.target
        self.loads = [(c, cfg) for c, cfg in self.loads if c > clock]
        self._clear()

    # Data

    def push(self, clock, word, baseline=0):
        """One valid bit word arriving in this clock. Returns decision words with clocks."""
        while self.loads and self.loads[0][0] < clock:
            self.copy = working_copy(self.loads.pop(0)[1].detect)

        base = len(self.y)
        for lane in range(4):
            if word.tag.active and lane == word.tag.lane:
                self.copy = working_copy(self.pending_cfg.detect)
            self.y.append(clamp(word.sample[lane] - baseline))
            self.mode.append(self.copy)
            self.fresh.append(base + lane == 0 or (word.tag.active and lane == word.tag.lane))
        self.words.append((clock, word, base))
        self._advance()

        out = []
        if len(self.words) > DECISION_WORDS:
            _, old, first = self.words.popleft()
            out.append((clock + DECISION_CLOCKS, self._decision(old, first)))
        return out

    def crossings(self, clock, decision):
        """The decision word as it leaves on decision_o in this clock: the zero-crossing value
        ahead of each bit on the target of the entry that the word belongs to. A tagged word
        and every word after it take the pending entry's, unless a load comes in its clock."""
        if decision.tag.active and self.pending_cfg is not None and self.load_clock != clock:
            self.crossing_target = self.pending_cfg.detect.target
        if self.crossing_target == TARGET_ABBA:
            return replace(decision, crossing=decision.sample)
        return decision

    def delay(self, clock, decision, lock_state):
        """A decision word on decision_o in this clock enters the delay line."""
        erase = decision.defect if lock_state == LOCK_TRACK else 0xF
        self.line.append(DetectWord(1, decision.index, decision.bits, erase, decision.tag))
        if len(self.line) > DELAY_WORDS:
            return [(clock + DELAY_CLOCKS, self.line.popleft())]
        return []

    # Slicing and rule A

    def _value(self, n):
        """Decision value v[n] under the target of bit n."""
        return self.y[n] if self.mode[n].target != TARGET_ABBA else self.m[n]

    def _advance(self):
        last = len(self.y) - 1
        while len(self.m) < last:
            n = len(self.m)
            self.m.append((self.y[n] + self.y[n + 1]) >> 1)
        while len(self.raw) < len(self.m):
            n = len(self.raw)
            self.raw.append(slice_bit(self._value(n)))
        while len(self.fa) < len(self.raw) - 1:
            n = len(self.fa)
            self.fa.append(self._rule_a(n))
        while self.stepped < len(self.fa):
            n = self.stepped
            previous = self.fa[n - 1] if n > 0 and not self.fresh[n] else False
            value = self.raw[n] ^ previous ^ self.fa[n]
            self.out.append(value)
            self.flipped.append(previous or self.fa[n])
            self._rule_b(n)
            self.stepped += 1

    def _rule_a(self, n):
        mode = self.mode[n + 1]
        if not mode.rll_enable or self.fresh[n + 1]:
            return False
        if self.raw[n] != self.raw[n + 1]:
            return False
        if self.fa and n > 0 and self.fa[n - 1] and not self.fresh[n]:
            return False
        z = self.m[n] if mode.target != TARGET_ABBA else self.y[n + 1]
        return slice_bit(z) != self.raw[n]

    # Rule B

    def _rule_b(self, n):
        run = self.run
        mode = self.mode[n]
        x = self.out[n]
        if self.fresh[n]:
            run.c, run.length, run.previous = x, 1, 0
            return
        if x == run.c:
            run.length = min(run.length + 1, RUN_SAT)
            return
        d = mode.d
        if mode.rll_enable:
            while run.length < d + 1:
                left = n - run.length - 1
                left_ok = run.previous >= d + 2 and left >= 0 and not self.flipped[left]
                right_ok = not self.flipped[n]
                if left_ok and (not right_ok or abs(self._value(left)) < abs(self._value(n))):
                    self.out[left] = run.c
                    self.flipped[left] = True
                    run.previous -= 1
                    run.length += 1
                elif right_ok:
                    self.out[n] = run.c
                    self.flipped[n] = True
                    run.length += 1
                    return
                else:
                    break
        run.previous, run.c, run.length = run.length, x, 1

    def _decision(self, word, first):
        raw = bits = 0
        for lane in range(4):
            raw |= self.raw[first + lane] << lane
            bits |= self.out[first + lane] << lane
        return DecisionWord(
            valid=1,
            index=word.index,
            sample=tuple(self.y[first : first + 4]),
            crossing=tuple(self.m[n - 1] if n > 0 else 0 for n in range(first, first + 4)),
            raw=raw,
            bits=bits,
            corrected=raw ^ bits,
            defect=word.defect,
            tag=word.tag,
        )


def run(bit_words, cfg, lock_state=LOCK_TRACK, pending=None):
    """Decision and detect words of a stream of (clock, BitWord) with fixed lock state."""
    unit = Detect(cfg)
    unit.set_pending(pending if pending is not None else cfg)
    decisions, detects = [], []
    for clock, word in bit_words:
        for out_clock, decision in unit.push(clock, word):
            decisions.append((out_clock, unit.crossings(out_clock, decision)))
    # The delay line is word-gated on decision words, so feed it in output order
    for out_clock, decision in decisions:
        state = lock_state(out_clock) if callable(lock_state) else lock_state
        detects += unit.delay(out_clock, decision, state)
    return decisions, detects


def corrections(decision):
    return bin(decision.corrected).count("1")
