"""Adaptive six-state Viterbi detector, four trellis steps per equalized word."""

from collections import deque

from .lqc import ERROR_W, AdaptReinit, DetectorError, PendingReinit
from .words import DetectWord

LAT_WORDS = 14
LAT_CLOCKS = 2
MARGIN_WORDS = 2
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
# Word k's samples are summed at the arrival of word k + 15 and the level moves at the
# end of the clock of word k + 16
SUM_WORDS = 15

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
        self.words = deque()  # (clock, word) waiting for their decided bits
        self.decided = {}  # decided bit mask by word number
        self.records = {}  # per word number: samples and usable lanes
        self.errors = {}  # index -> DetectorError on error_o
        self.margins = deque()
        self.sums = None  # error sums formed in this clock
        self.pending_sums = None  # error sums waiting for the update at the end of the clock
        self.switch = None  # (words to wait, switch lane) of a remembered tag
        self.count = 0
        self.request = PendingReinit()
        self.initial = [0] * len(PATTERNS)

    def _load(self, cfg):
        self.levels = initial_levels(cfg.detect.target, cfg.detect.level_a, cfg.detect.level_b)
        self.initial = list(self.levels)
        self.accumulator = [0] * len(PATTERNS)
        self.threshold = cfg.vit.threshold
        # Samples that arrived before a load are never used for the adaptation
        for record in self.records.values():
            record[1] = (False,) * LANES
        self.sums = None
        self.pending_sums = None

    # Controls

    def load(self, clock, cfg, restart=False):
        """load_active, or switch_now with restart, in this clock. A load_active uses a
        pending re-init up and switch_now clears it."""
        self.loads.append((clock, cfg))
        self.request.clear(clock)

    def set_pending(self, cfg):
        self.pending_cfg = cfg

    def reinit(self, clock, request):
        """reinit_i in this clock."""
        self.request.offer(clock, request)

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
            self.switch = None
        # The first word after a reset has no word before it to decide the re-init from
        request = self.request.take(clock, word.index, allowed=self.count > 0)
        if request is not None and request.levels:
            self.levels = list(self.initial)
            self.accumulator = [0] * len(PATTERNS)
            for record in self.records.values():
                record[1] = (False,) * LANES
            self.sums = None
            self.pending_sums = None
        number = self.count
        usable = [True] * LANES
        tables = [self.levels] * LANES

        # A remembered switch takes effect at the sample of bit B, five lanes on
        switch_lane = None
        if self.switch is not None:
            wait, lane = self.switch
            if wait == 0:
                switch_lane = lane
                self.switch = None
            else:
                self.switch = (wait - 1, lane)
        if switch_lane is not None and self.pending_cfg is not None:
            new_levels = self._initial(self.pending_cfg)
            for lane in range(switch_lane, LANES):
                tables[lane] = new_levels
            usable = [lane >= switch_lane for lane in range(LANES)]

        margin = self._acs(word.sample, tables)
        self.margins.append(margin)
        if len(self.margins) > MARGIN_WORDS:
            self.events.append((clock + MARGIN_CLOCKS, "margin", self.margins.popleft()))

        # Sums of word number - 15 from this clock's table, then the update of word
        # number - 16 at the end of the clock
        self._adaptation_sums(number - SUM_WORDS)
        self._adaptation_update(freeze)

        if switch_lane is not None and self.pending_cfg is not None:
            self._load(self.pending_cfg)
        self.records[number] = [tuple(word.sample), tuple(usable), word.index]
        self.records.pop(number - SUM_WORDS - 1, None)
        if word.tag.active:
            lane = word.tag.lane + 1
            self.switch = (0, lane) if lane < LANES else (1, 0)

        # Read-out of the oldest survivor word of the best state, the bits of word
        # number - 12
        if number >= SURVIVOR_WORDS:
            self.decided[number - SURVIVOR_WORDS] = self.survivor[self.best] >> OLDEST_SHIFT
            self.decided.pop(number - SURVIVOR_WORDS - SUM_WORDS, None)
        self.count += 1

        self.words.append((clock, word))
        if len(self.words) > LAT_WORDS:
            _, old = self.words.popleft()
            bits = self.decided[number - LAT_WORDS]
            return [(clock + LAT_CLOCKS, DetectWord(1, old.index, bits, old.defect, old.tag))]
        return []

    @staticmethod
    def _initial(cfg):
        return initial_levels(cfg.detect.target, cfg.detect.level_a, cfg.detect.level_b)

    def _acs(self, samples, tables):
        metrics = [[branch_metric(samples[step], level) for level in tables[step]]
                   for step in range(LANES)]
        m0, m1, m2, m3 = metrics
        metric = self.metric
        new_metric = [0] * len(STATES)
        chosen = [None] * len(STATES)
        distance = [0] * len(STATES)
        highest = 0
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
                if total > highest:
                    highest = total
                if best is None or total < best[0]:
                    runner = best
                    best = (total, i, c, gap)
                elif runner is None or total < runner[0]:
                    runner = (total, i, c, gap)
            new_metric[j] = best[0]
            chosen[j] = (best[1], best[2])
            gap = runner[0] - best[0]
            distance[j] = gap if best[3] is None else min(gap, best[3])

        # Candidates are measured from the previous minimum, which is zero
        self.candidate_spread = max(self.candidate_spread, highest)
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

    def _adaptation_sums(self, k):
        """Error sums of the samples of word k from the table of this clock. Its four
        steps append the bits of words k - 2 (lanes 1 to 3) and k - 1."""
        self.sums = None
        if k not in self.records:
            return
        samples, usable, index = self.records[k]
        older, newer = self.decided.get(k - 2), self.decided.get(k - 1)
        # The branch error of decided word J leaves with the samples of index J + 4
        errors = [0] * LANES
        used = 0
        error_index = (index - LANES) & 0xFFFF
        if newer is None:
            return
        if k < 2 or older is None:
            self.errors[error_index] = DetectorError(1, error_index, tuple(errors), used)
            return
        history = tuple((older >> lane) & 1 for lane in range(1, LANES)) + tuple(
            (newer >> lane) & 1 for lane in range(LANES))
        sums = {}
        for step in range(LANES):
            if not usable[step]:
                continue
            branch = BRANCH_OF.get(history[step : step + 4])
            if branch is None:
                continue
            errors[step] = samples[step] - self.levels[branch]
            used |= 1 << step
            sums[branch] = sums.get(branch, 0) + samples[step] - self.levels[branch]
        self.errors[error_index] = DetectorError(1, error_index, tuple(errors), used)
        self.sums = sums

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


# Clock-level replay for the unit testbench

def advance(unit, clock):
    """Apply the loads of the clocks before this one, as the level table shows them."""
    while unit.loads and unit.loads[0][0] < clock:
        unit._load(unit.loads.pop(0)[1])
        unit.switch = None


def mode_fields(target, a, b, threshold):
    """Working-copy fields as records like regs.decode gives them."""
    from types import SimpleNamespace

    return SimpleNamespace(detect=SimpleNamespace(target=target, level_a=a, level_b=b),
                           vit=SimpleNamespace(threshold=threshold))


class DetectSelect:
    """Detector select: per lane the Viterbi or threshold bits as the working copy of
    DETECTOR says, with index, erasures and tag of the threshold copy."""

    def __init__(self):
        self.detector = 0

    def output(self, threshold, decided, pending_detector):
        """Combinational output for the two words of one clock, or None."""
        if threshold is None:
            return None
        vit_bits = decided.bits if decided is not None else 0
        bits = 0
        for lane in range(LANES):
            after = threshold.tag.active and lane >= threshold.tag.lane
            detector = pending_detector if after else self.detector
            bits |= (vit_bits if detector else threshold.bits) & (1 << lane)
        return DetectWord(1, threshold.index, bits, threshold.erase, threshold.tag), (threshold.bits ^ vit_bits) & 0xF

    def clock_edge(self, soft_reset, load_active, switch_now, threshold, active_detector, pending_detector):
        if soft_reset:
            self.detector = 0
        elif load_active:
            self.detector = active_detector
        elif switch_now:
            self.detector = pending_detector
        elif threshold is not None and threshold.tag.active:
            self.detector = pending_detector


def _tag(value):
    from .words import SwitchTag

    return SwitchTag(value >> 4, (value >> 2) & 3, value & 3)


def replay(stim_lines):
    """Expected lines of the unit testbench (detect_o, margin_o, the ten levels and the
    detector select's output with its disagreement mask, per clock) for a stim.txt of
    dv/units/viterbi, from this model."""
    from .words import BitWord

    unit, select = Viterbi(), DetectSelect()
    due, margins = {}, {}
    lines = []
    for clock, line in enumerate(stim_lines):
        fields = [int(value, 16) for value in line.split()]
        rst_n, soft_rst, load_active, switch_now = fields[0:4]
        active = mode_fields(*fields[4:8])
        active_detector = fields[8]
        pending = mode_fields(*fields[9:13])
        pending_detector = fields[13]
        level_freeze, defect_freeze, valid, index = fields[14:18]
        samples = tuple(value - 1024 if value & 0x200 else value for value in fields[18:22])
        defect, tag, thr_valid, thr_index, thr_bits, thr_erase, thr_tag = fields[22:29]
        threshold = DetectWord(1, thr_index, thr_bits, thr_erase, _tag(thr_tag)) if thr_valid else None
        request = None
        if len(fields) > 32 and fields[29]:
            request = AdaptReinit(1, fields[31], 0, fields[30], fields[32])

        advance(unit, clock)
        if not rst_n:
            unit, select = Viterbi(), DetectSelect()
            due, margins = {}, {}
            lines.append(" ".join(["0"] * 17 + ["0"] * 6))
            continue

        out = due.pop(clock, None)
        margin = margins.pop(clock, None)
        levels = list(unit.levels)
        chosen = select.output(threshold, out, pending_detector)

        if soft_rst:
            unit.soft_reset(clock)
            due, margins = {}, {}
        else:
            unit.set_pending(pending)
            if valid:
                word = BitWord(1, index, samples, defect, _tag(tag))
                for out_clock, word_out in unit.push(clock, word, bool(level_freeze or defect_freeze)):
                    due[out_clock] = word_out
                for out_clock, _, value in unit.take_events():
                    margins[out_clock] = value
            if load_active:
                unit.load(clock, active)
            elif switch_now:
                unit.load(clock, pending, restart=True)
            if request is not None:
                unit.reinit(clock, request)
        select.clock_edge(soft_rst, load_active, switch_now, threshold, active_detector, pending_detector)

        head = [0] * 5 if out is None else [1, out.index, out.bits, out.erase, out.tag.pack()]
        head += [0, 0] if margin is None else [1, margin]
        head += [level & 0x3FF for level in levels]
        if chosen is None:
            head += [0] * 6
        else:
            word_out, disagree = chosen
            head += [1, word_out.index, word_out.bits, word_out.erase, word_out.tag.pack(), disagree]
        lines.append(" ".join(f"{value:x}" for value in head))
    return lines
