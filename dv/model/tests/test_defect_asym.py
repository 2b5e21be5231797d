"""Defect detector and asymmetry unit models against the examples and rules of their pages."""

import numpy as np

from sw_model import asym, defect, formats
from sw_model.framer import sd
from sw_model.words import BitWord, DecisionWord, DetectWord, SwitchTag


def bit_word(index, samples, tag=None):
    return BitWord(1, index, tuple(int(x) for x in samples), 0, tag or SwitchTag())


def defect_cfg(**fields):
    return formats.mode_cfg("BD4", **{f"defect__{name}": value for name, value in fields.items()})


# Defect detector


def test_envelope_decay_example():
    assert defect.follow(200 * 256, 20, 0, 2, True) == 200 * 256 - 11520


def test_full_dropout_seen_on_fifth_word():
    """Peak-to-peak 200, level 50, decay shift 2: (3/4)^k of the swing is below a quarter
    from the fifth word of zeros on."""
    unit = defect.Defect(defect_cfg(attack_shift=0, decay_shift=2, dropout_level=50,
                                    bright_level=0, pre_guard=0, post_guard=0))
    for number in range(40):
        unit.push(number, bit_word(4 * number, (100, -100, 100, -100)))
    states = [unit.push(40 + k, bit_word(160 + 4 * k, (0, 0, 0, 0)))[0][1] for k in range(6)]
    assert [s.start for s in states] == [0, 0, 0, 0, 1, 0]
    assert states[4].first == 160 + 16 and states[4].freeze == 1


def test_marks_follow_interval_rule():
    """Random dropouts and bright defects with bubbles of the index: every marked bit lies in
    [first - P, last + G] of a defect and every such bit is marked, with P clamped to 60."""
    rng = np.random.default_rng(5)
    pre, post = 255, 37
    unit = defect.Defect(defect_cfg(attack_shift=1, decay_shift=2, dropout_level=60,
                                    bright_level=150, pre_guard=pre, post_guard=post))
    words = 3000
    kind = np.zeros(words, dtype=int)
    for first in rng.choice(np.arange(40, words - 200), size=8, replace=False):
        kind[first : first + rng.integers(5, 125)] = rng.integers(1, 3)
    intervals, open_first, freeze, marked = [], None, [], set()
    line = 16
    for number in range(words + line):
        if number >= line:
            late = number - line
            mask = unit.mark(number, DetectWord(1, 4 * late, 0, 0, SwitchTag()))[0][1].erase
            marked |= {4 * late + lane for lane in range(4) if mask >> lane & 1}
        if number >= words:
            continue
        swing = 200 if kind[number] == 0 else 5
        samples = rng.integers(-swing, swing + 1, size=4)
        if kind[number] == 2:
            samples = samples + 300
        state = unit.push(number, bit_word(4 * number, np.clip(samples, -512, 511)))[0][1]
        freeze.append(state.freeze)
        if state.start:
            open_first = state.first
        if state.stop:
            intervals.append((open_first, state.last))
            open_first = None
    assert len(intervals) >= 4
    assert marked == defect.erased_bits(intervals, pre, post)
    # freeze is high exactly on the words that hold a defect or post-guard bit
    frozen = defect.erased_bits(intervals, 0, post)
    assert freeze == [int(any(4 * k + lane in frozen for lane in range(4))) for k in range(words)]


def test_later_defect_keeps_owed_guard():
    """The example of the defect page: a defect at bits 184 to 187 with G = 40, then a tagged
    word that sets G = 16 and a second defect at 192 to 199. Bits 200 to 227 stay erased."""
    fields = dict(attack_shift=0, decay_shift=0, dropout_level=50, dropout_hyst=0,
                  bright_level=0, pre_guard=0)
    unit = defect.Defect(defect_cfg(post_guard=40, **fields))
    unit.set_pending(defect_cfg(post_guard=16, **fields))
    clean, dark = (100, -100, 100, -100), (0, 0, 0, 0)
    states = []
    for number in range(64):
        samples = dark if number in (46, 48, 49) else clean
        tag = SwitchTag(1, 0, 1) if number == 48 else None
        states.append(unit.push(number, bit_word(4 * number, samples, tag))[0][1])
    marked = set()
    for number in range(64):
        mask = unit.mark(100 + number, DetectWord(1, 4 * number, 0, 0, SwitchTag()))[0][1].erase
        marked |= {4 * number + lane for lane in range(4) if mask >> lane & 1}
    assert [k for k, s in enumerate(states) if s.stop] == [47, 50]
    assert marked == set(range(184, 228))
    assert [k for k, s in enumerate(states) if s.freeze] == list(range(46, 57))


def test_zero_entry_never_reports():
    unit = defect.Defect(formats.mode_cfg("BD4", defect__dropout_level=0, defect__bright_level=0))
    states = [unit.push(k, bit_word(4 * k, (0, 0, 0, 0)))[0][1] for k in range(50)]
    assert not any(s.start or s.freeze for s in states)


# Asymmetry unit


def asym_cfg(**fields):
    return formats.mode_cfg("BD4", **{"asym__cross_shift": 0, **fields})


def test_baseline_step_example():
    unit = asym.Asym(asym_cfg(asym__baseline_shift=4))
    unit.decision(10, DecisionWord(valid=1, bits=0b1011))
    assert unit.accum_at(11) == 0 and unit.accum_at(12) == 8192


def test_baseline_freeze_and_off():
    unit = asym.Asym(asym_cfg(asym__baseline_shift=1))
    for clock in range(10):
        unit.decision(clock, DecisionWord(valid=1, bits=0b1111), freeze=clock >= 5)
    assert unit.accum_at(11) == 5 * 4 * (1 << 15)
    assert unit.baseline(11) == 10
    unit.load(20, asym_cfg(asym__baseline_shift=0))
    assert unit.accum_at(21) == 5 * 4 * (1 << 15) and unit.accum_at(22) == 0


def test_limit_equalizer_example():
    """L = 64, K = 0.25: the middle of a 2T pattern is lifted from 60 to 90, the middle of a
    long mark stays at 150."""
    cfg = asym_cfg(asym__baseline_shift=0, asym__limit_level=64, asym__boost=128,
                   detect__limit_eq_bypass=0)
    for samples, middle in (((-60, -60, 60, 60, -60, 0, 0, 0), 90),
                            ((150,) * 8, 150)):
        unit = asym.Asym(cfg)
        unit.push(0, bit_word(0, samples[:4]))
        out = unit.push(1, bit_word(4, samples[4:]))
        clock, corrected, limited = out[0]
        assert clock == 3
        assert corrected.sample == tuple(samples[:4])
        assert limited.sample[2] == middle


def test_limit_equalizer_bypass_and_tag():
    cfg = asym_cfg(asym__baseline_shift=0, asym__limit_level=64, asym__boost=128,
                   detect__limit_eq_bypass=0)
    bypass = asym_cfg(asym__baseline_shift=0, asym__limit_level=64, asym__boost=128,
                      detect__limit_eq_bypass=1)
    unit = asym.Asym(cfg)
    unit.set_pending(bypass)
    pattern = (-60, -60, 60, 60)
    out = []
    for k in range(4):
        tag = SwitchTag(active=1, lane=0, mode=1) if k == 2 else None
        out += unit.push(k, bit_word(4 * k, pattern, tag))
    assert out[1][2].sample != pattern
    assert out[2][2].sample == pattern


# Crossing term


def crossing_word(bits, crossings=(0, 0, 0, 0)):
    """A decision word whose samples are its crossings, as the detector sends on PR(a,b,b,a)."""
    return DecisionWord(valid=1, bits=bits, sample=tuple(crossings), crossing=tuple(crossings))


def test_crossing_example():
    """c = 6, PR(a,b,b,a), last lane-3 bit 0, bits 1100 in lane order and samples
    (9, 60, 3, -70): x = 9 + 3 and the step is 12 * 1024."""
    unit = asym.Asym(asym_cfg(asym__baseline_shift=0, asym__cross_shift=6, detect__target=1))
    unit.decision(10, crossing_word(0b0000, (-40, -40, -40, -40)), freeze=1)
    assert unit.accum_at(12) == 0
    unit.decision(11, crossing_word(0b0011, (9, 60, 3, -70)))
    assert unit.accum_at(13) == 12 * 1024


def test_crossing_with_digital_sum():
    """s = 4 and c = 6 add both terms: q = 0 for 1100, so only the crossing term is left,
    and bits 1101 add 8192 on top of theirs."""
    unit = asym.Asym(asym_cfg(asym__baseline_shift=4, asym__cross_shift=6, detect__target=1))
    unit.decision(10, crossing_word(0b0000), freeze=1)
    unit.decision(11, crossing_word(0b0011, (9, 60, 3, -70)))
    assert unit.accum_at(13) == 12 * 1024
    # Lane 3 of the last word is 0, so 1101 has transitions into lanes 0, 2 and 3
    unit.decision(12, crossing_word(0b1011, (5, 50, -20, -7)))
    assert unit.accum_at(14) == 12 * 1024 + 8192 + (5 - 20 - 7) * 1024


def test_crossing_aba_uses_word_crossings():
    """PR(a,b,a) takes the crossing of each transition lane from the word, which holds the
    mid-point of the bit before it, for lane 0 the lane-3 mid-point of the last word."""
    unit = asym.Asym(asym_cfg(asym__baseline_shift=0, asym__cross_shift=16, detect__target=0))
    unit.decision(0, crossing_word(0b1000, (0, 1, 2, 3)), freeze=1)
    unit.decision(1, DecisionWord(valid=1, bits=0b0110, sample=(100, 100, 100, 100),
                                  crossing=(17, -4, 6, 30)))
    # Falls into lane 0 (z = 17), rises into lane 1 (z = -4), falls into lane 3 (z = 30)
    assert unit.accum_at(3) == 17 - 4 + 30


def test_crossing_first_word_and_soft_reset():
    """No transition into lane 0 counts before the first decision word, nor after a soft
    reset."""
    cfg = asym_cfg(asym__baseline_shift=0, asym__cross_shift=16, detect__target=1)
    unit = asym.Asym(cfg)
    unit.decision(0, crossing_word(0b1111, (40, 50, 60, 70)))
    assert unit.accum_at(2) == 0
    unit.decision(1, crossing_word(0b0000, (-40, 50, 60, 70)))
    assert unit.accum_at(3) == -40
    unit.soft_reset(5)
    unit.load(6, cfg)
    unit.decision(8, crossing_word(0b1111, (40, 50, 60, 70)))
    assert unit.accum_at(10) == 0


def test_crossing_saturation():
    """At c = 1 one word of x = 2044 drives A to 2^25 - 1, and one of x = -2048 to -2^25.
    A field of 17 to 31 acts as 16."""
    high, low = (1 << 25) - 1, -(1 << 25)
    unit = asym.Asym(asym_cfg(asym__baseline_shift=0, asym__cross_shift=1, detect__target=1))
    unit.decision(0, crossing_word(0b1010), freeze=1)
    unit.decision(1, crossing_word(0b1010, (511,) * 4))
    assert unit.accum_at(3) == high and unit.baseline(3) == 511
    unit.decision(2, crossing_word(0b1010, (511,) * 4))
    assert unit.accum_at(4) == high
    unit.decision(3, crossing_word(0b1010, (-512,) * 4))
    assert unit.accum_at(5) == low and unit.baseline(5) == -512
    unit.decision(4, crossing_word(0b1010, (-512,) * 4))
    assert unit.accum_at(6) == low

    for field in (16, 17, 31):
        unit = asym.Asym(asym_cfg(asym__baseline_shift=0, asym__cross_shift=field,
                                  detect__target=1))
        unit.decision(0, crossing_word(0b1010), freeze=1)
        unit.decision(1, crossing_word(0b1010, (511,) * 4))
        assert unit.accum_at(3) == 2044


def test_crossing_keeps_loop_on():
    """With s = 0 and c != 0 the loop runs, and A returns to 0 only once both are 0."""
    unit = asym.Asym(asym_cfg(asym__baseline_shift=0, asym__cross_shift=10, detect__target=1))
    unit.decision(0, crossing_word(0b0000), freeze=1)
    unit.decision(1, crossing_word(0b0001, (64, 0, 0, 0)))
    assert unit.accum_at(3) == 64 * 64
    unit.load(3, asym_cfg(asym__baseline_shift=4, asym__cross_shift=0))
    assert unit.accum_at(5) == 64 * 64
    unit.load(6, asym_cfg(asym__baseline_shift=0, asym__cross_shift=0))
    assert unit.accum_at(7) == 64 * 64 and unit.accum_at(8) == 0


def test_crossing_waits_for_track():
    """Outside TRACK only the digital-sum term steps, and the word still leaves its lane-3 bit
    and mid-point for the next one."""
    unit = asym.Asym(asym_cfg(asym__baseline_shift=4, asym__cross_shift=6, detect__target=1))
    unit.decision(10, crossing_word(0b0000), freeze=1)
    unit.decision(11, crossing_word(0b1011, (9, 60, 3, -70)), track=False)
    assert unit.accum_at(13) == 8192

    # Lane 3 of 1101 is 1, so 0010 has transitions into lanes 0, 2 and 3
    unit.decision(12, crossing_word(0b0100, (-5, 7, 11, -40)), track=True)
    assert unit.accum_at(14) == 8192 - 8192 + (-5 + 11 - 40) * 1024

    # With s = 0 a word outside TRACK leaves A where it is
    unit = asym.Asym(asym_cfg(asym__baseline_shift=0, asym__cross_shift=6, detect__target=1))
    unit.decision(0, crossing_word(0b0000), track=False)
    unit.decision(1, crossing_word(0b0011, (9, 60, 3, -70)), track=False)
    assert unit.accum_at(3) == 0
    unit.decision(2, crossing_word(0b0011, (9, 60, 3, -70)), track=True)
    assert unit.accum_at(4) == (9 + 3) * 1024


def test_digital_sum_waits_for_phase_acq():
    """In FREQ_ACQ neither term steps. HOLD and PHASE_ACQ take the digital-sum term."""
    unit = asym.Asym(asym_cfg(asym__baseline_shift=4, asym__cross_shift=6, detect__target=1))
    unit.decision(10, crossing_word(0b0000), freeze=1)
    unit.decision(11, crossing_word(0b1011, (9, 60, 3, -70)), track=False, freq_acq=True)
    assert unit.accum_at(13) == 0
    unit.decision(12, crossing_word(0b1011, (9, 60, 3, -70)), track=False)
    assert unit.accum_at(14) == 8192

    # The word in FREQ_ACQ still leaves its lane-3 bit for the next crossing sum
    unit.decision(13, crossing_word(0b1011, (9, 60, 3, -70)), track=False, freq_acq=True)
    unit.decision(14, crossing_word(0b0100, (-5, 7, 11, -40)), track=True)
    assert unit.accum_at(16) == 8192 - 8192 + (-5 + 11 - 40) * 1024


def test_crossing_gate_follows_lock_state_at_top():
    """At the top level with s = 0 and c = 7, every decision word moves A by its own crossing
    sum when lock_state_o shows TRACK in its clock and leaves A alone otherwise. The word
    that takes the loop into TRACK and the one after it arrive before TRACK shows. A word
    after a baseline re-init of the lock-quality check also takes the DC term at the
    acquisition shift, except in FREQ_ACQ."""
    import gen_case
    from sw_model import timing_loop, top

    chan, config, ready, spec = gen_case.build("asym_pos_limit", "BD4", 72, 8_000)
    config.tables[0] = formats.mode_words("BD4", detect__limit_eq_bypass=0, asym__limit_level=64,
                                          asym__boost=64, asym__baseline_shift=0,
                                          asym__cross_shift=7)
    model = top.Top(config.lines(), ready)
    seen = []

    class Recorder(asym.Asym):
        def decision(self, clock, word, freeze=0, frozen_by_software=0, track=True,
                     freq_acq=False):
            # The unit steps A with the word one clock after it arrives
            before = self.accum_at(clock + 1)
            skipped = self.restart_clock == clock + 1 or (
                self.skip_before is not None and sd(word.index, self.skip_before) < 0)
            acquiring = self.acq_left > 0 and not skipped
            super().decision(clock, word, freeze, frozen_by_software, track, freq_acq)
            seen.append((clock, word, freeze or frozen_by_software, before, self.accum_at(clock + 2),
                         acquiring, skipped))

    original = asym.Asym
    asym.Asym = Recorder
    try:
        model.run(chan.valid, chan.adc)
    finally:
        asym.Asym = original
    assert seen

    # A transition into lane i takes the word's crossing of lane i
    last_bit = None
    stepped = 0
    acq_shift = formats.BASELINE_ACQ_SHIFT
    for clock, word, frozen, before, after, acquiring, skipped in seen:
        bits = [(word.bits >> lane) & 1 for lane in range(4)]
        crossing = sum(word.crossing[lane] for lane in range(4)
                       if (bits[lane - 1] if lane else last_bit) not in (None, bits[lane]))
        last_bit = bits[3]
        state = model.loop.lock_state(clock)
        track = state == timing_loop.TRACK
        expected = before + (crossing << 9 if track and not frozen and not skipped else 0)
        if acquiring and not frozen and state != timing_loop.FREQ_ACQ:
            expected += sum(2 * bit - 1 for bit in bits) << (16 - acq_shift)
        assert after == expected, (clock, track, crossing)
        stepped += track and crossing != 0

    # TRACK shows two clocks after the word that reached it
    entry = next(clock for clock, state in model.loop.states if state == timing_loop.TRACK)
    assert stepped > 100
    assert entry - 2 in [clock for clock, *_ in seen]
    assert all(after == 0 for clock, _, _, _, after, _, _ in seen if clock < entry)


def test_dropout_hysteresis_holds_flag():
    """Words whose swing wanders between 150 and 250 around a level of 192: without a band
    the flag toggles, with a band of 96 it rises once and falls only on clean data."""
    rng = np.random.default_rng(9)
    swings = [300] * 30 + list(rng.integers(75, 126, size=120)) + [300] * 30
    starts = {}
    for band in (0, 96):
        unit = defect.Defect(defect_cfg(attack_shift=0, decay_shift=0, dropout_level=192,
                                        dropout_hyst=band, bright_level=0, post_guard=0))
        states = [unit.push(k, bit_word(4 * k, (s, -s, s, -s)))[0][1] for k, s in enumerate(swings)]
        starts[band] = sum(s.start for s in states)
        if band:
            assert [s.active for s in states].index(1) >= 30
            assert not states[-1].active
    assert starts[0] > 10 and starts[96] == 1


def test_bright_hysteresis_band():
    """The bright flag rises above the level and falls only below the level minus the band."""
    unit = defect.Defect(defect_cfg(attack_shift=0, decay_shift=0, dropout_level=0,
                                    bright_level=128, bright_hyst=64, post_guard=0))
    bottoms = [-200, 140, 100, 70, 64, 63, 140]
    states = [unit.push(k, bit_word(4 * k, (b, b + 300, b, b + 300)))[0][1]
              for k, b in enumerate(bottoms)]
    assert [s.active for s in states] == [0, 1, 1, 1, 0, 0, 1]
