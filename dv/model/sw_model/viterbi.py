"""Adaptive six-state Viterbi detector, four trellis steps per equalized word."""

from collections import deque

from .words import DetectWord

LAT_WORDS = 14
LAT_CLOCKS = 2
MARGIN_WORDS = 3
MARGIN_CLOCKS = 3
LANES = 4
SURVIVOR_WORDS = 12
LEVEL_MIN = -512
LEVEL_MAX = 511
ERROR_MAX = 511
BM_SHIFT = 6
BM_MAX = (ERROR_MAX * ERROR_MAX) >> BM_SHIFT
METRIC_W = 17
MARGIN_MAX = 4095
# Word k's samples are summed at the arrival of word k + 16 and the level moves at the
# end of the clock of word k + 17
SUM_WORDS = 16
UPDATE_WORDS = 17

# States and branches, oldest bit first, in the numbering of VIT_LEVELk
STATES = ((0, 0, 0), (0, 0, 1), (0, 1, 1), (1, 1, 1), (1, 1, 0), (1, 0, 0))
PATTERNS = (
    (0, 0, 0, 0),
    (0, 0, 0, 1),
    (0, 0, 1, 1),
    (0, 1, 1, 1),
    (1, 1, 1, 1),
    (1, 1, 1, 0),
    (1, 1, 0, 0),
    (1, 0, 0, 0),
    (1, 0, 0, 1),
    (0, 1, 1, 0),
)
BRANCH_OF = {pattern: n for n, pattern in enumerate(PATTERNS)}
STATE_OF = {state: n for n, state in enumerate(STATES)}
RESET_SURVIVOR = (
    (0, 0, 0, 0),
    (0, 0, 0, 1),
    (0, 0, 1, 1),
    (1, 1, 1, 1),
    (1, 1, 1, 0),
    (1, 1, 0, 0),
)


def clamp(value, low, high):
    return low if value < low else high if value > high else value


def initial_levels(target, a, b):
    """Levels that a mode load writes, branch k in element k."""
    levels = []
    for pattern in PATTERNS:
        s = [2 * bit - 1 for bit in pattern]
        if target:
            value = a * s[0] + b * s[1] + b * s[2] + a * s[3]
        else:
            value = a * s[1] + b * s[2] + a * s[3]
        levels.append(clamp(value, LEVEL_MIN, LEVEL_MAX))
    return levels


def branch_metric(x, level):
    error = min(abs(x - level), ERROR_MAX)
    return (error * error) >> BM_SHIFT


def _merged():
    """Merged branches into each state j, predecessors in state order, each as
    (i, paths) with paths a tuple of (c, four branch numbers) for c = 0 then 1."""
    table = []
    for j, (u, v, w) in enumerate(STATES):
        into = []
        for i, (p, q, r) in enumerate(STATES):
            paths = []
            for c in (0, 1):
                bits = (p, q, r, c, u, v, w)
                steps = tuple(BRANCH_OF.get(bits[k : k + 4]) for k in range(LANES))
                if None not in steps:
                    paths.append((c, steps))
            if paths:
                into.append((i, tuple(paths)))
        table.append(tuple(into))
    return tuple(table)


MERGED = _merged()
NEW_WORD = tuple(tuple(c | (u << 1) | (v << 2) | (w << 3) for c in (0, 1)) for u, v, w in STATES)
SURVIVOR_MASK = (1 << (LANES * SURVIVOR_WORDS)) - 1
OLDEST_SHIFT = LANES * (SURVIVOR_WORDS - 1)


def pack_word(bits):
    return sum(bit << lane for lane, bit in enumerate(bits))


class Viterbi:
    """push() takes one equalized word and returns the decided word of the word that
    arrived LAT_WORDS words earlier, LAT_CLOCKS later."""

    def __init__(self, cfg=None):
        self.pending_cfg = None
        self.loads = []
        self.events = []
        self.spread = 0
        self.candidate_spread = 0
        self._reset()
        if cfg is not None:
            self._load(cfg)

    def _reset(self):
        self.threshold = 0
        self.levels = [0] * len(PATTERNS)
        self.accumulator = [0] * len(PATTERNS)
        self.metric = [0] * len(STATES)
        # Survivors are 48-bit integers, the newest word in bits 3:0
        self.survivor = []
        for bits in RESET_SURVIVOR:
            fill = pack_word((bits[0],) * LANES)
            memory = 0
            for _ in range(SURVIVOR_WORDS - 1):
                memory = (memory << LANES) | fill
            self.survivor.append((memory << LANES) | pack_word(bits))
        self.best = 0
        self.held = 0  # lane 3 of the previous word
        self.held_usable = False
        self.words = deque()  # (clock, word) waiting for their decided bits
        self.decided = deque()  # decided bit masks, oldest first
        self.records = deque()  # per word: samples of its four steps, usable flags, bits
        self.margins = deque()
        self.sums = None  # error sums formed in this clock
        self.pending_sums = None  # error sums waiting for the update at the end of the clock
        self.count = 0
        self.last_bits = (0, 0, 0)

    def _load(self, cfg):
        self.levels = initial_levels(cfg.detect.target, cfg.detect.level_a, cfg.detect.level_b)
        self.accumulator = [0] * len(PATTERNS)
        self.threshold = cfg.vit.threshold
        # Samples that arrived before a load are never used for the adaptation
        for record in self.records:
            record["usable"] = [False] * LANES
        self.held_usable = False
        self.sums = None
        self.pending_sums = None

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
        """One valid equalized word in this clock. freeze is adapt_ctrl_i.levels or
        defect_i.freeze in this clock."""
        while self.loads and self.loads[0][0] < clock:
            self._load(self.loads.pop(0)[1])

        tagged = word.tag.active and self.pending_cfg is not None
        samples = (self.held,) + tuple(word.sample[:3])
        usable = [self.held_usable] + [True] * 3
        tables = [self.levels] * LANES
        if tagged:
            new_levels = initial_levels(self.pending_cfg.detect.target,
                                        self.pending_cfg.detect.level_a,
                                        self.pending_cfg.detect.level_b)
            for step in range(1, LANES):
                if step - 1 >= word.tag.lane:
                    tables[step] = new_levels

        margin = self._acs(samples, tables)

        # Sums of word count - 16 from this clock's table, then the update of word
        # count - 17 at the end of the clock
        self._adaptation_sums()
        self._adaptation_update(freeze)
        self.margins.append(margin)
        if len(self.margins) > MARGIN_WORDS:
            self.events.append((clock + MARGIN_CLOCKS, "margin", self.margins.popleft()))

        if tagged:
            self._load(self.pending_cfg)
        self.records.append({"samples": samples, "usable": usable, "bits": None})
        if tagged:
            # The samples from tag.lane on meet the new table, so they may adapt it
            self.records[-1]["usable"] = [False] + [step - 1 >= word.tag.lane for step in range(1, LANES)]
        self.held = word.sample[3]
        self.held_usable = True if not tagged else 3 >= word.tag.lane
        self.count += 1

        # Read-out of the oldest survivor word of the best state
        if self.count >= SURVIVOR_WORDS:
            bits = self.survivor[self.best] >> OLDEST_SHIFT
            self.decided.append(bits)
            self.records[-SURVIVOR_WORDS]["bits"] = bits
        while len(self.records) > UPDATE_WORDS + 1:
            self.records.popleft()

        self.words.append((clock, word))
        if len(self.words) > LAT_WORDS:
            _, old = self.words.popleft()
            bits = self.decided.popleft()
            return [(clock + LAT_CLOCKS, DetectWord(1, old.index, bits, old.defect, old.tag))]
        return []

    def _acs(self, samples, tables):
        metrics = [[branch_metric(samples[step], level) for level in tables[step]]
                   for step in range(LANES)]
        m0, m1, m2, m3 = metrics
        metric = self.metric
        new_metric = [0] * len(STATES)
        chosen = [None] * len(STATES)
        distance = [0] * len(STATES)
        for j, into in enumerate(MERGED):
            best = runner = None
            for i, paths in into:
                c, (b0, b1, b2, b3) = paths[0]
                merged = m0[b0] + m1[b1] + m2[b2] + m3[b3]
                gap = None
                if len(paths) == 2:
                    c1, (b0, b1, b2, b3) = paths[1]
                    other = m0[b0] + m1[b1] + m2[b2] + m3[b3]
                    if other < merged:
                        merged, other, c = other, merged, c1
                    gap = other - merged
                total = metric[i] + merged
                if best is None or total < best[0]:
                    runner = best
                    best = (total, i, c, gap)
                elif runner is None or total < runner[0]:
                    runner = (total, i, c, gap)
            new_metric[j] = best[0]
            chosen[j] = (best[1], best[2])
            gap = runner[0] - best[0]
            distance[j] = gap if best[3] is None else min(gap, best[3])
            self.candidate_spread = max(self.candidate_spread, best[0], runner[0])

        floor = min(new_metric)
        best_state = new_metric.index(floor)
        survivor = self.survivor
        self.survivor = [((survivor[i] << LANES) | NEW_WORD[j][c]) & SURVIVOR_MASK
                         for j, (i, c) in enumerate(chosen)]
        self.metric = [value - floor for value in new_metric]
        self.spread = max(self.spread, max(self.metric))
        self.best = best_state
        return min(distance[best_state], MARGIN_MAX)

    # Level adaptation

    def _adaptation_sums(self):
        """Error sums of word count - 16 from the table of this clock."""
        target = len(self.records) - SUM_WORDS
        if target < 0 or self.count < SUM_WORDS:
            self.sums = None
            return
        record = self.records[target]
        bits = record["bits"]
        if bits is None:
            self.sums = None
            return
        previous = self.records[target - 1]["bits"] if target >= 1 else None
        tail = self.last_decided(previous)
        current = tuple((bits >> lane) & 1 for lane in range(LANES))
        history = tail + current
        sums = {}
        for step in range(LANES):
            if not record["usable"][step]:
                continue
            branch = BRANCH_OF.get(history[step : step + 4])
            if branch is None:
                continue
            sums[branch] = sums.get(branch, 0) + record["samples"][step] - self.levels[branch]
        self.sums = sums

    @staticmethod
    def last_decided(previous):
        if previous is None:
            return (0, 0, 0)
        return tuple((previous >> lane) & 1 for lane in range(1, LANES))

    def _adaptation_update(self, freeze):
        """Update with the sums formed at the previous word, then hand over."""
        sums, self.pending_sums = self.pending_sums, self.sums
        if sums is None or freeze or self.threshold == 0:
            return
        limit = 16 * self.threshold
        for branch, error in sums.items():
            total = self.accumulator[branch] + error
            if total >= limit:
                self.levels[branch] = min(self.levels[branch] + 1, LEVEL_MAX)
                total = 0
            elif total <= -limit:
                self.levels[branch] = max(self.levels[branch] - 1, LEVEL_MIN)
                total = 0
            self.accumulator[branch] = total


def run(equalized, cfg, freeze=False, pending=None):
    """Detect words of a stream of (clock, equalized BitWord) with a fixed freeze."""
    unit = Viterbi(cfg)
    unit.set_pending(pending if pending is not None else cfg)
    out = []
    for clock, word in equalized:
        out += unit.push(clock, word, freeze)
    return out, unit
