"""The whole block from ADC words to AXI beats, stepped in global clock order."""

import heapq
from bisect import bisect_right
from dataclasses import replace
from pathlib import Path
from types import SimpleNamespace

import numpy as np

from . import (adeq, asym, defect, detect, framer, front_end, interp, lqc, out_fifo, qmon, regs,
               timing_loop, viterbi)
from .words import OutWord

# Stepping order of items due in the same clock, framer events and upstream units first.
# BIT is the interpolator's word, ASYM the corrected and limited pair, EQUALIZED the
# equalizer's output, VITERBI and THRESHOLD the two words at the detector select.
EVENT, BIT, DECISION, ASYM, EQUALIZED, VITERBI, THRESHOLD, DETECT, OUT = range(9)
NEVER = -(1 << 60)


class Timeline:
    """A level that changes at given clocks, read at any clock at or after the last change."""

    def __init__(self, value):
        self.clocks = [NEVER]
        self.values = [value]

    def set(self, clock, value):
        while self.clocks[-1] >= clock:
            self.clocks.pop()
            self.values.pop()
        if self.values and self.values[-1] == value:
            return
        self.clocks.append(clock)
        self.values.append(value)

    def __call__(self, clock):
        return self.values[bisect_right(self.clocks, clock) - 1]


class DetectorSelect:
    """Working copy of DETECT_CTRL.DETECTOR at the detector select, a register."""

    def __init__(self, cfg=None):
        self.copy = Timeline(cfg.detect.detector if cfg is not None else 0)
        self.pending_cfg = cfg
        self.loaded = set()

    def set_pending(self, cfg):
        self.pending_cfg = cfg

    def load(self, clock, cfg, restart=False):
        # load_active wins over switch_now, both over a tag in the same clock
        if clock in self.loaded and restart:
            return
        self.loaded.add(clock)
        self.copy.set(clock + 1, cfg.detect.detector)

    def soft_reset(self, clock):
        self.copy.set(clock + 1, 0)
        self.loaded = {item for item in self.loaded if item > clock}

    def select(self, clock, threshold, decided):
        """Output word and disagreement mask of the two words of this clock."""
        old = self.copy(clock)
        new = self.pending_cfg.detect.detector if self.pending_cfg is not None else old
        bits = 0
        for lane in range(4):
            after = threshold.tag.active and lane >= threshold.tag.lane
            source = decided.bits if (new if after else old) else threshold.bits
            bits |= source & (1 << lane)
        if threshold.tag.active and clock not in self.loaded:
            self.copy.set(clock + 1, new)
        return replace(threshold, bits=bits), (threshold.bits ^ decided.bits) & 0xF


def read_adc(path):
    table = np.loadtxt(path, dtype=np.int64, converters=lambda text: int(text, 16), ndmin=2)
    return table[:, 0].astype(bool), table[:, 1:5].astype(np.uint8)


def write_adc(path, valid, codes):
    with open(path, "w") as out:
        for flag, word in zip(valid, codes):
            out.write(f"{int(flag)} {word[0]:02x} {word[1]:02x} {word[2]:02x} {word[3]:02x}\n")


def global_address(name):
    return regs.GLOBALS[name] if name in regs.GLOBALS else regs.MONITOR[name]


class Top:
    """One test case: config.txt applied as the testbench does, then the ADC stream."""

    def __init__(self, config_lines, ready=None):
        self.config = regs.Config.parse(config_lines)
        self.registers = regs.RegisterFile()
        self.ready = ready
        self.trace = SimpleNamespace(lock=[], nco=[], events=[], beats=[], disagreements=0,
                                     decisions=[])
        self.monitor = qmon.QualityMonitor()
        self.trace.rll_corrections = 0
        self.registers.forward = self._monitor_access
        self.access_clock = -(1 << 20)
        self._setup()

    # Register programming

    def _write(self, name_or_addr, value):
        addr = global_address(name_or_addr) if isinstance(name_or_addr, str) else name_or_addr
        return self.registers.step(regs.Access(True, addr, value, 0xF))

    def _setup(self):
        """DP_RESET is held around the table, as the testbench programs it."""
        self._write("CTRL", 1)
        for op in self.config.setup:
            if op[0] == "MODE":
                _, mode, word, value = op
                self._write(regs.MODE_BASE + mode * regs.MODE_STRIDE + 4 * word, value)
            else:
                self._write(op[1], op[2])
        self._write("CTRL", 0)

    # Stream

    def run(self, valid, codes, tail=4096):
        valid = np.asarray(valid, dtype=bool)
        codes = np.asarray(codes, dtype=np.uint8)
        rf = self.registers
        active = rf.cfg_active()

        self.fe = front_end.FrontEnd(valid, codes, [front_end.Segment(0, valid.size + tail, active.fe)])
        self.interp = interp.Interp(active)
        self.asym = asym.Asym(active)
        self.defect = defect.Defect(active)
        self.detect = detect.Detect(active)
        self.loop = timing_loop.TimingLoop(active)
        self.equalizer = adeq.AdaptiveEqualizer(active)
        self.viterbi = viterbi.Viterbi(active)
        self.select = DetectorSelect(active)
        self.framer = framer.Framer(active, verdicts=True)
        self.check = lqc.QualityCheck(active)
        self.fifo = out_fifo.OutFifo(self.ready)
        self.units = (self.interp, self.asym, self.defect, self.detect, self.loop, self.equalizer,
                      self.viterbi, self.select, self.framer, self.check)
        self.asym.envelope_mid = self.defect.envelope_mid
        self.trace.missing_residuals = 0
        self.adapt = Timeline(rf.adapt_ctrl)
        self.defect_state = Timeline(defect.DefectState())
        self.decided = {}
        self.defect_marks = {}
        self.fe_switch_clock = None
        self._set_pending()

        self.heap = []
        self.sequence = 0
        self.resets = []  # (rise, fall) clocks of soft_rst_i
        self.switches = []  # clocks of switch_now
        self.beats = []
        self.end = valid.size + tail

        # DP_RESET was held during the setup, which the framer and the FIFO both remember.
        # The registers refuse to release it when the active entry breaks a joint rule.
        self.framer.soft_reset(-1)
        self.fifo.now = -1
        self.fifo.dp_reset(-1, 1)
        if rf.dp_reset:
            self.resets.append((-1, self.end))
        else:
            self.fifo.dp_reset(0, 0)

        # A timed write has its setup phase in its clock and its access phase in the next,
        # so the registers show it two clocks later
        timed = [(clock + 2, name, value) for clock, name, value in self.config.timed]
        consumed = -1
        while True:
            position = self.fe.words_after(consumed)
            clock = self._next_clock(position, timed)
            if clock is None:
                break
            if timed and timed[0][0] == clock:
                _, name, value = timed.pop(0)
                self._timed_write(clock, name, value)
                continue
            if self.heap and self.heap[0][0] == clock and (
                position >= len(self.fe.clocks) or self.fe.clocks[position] > clock
            ):
                self._deliver(*heapq.heappop(self.heap))
                continue
            sample_clock, word = self.fe.word(position)
            consumed = sample_clock
            if self._in_reset(sample_clock):
                continue
            self.monitor.tap(sample_clock, qmon.TAP_FRONT_END, qmon.sample_word(word.sample))
            self._schedule(self.interp.push(sample_clock, word), BIT, sample_clock)
            self._interp_events()

        self.beats += self.fifo.drain()
        self.trace.beats = self.beats
        self._monitor_finish(valid, codes)
        return [word for _, word in self.beats]

    def _next_clock(self, position, timed):
        candidates = []
        if position < len(self.fe.clocks):
            candidates.append(int(self.fe.clocks[position]))
        if self.heap:
            candidates.append(self.heap[0][0])
        if timed:
            candidates.append(timed[0][0])
        return min(candidates) if candidates else None

    def _schedule(self, items, kind, created):
        for clock, word in items:
            self.sequence += 1
            heapq.heappush(self.heap, (clock, kind, self.sequence, word, created))

    def _in_reset(self, clock):
        return any(rise <= clock < fall for rise, fall in self.resets)

    def _alive(self, kind, created, clock):
        """A word made before a soft reset rose and due after it was dropped by the reset.

        A command switch also empties the framer, so its words and events made before
        switch_now and due after it are lost.
        """
        if self._in_reset(clock):
            return False
        if kind in (EVENT, OUT) and any(created <= switch < clock for switch in self.switches):
            return False
        return not any(created < rise <= clock for rise, _ in self.resets)

    def _deliver(self, clock, kind, _, word, created):
        if not self._alive(kind, created, clock):
            # The defect detector's output is a register, so its word in the first clock of
            # a soft reset is still on the port, and the monitor, outside the soft reset,
            # takes it. The framer ignores it.
            if kind == DETECT and any(rise == clock > created for rise, _ in self.resets):
                self.monitor.detect(clock, word.index, word.bits, word.erase)
            return
        if kind == EVENT:
            self._framer_event(clock, *word)
        elif kind == BIT:
            self.monitor.tap(clock, qmon.TAP_INTERP, qmon.sample_word(word.sample))
            self._bit_word(clock, word)
        elif kind == ASYM:
            corrected, limited = word
            self._schedule(self.detect.push(clock, limited), DECISION, clock)
            freeze = bool(self.adapt(clock) & regs.ADAPT_TAP_FREEZE) or self._freeze(clock)
            self._schedule(self.equalizer.push(clock, corrected, freeze), EQUALIZED, clock)
        elif kind == DECISION:
            self._decision(clock, word)
        elif kind == EQUALIZED:
            self.monitor.tap(clock, qmon.TAP_EQUALIZER, qmon.sample_word(word.sample))
            freeze = bool(self.adapt(clock) & regs.ADAPT_LEVEL_FREEZE) or self._freeze(clock)
            self._schedule(self.viterbi.push(clock, word, freeze), VITERBI, clock)
            for when, name, value in self.viterbi.take_events():
                if name == "margin":
                    self.monitor.margin(when, value)
        elif kind == VITERBI:
            self.decided[clock] = word
        elif kind == THRESHOLD:
            self._select(clock, word)
        elif kind == DETECT:
            self.monitor.detect(clock, word.index, word.bits, word.erase)
            self._quality(clock, word)
            word_kind = self.loop.word_kind(word.index)
            out = self.framer.push(
                clock,
                word,
                timing_loop.FREQ_ACQ if word_kind is None else word_kind,
                self.interp.nco_index(clock),
                self.registers.mode_ctrl(),
            )
            self._schedule(out, OUT, clock)
            events = [(when, (name, value)) for when, name, value in self.framer.take_events()]
            self._schedule(events, EVENT, clock)
        elif kind == OUT:
            self.beats += self.fifo.push(clock, word)

    # Data path between the interpolator and the framer

    def _freeze(self, clock):
        return bool(self.defect_state(clock).freeze)

    def _bit_word(self, clock, word):
        for state_clock, state in self.defect.push(clock, word):
            self.defect_state.set(state_clock, replace(state, start=0, stop=0))
            if state.start or state.stop:
                name = "defect_start" if state.start else "defect_end"
                self.trace.events.append((state_clock, name, (state.first, state.last)))
        for out_clock, corrected, limited in self.asym.push(clock, word):
            self._schedule([(out_clock, (corrected, limited))], ASYM, clock)

    def _decision(self, clock, word):
        word = self.detect.crossings(clock, word)
        self.trace.rll_corrections += detect.corrections(word)
        self.check.switch_word(clock, word.index)
        self.check.decision(word)
        freeze = self._freeze(clock)
        state = self.loop.lock_state(clock)
        self.asym.decision(clock, word, freeze, self.adapt(clock) & regs.ADAPT_BASELINE_FREEZE,
                           track=state == timing_loop.TRACK,
                           freq_acq=state == timing_loop.FREQ_ACQ)
        self.equalizer.reference(clock, word)
        self._schedule(self.detect.delay(clock, word, state), THRESHOLD, clock)
        for ctrl_clock, ctrl in self.loop.push(clock, word, int(freeze)):
            self.interp.nco_ctrl(ctrl_clock, ctrl)
            self.trace.nco.append((ctrl_clock, ctrl.freq, ctrl.kick))
        for event in self.loop.take_events():
            self.trace.events.append(event)

    def _select(self, clock, threshold):
        decided = self.decided.pop(clock, None)
        if decided is None or decided.index != threshold.index:
            raise RuntimeError(f"clock {clock}: threshold word {threshold.index} meets no Viterbi "
                               "word of the same index at the detector select")
        word, disagree = self.select.select(clock, threshold, decided)
        self.trace.disagreements += bin(disagree).count("1")
        marked = self.defect.mark(clock, word)
        for mark_clock, marked_word in marked:
            self.defect_marks[marked_word.index] = int(self.defect.last_mask != 0)
            self.loop.defect_mark(mark_clock, marked_word.index, self.defect.last_mask)
        self._schedule(marked, DETECT, clock)

    def _quality(self, clock, arrived):
        """sw_lqc on the framer-input word, after the defect marks. The check steps each word
        when the word CHECK_WORDS later arrives, where the Viterbi's branch error of the word
        has been formed. Its inputs are paired by index, and a missing error word means that
        its unit dropped it and the word uses no lane."""
        stepped = self.check.arrive(clock, arrived)
        if stepped is None:
            return
        word, flushes = stepped
        residual = self.loop.residuals.pop(word.index, None)
        if residual is None:
            self.trace.missing_residuals += 1
            residual = lqc.TimingResidual(1, word.index, timing_loop.FREQ_ACQ)
        self.trace.decisions.append((word.index, residual.lock_state, word.bits))
        adeq_error = self.equalizer.errors.pop(word.index, None)
        branch_error = self.viterbi.errors.pop(word.index, None)
        # The judge reads the freeze bit in the clock before its re-init request leaves
        frozen = bool(self.adapt(clock + lqc.VERDICT_CLOCKS - 1) & regs.ADAPT_BASELINE_FREEZE)
        verdict, reinit = self.check.push(clock, word, residual, adeq_error, branch_error,
                                          flushes, frozen, self.defect_marks.pop(word.index, 0))
        if verdict is not None:
            self._schedule([(verdict[0], ("verdict", verdict[1]))], EVENT, clock)
        if reinit is not None:
            self._schedule([(reinit[0], ("reinit", reinit[1]))], EVENT, clock)
        for event in self.check.take_events():
            self.trace.events.append(event)
            if event[1] == "quality_restart":
                self._schedule([(event[0], ("restart", 1))], EVENT, clock)

    # Side channels

    def _interp_events(self):
        for clock, name, value in self.interp.take_events():
            self.trace.events.append((clock, name, value))
            if name == "fe_switch":
                self.fe_switch_clock = clock
                self.fe.fe_switch(clock, self.registers.cfg_pending().fe)
            elif name == "switch_ack":
                self.framer.switch_ack(clock)

    def _framer_event(self, clock, name, value):
        if name == "verdict":
            self.framer.verdict(clock, value)
            return
        if name == "reinit":
            for unit in (self.asym, self.equalizer, self.viterbi):
                unit.reinit(clock, value)
            return
        if name == "restart":
            self.loop.restart(clock)
            return
        self.trace.events.append((clock, name, value))
        if name == "sync":
            self.loop.sync(clock, value)
        elif name == "frame_lost":
            self.loop.frame_lost(clock)
        elif name == "switch_req":
            self.interp.switch_req(clock, value)
        elif name == "switch_done":
            self.registers.step(events={"switch_done": 1})
            self.fe_switch_clock = None
            self._set_pending()

    def _set_pending(self):
        pending = self.registers.cfg_pending()
        for unit in self.units:
            unit.set_pending(pending)

    def _timed_write(self, start, name, value):
        rf = self.registers
        was_reset = rf.dp_reset
        self.access_clock = start - 1
        # The registers see the front end's switch pulse one clock after it, so a pulse in
        # the access phase of this write is too late for it
        rf.front_end_passed = self.fe_switch_clock is not None and self.fe_switch_clock < start - 1
        self._write(name, value)
        self.adapt.set(start, rf.adapt_ctrl)
        if rf.dp_reset and not was_reset:
            self.resets.append((start, self.end))
            self.fe.soft_reset(start)
            for unit in self.units:
                unit.soft_reset(start)
            self.trace.nco = [item for item in self.trace.nco if item[0] <= start]
            self.defect_state.set(start + 1, defect.DefectState())
            self.defect_marks = {}
            self.fe_switch_clock = None
            self.fifo.dp_reset(start, 1)
        if rf.load_active:
            rise, _ = self.resets[-1]
            self.resets[-1] = (rise, start)
            self.fifo.dp_reset(start, 0)
            active = rf.cfg_active()
            self.fe.restart(start, active.fe)
            for unit in self.units:
                unit.load(start, active)
        if rf.switch_now:
            self.switches.append(start)
            pending = rf.cfg_pending()
            self.fe.restart(start, pending.fe)
            for unit in self.units:
                unit.load(start, pending, restart=True)
        self._set_pending()


    # Quality monitor

    def _monitor_access(self, access):
        """An access forwarded by the registers. The monitor sees it one clock after the
        access phase of the write begins. Setup lines come before the stream, four clocks
        apart."""
        clock = self.access_clock + regs.MONITOR_DELAY
        self.access_clock += 2 + regs.MONITOR_WAIT_STATES
        self.monitor.access(clock, access.write, access.addr, access.data, access.strb)
        return 0, False

    def _monitor_finish(self, valid, codes):
        """Tap 0, the event pulses and the phase errors, then the replay of the monitor."""
        for clock in np.flatnonzero(valid):
            if not self._in_reset(int(clock)):
                self.monitor.tap(int(clock), qmon.TAP_ADC, qmon.adc_word(codes[clock]))
        for clock, name, _ in self.trace.events:
            if name in ("defect_start", "lock_lost", "slip"):
                self.monitor.event(clock, name)
        for clock, error in self.loop.phase_errors.items():
            self.monitor.phase_error(clock, error)
        self.monitor.run()


def run_case(directory, write=True):
    directory = Path(directory)
    lines = (directory / "config.txt").read_text().splitlines()
    ready_path = directory / "ready.txt"
    ready = out_fifo.read_ready(ready_path) if ready_path.exists() else None
    valid, codes = read_adc(directory / "adc.txt")
    top = Top(lines, ready)
    words = top.run(valid, codes)
    if write:
        with open(directory / "expect.txt", "w") as out:
            for word in words:
                out.write(word.expect_line() + "\n")
        (directory / "reads.txt").write_text("\n".join(monitor_reads(top, valid, codes)) + "\n")
        write_decisions(directory / "decisions.txt", top.trace.decisions)
    return top, words


def write_decisions(path, decisions):
    """Framer-input words: lane-0 index, the lock state with which the timing loop processed
    the word, and its bits."""
    with open(path, "w") as out:
        for index, state, bits in decisions:
            out.write(f"{index:04x} {state} {bits:x}\n")


def read_decisions(path):
    with open(path) as handle:
        return [tuple(int(field, 16) for field in line.split()) for line in handle if line.strip()]


def read_expect(path):
    with open(path) as handle:
        return [OutWord.from_line(line) for line in handle if line.strip()]


# Counters and interrupt bits fed by the events of one run
EVENT_COUNTERS = {"CNT_SYNC_FOUND": "sync_found", "CNT_SYNC_INSERTED": "sync_inserted",
                  "CNT_SLIP": "slip", "CNT_FRAME_LOST": "frame_lost", "CNT_LOCK_LOST": "lock_lost",
                  "CNT_DEFECT": "defect_start", "CNT_QUALITY_FAIL": "quality_fail",
                  "CNT_QUALITY_REINIT": "quality_reinit",
                  "CNT_QUALITY_RESTART": "quality_restart", "CNT_ACQ_RESTART": "acq_restart"}
EVENT_IRQS = {"lock_acquired": "lock_acquired", "lock_lost": "lock_lost",
              "hold_expired": "hold_expired", "sync_inserted": "sync_inserted",
              "frame_lost": "frame_lost", "slip": "slip", "defect_start": "defect_start",
              "defect_end": "defect_end", "clamp": "nco_clamp", "quality_fail": "quality_fail",
              "quality_restart": "quality_restart", "acq_restart": "acq_restart"}


def counter_values(top, valid, codes):
    """Settled values of the global counters and IRQ_STATUS after one run."""
    names = [name for _, name, _ in top.trace.events]
    # A bubble after the stream brings in the registered clip count of its last word
    clips = front_end.clip_counts(np.append(valid, False), np.vstack([codes, codes[-1:]]))
    clipped = sum(int(clips[clock]) for clock in np.flatnonzero(clips) if not top._in_reset(int(clock) - 1))
    overflows = sum(1 for _, name, _ in top.fifo.events if name == "overflow")
    values = {counter: names.count(event) for counter, event in EVENT_COUNTERS.items()}
    values.update(CNT_FIFO_OVERFLOW=overflows, CNT_ADC_CLIP=clipped,
                  CNT_RLL_CORR=top.trace.rll_corrections, CNT_VIT_DIS=top.trace.disagreements)
    status = top.registers.irq_status
    for event, source in EVENT_IRQS.items():
        if event in names:
            status |= 1 << regs.IRQ_BITS[source]
    if overflows:
        status |= 1 << regs.IRQ_BITS["fifo_overflow"]
    if clipped:
        status |= 1 << regs.IRQ_BITS["adc_clip"]
    if top.monitor.done_pulses:
        status |= 1 << regs.IRQ_BITS["capture_done"]
    return values, status


def monitor_reads(top, valid, codes):
    """Read-back lines of the settled monitor, counters and interrupt status, for the
    testbench's +reads check. A wide counter reads _LO first, which loads the _HI snapshot."""
    reads = top.monitor.final_reads()
    values, status = counter_values(top, valid, codes)
    for counter, value in values.items():
        if counter in regs.WIDE_COUNTERS:
            reads.append((regs.GLOBALS[f"{counter}_LO"], value & 0xFFFF_FFFF, 0xFFFF_FFFF, 0))
            reads.append((regs.GLOBALS[f"{counter}_HI"], value >> 32, 0xFFFF_FFFF, 0))
        else:
            reads.append((regs.GLOBALS[counter], value, 0xFFFF_FFFF, 0))
    if not any(name == "IRQ_STATUS" for _, name, _ in top.config.timed):
        reads.append((regs.GLOBALS["IRQ_STATUS"], status, regs.IRQ_MASK, 0))
    lines = [f"READ {addr:04x} {value:08x} {mask:08x} {error}" for addr, value, mask, error in reads]
    for write, addr, value, error in qmon.QualityMonitor.refused_accesses():
        lines.append(f"{'WRITE' if write else 'READ'} {addr:04x} {value:08x} 00000000 {error}")
    return lines

