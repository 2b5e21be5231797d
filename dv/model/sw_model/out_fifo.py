"""Output FIFO and AXI4-Stream port, stepped per clock between pushed words."""

import dataclasses

DEPTH = 16


def read_ready(path):
    """ready.txt as a list of 0/1, one per stream clock."""
    with open(path) as handle:
        return [int(line.split()[0], 16) & 1 for line in handle if line.strip()]


class OutFifo:
    """sw_out_fifo from the first clock after rst_ni.

    ``ready`` gives tready per clock: None for always high, a list indexed by clock
    (high after its end), or a callable of the clock.
    """

    def __init__(self, ready=None):
        self.ready = ready
        self.entries = []
        self.lost = False
        self.dp_level = False
        self.dp_changes = []
        self.now = 0
        self.events = []

    def _ready(self, clock):
        if self.ready is None:
            return True
        if callable(self.ready):
            return bool(self.ready(clock))
        return bool(self.ready[clock]) if 0 <= clock < len(self.ready) else True

    def dp_reset(self, clock, level):
        """CTRL.DP_RESET level on dp_reset_i from this clock on."""
        self.dp_changes.append((clock, bool(level)))
        self.dp_changes.sort(key=lambda change: change[0])

    def _dp_at(self, clock):
        while self.dp_changes and self.dp_changes[0][0] <= clock:
            change, level = self.dp_changes.pop(0)
            if level and change < clock:
                self.lost = True
            self.dp_level = level
        return self.dp_level

    def _clock(self, clock, word, beats):
        held = len(self.entries)

        # Beat leaves when tvalid and tready
        if held and self._ready(clock):
            beats.append((clock, self.entries.pop(0)))

        # Arriving word, judged on the occupancy at the start of the clock
        if self._dp_at(clock):
            self.lost = True
        elif word is not None:
            if held < DEPTH:
                if self.lost:
                    user = dataclasses.replace(word.user, discontinuity=1)
                    word = dataclasses.replace(word, user=user)
                self.entries.append(word)
                self.lost = False
            else:
                self.lost = True
                self.events.append((clock + 1, "overflow", 1))

    def advance(self, clock):
        """Run the idle clocks before ``clock`` and return the beats they deliver."""
        beats = []
        while self.now < clock:
            self._clock(self.now, None, beats)
            self.now += 1
            if self.entries:
                continue

            # Empty and idle up to the next DP_RESET change, where only the level matters
            stop = clock
            if self.dp_changes:
                stop = min(stop, max(self.dp_changes[0][0], self.now))
            if self.now < stop:
                if self.dp_level:
                    self.lost = True
                self.now = stop
        return beats

    def push(self, clock, word):
        """in_valid_i high with ``word`` in ``clock``. Returns every beat up to that clock."""
        beats = self.advance(clock)
        self._clock(clock, word, beats)
        self.now = clock + 1
        return beats

    def drain(self, limit=1 << 20):
        """Idle clocks until the FIFO is empty or ``limit`` clocks have passed."""
        beats = []
        end = self.now + limit
        while self.entries and self.now < end:
            self._clock(self.now, None, beats)
            self.now += 1
        return beats

    def take_events(self):
        events, self.events = self.events, []
        return events


def run(words, ready=None, dp_changes=(), end_clock=None):
    """Words as (clock, OutWord) in clock order. Returns the beats as (clock, OutWord)."""
    fifo = OutFifo(ready)
    for clock, level in dp_changes:
        fifo.dp_reset(clock, level)
    beats = []
    for clock, word in words:
        beats += fifo.push(clock, word)
    if end_clock is not None:
        beats += fifo.advance(end_clock)
    beats += fifo.drain()
    return beats
