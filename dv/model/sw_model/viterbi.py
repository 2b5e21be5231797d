"""Adaptive six-state Viterbi detector, four trellis steps per equalized word."""

from collections import deque

from .words import DetectWord

LAT_WORDS = 14
LAT_CLOCKS = 2
LANES = 4
SURVIVOR_STEPS = 48
SURVIVOR_WORDS = SURVIVOR_STEPS // LANES
LEVEL_W = 11
MARGIN_W = 12
ACC_W = 13
# The equalizer's main tap lags its input by this many bits, so the trellis steps of
# equalized word j add the four bits of word j - 1
EQ_LAG_BITS = 5

# NRZ states, oldest bit first. The branch number is the VIT_LEVELk register index.
STATES = ((0, 0, 0), (0, 0, 1), (0, 1, 1), (1, 1, 1), (1, 1, 0), (1, 0, 0))
PATTERNS = (
    (0, 0, 0, 0),
    (1, 0, 0, 0),
    (0, 0, 0, 1),
    (1, 0, 0, 1),
    (0, 0, 1, 1),
    (0, 1, 1, 1),
    (1, 1, 1, 1),
    (0, 1, 1, 0),
    (1, 1, 1, 0),
    (1, 1, 0, 0),
)


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    return -high - 1 if value < -high - 1 else high if value > high else value


def initial_levels(target, a, b):
    """Levels in sample LSBs from a and b. PR(a,b,a) uses the last three bits."""
    levels = []
    for pattern in PATTERNS:
        x = [2 * bit - 1 for bit in pattern]
        if target:
            value = a * x[0] + b * x[1] + b * x[2] + a * x[3]
        else:
            value = a * x[1] + b * x[2] + a * x[3]
        levels.append(saturate(value, LEVEL_W))
    return levels


def _trellis():
    """Per end state, its four-step paths as (start, branch of each step, bits), in the
    order that breaks ties: lower start state first, then lower bit pattern."""
    state_index = {state: n for n, state in enumerate(STATES)}
    branch_index = {pattern: n for n, pattern in enumerate(PATTERNS)}
    paths = [[] for _ in STATES]
    for start, state in enumerate(STATES):
        for word in range(1 << LANES):
            bits = tuple((word >> lane) & 1 for lane in range(LANES))
            history = state + bits
            if any(history[k : k + 3] in ((0, 1, 0), (1, 0, 1)) for k in range(LANES + 1)):
                continue
            steps = tuple(branch_index[history[k : k + 4]] for k in range(LANES))
            paths[state_index[history[-3:]]].append((start, steps, word))
    return tuple(tuple(group) for group in paths)


PATHS = _trellis()
BRANCH_OF = {pattern: n for n, pattern in enumerate(PATTERNS)}
SURVIVOR_MASK = (1 << SURVIVOR_STEPS) - 1
INDEX_MASK = 0xFFFF


class Viterbi:
    """push() takes one equalized word and returns the decided word of the word that
    arrived LAT_WORDS pushes earlier."""

    def __init__(self, cfg=None):
        self.pending_cfg = cfg
        self.loads = []
        self.events = []
        self.spread = 0
        self._reset()
        self._apply(cfg)

    def _reset(self):
        self.target = 0
        self.threshold = 0
        self.levels = [0] * len(PATTERNS)
        self.accumulator = [0] * len(PATTERNS)
        self.metric = [0] * len(STATES)
        self.survivor = [0] * len(STATES)
        self.best = 0
        self.words = deque()  # (clock, word) in flight
        self.decided = deque()  # four-bit groups read from the survivor
        self.samples = deque()  # sample groups of the last SURVIVOR_WORDS words
        self.tail = (0, 0, 0)  # last three decided bits before the oldest waiting sample
        self.switch = None  # (bit B, cfg) of a tag not yet reached by the trellis
        self.boundary = None  # bit B of the last switch, no adaptation before it
        self.steps = 0

    def _apply(self, cfg):
        if cfg is None:
            return
        self.target = cfg.detect.target
        self.levels = initial_levels(cfg.detect.target, cfg.detect.level_a, cfg.detect.level_b)
        self.accumulator = [0] * len(PATTERNS)
        self.threshold = cfg.vit.threshold

    # Controls

    def load(self, clock, cfg, restart=False):
        """load_active, or switch_now with restart, in this clock."""
        self.loads.append((clock, cfg))

    def set_pending(self, cfg):
        self.pending_cfg = cfg

    def soft_reset(self, clock):
        self.loads = [(c, cfg) for c, cfg in self.loads if c > clock]
        self._reset()

    def take_events(self):
        events, self.events = self.events, []
        return events

    # Data

    def push(self, clock, word, freeze=False):
        """One valid equalized word in this clock. freeze is the level freeze (register
        bit or defect) in that clock."""
        while self.loads and self.loads[0][0] < clock:
            self._apply(self.loads.pop(0)[1])
        if word.tag.active and self.pending_cfg is not None:
            self.switch = ((word.index + word.tag.lane) & 0xFFFF, self.pending_cfg)

        margin = self._acs(word)
        self.events.append((clock + LAT_CLOCKS, "margin", margin))
        self.words.append((clock, word))
        self.samples.append(word.sample)
        if len(self.samples) > SURVIVOR_WORDS:
            self.samples.popleft()

        # The oldest survivor word is final once the trellis has run past it
        if self.steps > SURVIVOR_WORDS:
            group = (self.survivor[self.best] >> (SURVIVOR_STEPS - LANES)) & 0xF
            self.decided.append(group)
            self._adapt(group, freeze)

        if len(self.words) > LAT_WORDS:
            _, old = self.words.popleft()
            bits = self.decided.popleft()
            return [(clock + LAT_CLOCKS, DetectWord(1, old.index, bits, 0, old.tag))]
        return []

    def _levels_for(self, word):
        """Level table of each step. Step k of word j adds bit 4 (j - 1) + k, and the
        table changes exactly at the switch bit B."""
        tables = []
        for lane in range(LANES):
            if self.switch is not None:
                bit = (word.index + lane - LANES) & INDEX_MASK
                boundary, cfg = self.switch
                if ahead_or_equal(bit, boundary):
                    self._apply(cfg)
                    self.switch = None
                    self.boundary = boundary
            tables.append(self.levels)
        return tables

    def _acs(self, word):
        tables = self._levels_for(word)
        metrics = []
        for lane in range(LANES):
            y = word.sample[lane]
            metrics.append([(y - level) * (y - level) for level in tables[lane]])
        m0, m1, m2, m3 = metrics
        metric = self.metric
        survivor = self.survivor
        new_metric = [0] * len(STATES)
        new_survivor = [0] * len(STATES)
        runner_up = [0] * len(STATES)
        for end, paths in enumerate(PATHS):
            best = second = None
            chosen = None
            for start, (b0, b1, b2, b3), bits in paths:
                total = metric[start] + m0[b0] + m1[b1] + m2[b2] + m3[b3]
                if best is None or total < best:
                    second, best, chosen = best, total, (start, bits)
                elif second is None or total < second:
                    second = total
            new_metric[end] = best
            runner_up[end] = second - best
            new_survivor[end] = ((survivor[chosen[0]] << LANES) | chosen[1]) & SURVIVOR_MASK

        floor = min(new_metric)
        self.best = new_metric.index(floor)
        self.metric = [value - floor for value in new_metric]
        self.spread = max(self.spread, max(self.metric))
        self.survivor = new_survivor
        self.steps += 1
        return min(runner_up[self.best], (1 << MARGIN_W) - 1)

    def _adapt(self, group, freeze):
        """Move the levels with the decided bits of word m, the oldest in the survivor.
        The branch that ends in bit n was compared with the equalized sample at position
        n + 4, which is in word m + 1 (the oldest sample group kept)."""
        bits = self.tail + tuple((group >> lane) & 1 for lane in range(LANES))
        self.tail = bits[-3:]
        first = (self.words[-SURVIVOR_WORDS - 1][1].index) & INDEX_MASK
        samples = self.samples[0]
        if freeze:
            return
        errors = {}
        for lane in range(LANES):
            if self.boundary is not None:
                if not ahead_or_equal((first + lane) & INDEX_MASK, self.boundary):
                    continue
                self.boundary = None
            branch = BRANCH_OF.get(bits[lane : lane + 4])
            if branch is None:
                continue
            errors[branch] = errors.get(branch, 0) + samples[lane] - self.levels[branch]
        for branch, error in errors.items():
            total = saturate(self.accumulator[branch] + error, ACC_W)
            if total > self.threshold:
                self.levels[branch] = saturate(self.levels[branch] + 1, LEVEL_W)
                total = 0
            elif total < -self.threshold:
                self.levels[branch] = saturate(self.levels[branch] - 1, LEVEL_W)
                total = 0
            self.accumulator[branch] = total

    # Reading

    def level(self, branch):
        return self.levels[branch]


def ahead_or_equal(a, b):
    """Index a is at or after index b, modulo 2^16."""
    return ((a - b) & INDEX_MASK) < 0x8000


def run(equalized, cfg, freeze=False, pending=None):
    """Detect words of a stream of (clock, equalized BitWord) with a fixed freeze."""
    unit = Viterbi(cfg)
    unit.set_pending(pending if pending is not None else cfg)
    out = []
    for clock, word in equalized:
        out += unit.push(clock, word, freeze)
    return out, unit
