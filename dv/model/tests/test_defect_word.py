"""Word test and noise gate of the defect detector against the rules of the defect page."""

import pytest

from sw_model import defect, formats
from sw_model.words import BitWord, SwitchTag

# Six marks, a transition, six spaces and a transition, 16 samples so that every fourth word
# starts the pattern. Neighbours differ by at most 240 and no sample comes within 120 of zero.
PATTERN = [250] * 5 + [120, -120] + [-250] * 6 + [-120, 120, 250]
CLEAN_WORDS = 40


def recommended(**fields):
    """The recommended fields of every row but ARC."""
    return formats.mode_cfg("BD4", **{f"defect__{name}": value for name, value in fields.items()})


def clean(count):
    return [PATTERN[n % len(PATTERN)] for n in range(count)]


def run(samples, unit=None):
    """Push the samples four to a word from index 0 and return the defect states."""
    unit = unit or defect.Defect(recommended())
    states = []
    for number in range(len(samples) // 4):
        word = BitWord(1, 4 * number, tuple(samples[4 * number : 4 * number + 4]), 0, SwitchTag())
        states.append(unit.push(number, word)[0][1])
    return states


def defects(states):
    """(first, last) of every defect that ended."""
    spans, first = [], None
    for state in states:
        if state.start:
            first = state.first
        if state.stop:
            spans.append((first, state.last))
    return spans


# Quiet samples


def test_dropout_filling_one_word():
    samples = clean(4 * 80)
    start = 4 * CLEAN_WORDS
    samples[start : start + 4] = [x // 10 for x in samples[start : start + 4]]
    assert defects(run(samples)) == [(start, start + 3)]


def test_clean_pattern_is_never_flagged():
    states = run(clean(4 * 400))
    assert not any(state.start or state.freeze for state in states)


@pytest.mark.parametrize("lane", [0, 1, 2, 3])
def test_four_bit_dropout_at_each_lane(lane):
    """Two quiet samples in a row flag the word that holds the second, so a dropout that
    leaves one sample in the first word is seen on the word after."""
    samples = clean(4 * 80)
    start = 4 * CLEAN_WORDS + lane
    samples[start : start + 4] = [x // 10 for x in samples[start : start + 4]]
    word = 4 * CLEAN_WORDS
    expected = {0: (word, word + 3), 1: (word, word + 7), 2: (word, word + 7), 3: (word + 4, word + 7)}
    assert defects(run(samples)) == [expected[lane]]


def test_three_near_samples_in_a_row():
    """Q = 40 at the level of 168: three samples at 44 make a word quiet, two do not."""
    for count, expected in ((2, 0), (3, 1)):
        samples = clean(4 * 80)
        start = 4 * CLEAN_WORDS + 2
        samples[start : start + count] = [44] * count
        assert len(defects(run(samples))) == expected


def test_quiet_test_off_at_level_128():
    samples = clean(4 * 80)
    start = 4 * CLEAN_WORDS
    samples[start : start + 8] = [0] * 8
    assert defects(run(samples, defect.Defect(recommended(dropout_level=128)))) == []


# Lifted samples


def test_single_lifted_sample():
    """A sample above S + 384 flags its word alone, and one at 370 does not."""
    word = 4 * CLEAN_WORDS
    for value, expected in ((370, []), (420, [(word, word + 3)])):
        samples = clean(4 * 80)
        samples[word + 1] = value
        assert defects(run(samples)) == expected


def lifted_run(first, count, lift=480):
    """Clean data with samples lifted among the spaces, which run from sample 7 to 12 of
    word 40 on (word 41 lane 3 to word 43 lane 0)."""
    samples = clean(4 * 80)
    base = 4 * CLEAN_WORDS
    for position in range(base + first, base + first + count):
        samples[position] += lift
    return samples


def test_jump_onto_and_off_lifted_samples_inside_one_word():
    """Lanes 1 and 2 of word 42 are lifted from -250 to 230, below S + 384, so only the
    jumps of 480 onto and off them flag the word."""
    word = 4 * (CLEAN_WORDS + 2)
    assert defects(run(lifted_run(9, 2))) == [(word, word + 3)]


def test_jump_onto_and_off_lifted_word_across_boundaries():
    """A lifted word 42: the jump onto it is taken from lane 3 of word 41 and the jump off
    it by lane 0 of word 43, so words 42 and 43 are flagged."""
    word = 4 * (CLEAN_WORDS + 2)
    assert defects(run(lifted_run(8, 4))) == [(word, word + 7)]


def test_jump_must_exceed_band():
    """A jump of exactly H + 256 = 384 is no hit and 385 is."""
    word = 4 * (CLEAN_WORDS + 2)
    assert defects(run(lifted_run(9, 2, 384))) == []
    assert defects(run(lifted_run(9, 2, 385))) == [(word, word + 3)]


def test_lifted_pair_of_two_words():
    """Two words lifted by 420, neither sample above S + 384 nor jumping 384, where one
    reaches S + 352: the second word completes a lifted pair."""
    samples = clean(4 * 80)
    word = 4 * CLEAN_WORDS
    samples[word - 4 : word + 12] = ([-200, -100, 0, 100] + [200, 200, 210, 360] + [210, 200, 200, 210]
                                     + [150, 50, -100, -200])
    assert defects(run(samples)) == [(word + 4, word + 7)]


# Noise gate


def hits_at(words, total):
    samples = clean(4 * total)
    for number in words:
        samples[4 * number + 1] = 420
    return samples


def misses_at(words, samples, value=44):
    """A near miss on each word: lanes 1 and 2 at 44, inside the close band of 48 and outside
    the quiet band of 40, two in a row but not three."""
    for number in words:
        samples[4 * number + 1 : 4 * number + 3] = [value, value]
    return samples


def gate_levels(misses, total):
    """G before every word for a set of near-miss words on clean data, from the gate's rule."""
    level, armed, levels = 0, False, []
    for number in range(total):
        levels.append(level)
        level = level - (level >> defect.GATE_SHIFT) + (1024 if armed else 0)
        armed = number in misses
    return levels


def test_hits_never_shut_the_gate():
    """A lifted sample every 10 words: every one is flagged and G stays at 0."""
    hits = set(range(CLEAN_WORDS, CLEAN_WORDS + 300, 10))
    unit = defect.Defect(recommended())
    spans = defects(run(hits_at(hits, 400), unit))
    assert [first // 4 for first, _ in spans] == sorted(hits)
    assert unit.gate == 0


def test_defect_train_keeps_gate_open():
    """Dropouts of three words, 25 words apart, are each flagged from their first word to
    their last."""
    samples = clean(4 * 400)
    firsts = list(range(CLEAN_WORDS, 360, 25))
    for word in firsts:
        samples[4 * word : 4 * word + 12] = [x // 10 for x in samples[4 * word : 4 * word + 12]]
    spans = defects(run(samples))
    assert [first for first, _ in spans] == [4 * word for word in firsts]
    assert all(last >= first + 11 for first, last in spans)


def test_near_misses_shut_gate_and_it_reopens():
    """Near misses every 20 words: G passes 1536 with the second, one word after it, so a
    hit is held back until G has leaked below 1536 again."""
    misses = list(range(CLEAN_WORDS, CLEAN_WORDS + 200, 20))
    levels = gate_levels(set(misses), 2000)
    shut = next(number for number in range(2000) if levels[number] >= 1536)
    assert shut == misses[1] + 2
    reopen = next(number for number in range(misses[-1] + 2, 2000) if levels[number] < 1536)
    assert reopen - misses[-1] > 300

    unit = defect.Defect(recommended())
    run(misses_at(misses, clean(4 * (misses[-1] + 10))), unit)
    assert unit.gate == levels[misses[-1] + 10]
    for probe, flagged in ((reopen - 1, False), (reopen, True)):
        samples = misses_at(misses, hits_at({probe}, probe + 10))
        spans = defects(run(samples))
        assert (probe * 4 in [first for first, _ in spans]) == flagged


def test_near_miss_beside_hit_is_not_counted():
    """A near miss in the word before or after a hit is part of the defect's edge and
    leaves G at 0. The same near misses alone shut the gate."""
    for offset in (-1, 1):
        hits = set(range(CLEAN_WORDS, CLEAN_WORDS + 200, 20))
        unit = defect.Defect(recommended())
        samples = misses_at([word + offset for word in hits], hits_at(hits, 260))
        spans = defects(run(samples, unit))
        assert unit.gate == 0
        assert len(spans) == len(hits)
    unit = defect.Defect(recommended())
    run(misses_at(range(CLEAN_WORDS, CLEAN_WORDS + 200, 20), clean(4 * 260)), unit)
    assert unit.gate >= 1536


def test_archive_close_band():
    """At the archive level Q = 16, so the close band is 18: two samples at 17 are a near
    miss and two at 19 are not."""
    for value, counted in ((17, True), (19, False)):
        unit = defect.Defect(recommended(dropout_level=ARCHIVE_LEVEL))
        run(misses_at(range(CLEAN_WORDS, CLEAN_WORDS + 60, 20), clean(4 * 120), value), unit)
        assert (unit.gate > 0) == counted


def test_gate_bound():
    """A near miss on every word drives G to its fixed point of 2^19 and no further."""
    unit = defect.Defect(recommended())
    words = range(CLEAN_WORDS, 12_000, 2)
    run(misses_at(words, clean(4 * 12_010)), unit)
    assert unit.gate <= 1 << 19


# Reset and the words after it


# Fresh lanes of the bit words after a reset: bits 0 to 14 reach the zero history at every rate
RESET_FRESH = (0xF, 0xF, 0xF, 0x7)


def fresh_word(index, samples, fresh):
    return BitWord(1, index, tuple(samples), 0, SwitchTag(), fresh)


def settle(unit, clock=0, index=0, samples=(250, 250, -250, -250)):
    """The fresh words after a reset, which the word test does not judge."""
    for number, fresh in enumerate(RESET_FRESH):
        unit.push(clock + number, fresh_word(index + 4 * number, samples, fresh))
    return clock + len(RESET_FRESH), index + 4 * len(RESET_FRESH)


def test_zero_history_after_reset_is_not_judged():
    """After a reset the first words are built from the zeros of the front-end and
    interpolator history and arrive fresh. Four words of zeros give no defect, and the fifth,
    which starts with two more, is not paired with the fourth."""
    unit = defect.Defect(recommended())
    states = [unit.push(number, fresh_word(4 * number, (0, 0, 0, 0), fresh))[0][1]
              for number, fresh in enumerate(RESET_FRESH)]
    assert not any(state.start or state.freeze for state in states)
    assert unit.gate == 0
    fifth = unit.push(4, BitWord(1, 16, (0, 250, 250, 250), 0, SwitchTag()))[0][1]
    assert not fifth.start
    sixth = unit.push(5, BitWord(1, 20, (0, 0, 250, 250), 0, SwitchTag()))[0][1]
    assert sixth.start and sixth.first == 20


def test_soft_reset_forgets_word_before_and_gate():
    """Before the reset the gate is shut and the last word ends on a quiet sample. After it
    and its four unjudged words, the first word's quiet lane 0 has no partner, and the first
    hit is flagged."""
    misses = list(range(CLEAN_WORDS, CLEAN_WORDS + 200, 20))
    unit = defect.Defect(recommended())
    samples = misses_at(misses, clean(4 * (CLEAN_WORDS + 200)))
    samples[-4:] = [250, 120, 400, 0]
    run(samples, unit)
    assert unit.gate >= 1536

    unit.soft_reset(10_000)
    unit.load(10_000, recommended())
    assert (unit.reference, unit.gate, unit.armed, unit.before) == (0, 0, False, None)
    clock, index = settle(unit, 10_001)
    first = unit.push(clock, BitWord(1, index, (-10, 250, 120, -120), 0, SwitchTag()))[0][1]
    assert not first.start and not unit.hit
    again = unit.push(clock + 1, BitWord(1, index + 4, (250, 420, 250, 120), 0, SwitchTag()))[0][1]
    assert again.start and again.first == index + 4


def test_first_word_after_reset_takes_no_jump():
    """Without a judged word before, a first judged word that starts 500 below the last
    settling word is no hit, and the same word after a judged one at +250 is."""
    unit = defect.Defect(recommended())
    clock, index = settle(unit, samples=(250, 250, 250, 250))
    assert not unit.push(clock, BitWord(1, index, (-250, -250, -250, -250), 0, SwitchTag()))[0][1].start
    unit = defect.Defect(recommended())
    clock, index = settle(unit)
    unit.push(clock, BitWord(1, index, (250, 250, 250, 250), 0, SwitchTag()))
    assert unit.push(clock + 1, BitWord(1, index + 4, (-250, -250, -250, -250), 0,
                                        SwitchTag()))[0][1].start


# Flat runs

# Runs of twelve at the long-run level of 330 with one-sample transitions, seven words long
LONG_PATTERN = [330] * 12 + [165, -165] + [-330] * 12 + [-165, 165]
ARCHIVE_LEVEL = 144


def clean_long(count):
    return [LONG_PATTERN[n % len(LONG_PATTERN)] for n in range(count)]


def first_word(samples, level=168):
    """Word test of the first judged word after a reset, where S is still within a few
    fraction LSBs of 0."""
    unit = defect.Defect(recommended(dropout_level=level))
    clock, index = settle(unit)
    assert abs(unit.reference) < 16
    unit.push(clock, BitWord(1, index, tuple(samples), 0, SwitchTag()))
    return unit.hit


@pytest.mark.parametrize("sign", [1, -1])
def test_dropout_over_long_run_at_archive_level(sign):
    """A dropout to a tenth over a run of marks or spaces, at Q = 16. Its samples lie 31 to 36
    from S, outside the near band of 24, and only the flat run within 56 sees them. Word 70
    holds two of them and words 71 and 72 a run of three."""
    samples = clean_long(4 * 140)
    start = 4 * 70 + 2
    samples[start : start + 8] = [sign * x for x in (34, 31, 35, 33, 36, 32, 34, 35)]
    assert defects(run(samples, defect.Defect(recommended(dropout_level=ARCHIVE_LEVEL)))) == [(284, 291)]


def test_dropout_with_large_steps_is_not_flat():
    """The same dropout with steps of 16 between its samples is left to the envelopes."""
    samples = clean_long(4 * 140)
    start = 4 * 70 + 2
    samples[start : start + 8] = [26, 42, 26, 42, 26, 42, 26, 42]
    assert defects(run(samples, defect.Defect(recommended(dropout_level=ARCHIVE_LEVEL)))) == []


@pytest.mark.parametrize("level", [ARCHIVE_LEVEL, 168])
def test_clean_long_runs_are_never_flagged(level):
    states = run(clean_long(4 * 700), defect.Defect(recommended(dropout_level=level)))
    assert not any(state.start or state.freeze for state in states)


def test_transition_through_reference_is_not_flat():
    """At Q = 40 a transition in steps of 75 has three low-lying samples in a row, 75, 0
    and -75, but only 0 is quiet and none of the steps is flat."""
    samples = clean(4 * 80)
    start = 4 * CLEAN_WORDS + 1
    samples[start - 1 : start + 6] = [250, 150, 75, 0, -75, -150, -250]
    assert defects(run(samples)) == []


@pytest.mark.parametrize("samples, hit", [
    ((79, 64, 79, 300), True),
    ((-79, -64, -79, -300), True),
    ((80, 80, 80, 300), False),
    ((79, 63, 79, 300), False),
    ((300, 70, 70, 70), True),
])
def test_flat_run_edges(samples, hit):
    """Low-lying is below 80 at Q = 40 and flat is a step below 16, on a first word where S
    is 0. No sample is near, so only the flat run can hit."""
    assert first_word(samples) == hit


@pytest.mark.parametrize("offset", [-2, -1, 0, 1])
def test_flat_run_across_boundary(offset):
    """Three samples at about 61 starting at lanes 2 and 3 of word 39 or lanes 0 and 1 of
    word 40: the word that holds the third one is flagged, always word 40."""
    samples = clean(4 * 80)
    start = 4 * CLEAN_WORDS + offset
    samples[start : start + 3] = [60, 62, 61]
    word = 4 * CLEAN_WORDS
    assert defects(run(samples)) == [(word, word + 3)]


def test_flags_before_keep_their_own_fields():
    """Lanes 2 and 3 of a word at the archive level are not low-lying at 70, and they stay
    so for the next word, which runs at 168 where 70 would be."""
    unit = defect.Defect(recommended(dropout_level=ARCHIVE_LEVEL))
    clock, index = settle(unit)
    unit.push(clock, BitWord(1, index, (200, 150, 70, 70), 0, SwitchTag()))
    unit.load(clock, recommended())
    unit.push(clock + 1, BitWord(1, index + 4, (70, 200, 250, 200), 0, SwitchTag()))
    assert not unit.hit

    unit = defect.Defect(recommended())
    clock, index = settle(unit)
    unit.push(clock, BitWord(1, index, (200, 150, 70, 70), 0, SwitchTag()))
    unit.push(clock + 1, BitWord(1, index + 4, (70, 200, 250, 200), 0, SwitchTag()))
    assert unit.hit


def test_soft_reset_forgets_flat_samples_before():
    """Two flat low-lying samples end the last word before a soft reset. The first word
    after it starts with a third, which makes no run, and the same words without the reset
    do."""
    words = [(200, 150, 60, 62), (61, 200, 250, 200)]
    unit = defect.Defect(recommended())
    clock, index = settle(unit)
    unit.push(clock, BitWord(1, index, words[0], 0, SwitchTag()))
    unit.soft_reset(clock + 1)
    unit.load(clock + 1, recommended())
    clock, index = settle(unit, clock + 2)
    unit.push(clock, BitWord(1, index, words[1], 0, SwitchTag()))
    assert not unit.hit

    unit = defect.Defect(recommended())
    clock, index = settle(unit)
    unit.push(clock, BitWord(1, index, words[0], 0, SwitchTag()))
    unit.push(clock + 1, BitWord(1, index + 4, words[1], 0, SwitchTag()))
    assert unit.hit


# Reference hold


def step_reference(reference, peak, bottom):
    return reference + ((((peak + bottom) >> 1) - reference) >> defect.REFERENCE_SHIFT)


def trace(samples, unit=None):
    """Push the samples four to a word and keep, per word, the envelopes and S before it, S
    after it and the defect state."""
    unit = unit or defect.Defect(recommended())
    rows = []
    for number in range(len(samples) // 4):
        before = (unit.peak, unit.bottom, unit.reference)
        word = BitWord(1, 4 * number, tuple(samples[4 * number : 4 * number + 4]), 0, SwitchTag())
        state = unit.push(number, word)[0][1]
        rows.append((before, unit.reference, state))
    return rows


def standing(peak, bottom, dropout=168, bright=128):
    return ((dropout != 0 and peak - bottom < dropout * defect.FRACTION)
            or (bright != 0 and bottom > bright * defect.FRACTION))


def check_reference(rows):
    """S follows its rule on every word, and the number of words on which it held."""
    held = 0
    for (peak, bottom, reference), after, _ in rows:
        if standing(peak, bottom):
            assert after == reference
            held += 1
        else:
            assert after == step_reference(reference, peak, bottom)
    return held


def last_freeze(rows):
    return max(number for number, row in enumerate(rows) if row[2].freeze)


def frozen_span(rows):
    """First and last frozen word, with freeze high on every word between them."""
    frozen = [number for number, row in enumerate(rows) if row[2].freeze]
    assert frozen == list(range(frozen[0], frozen[-1] + 1))
    return frozen[0], frozen[-1]


DEFECT_WORDS = 125  # 500 bits
AFTER_WORDS = 200


def test_reference_holds_in_long_bright_defect():
    """A 500-bit bright defect at half the amplitude lifted by 300. Were S to follow the
    lifted mid-point of 300 it would pass 250 by the end, and the clean marks after it
    would be quiet. Held, S stays near 0 and freeze falls within the post-guard of 64 bits
    plus the envelope's own release."""
    samples = clean(4 * CLEAN_WORDS)
    samples += [x // 2 + 300 for x in clean(4 * DEFECT_WORDS)]
    samples += clean(4 * AFTER_WORDS)
    rows = trace(samples)
    assert check_reference(rows) >= DEFECT_WORDS - 5
    end = CLEAN_WORDS + DEFECT_WORDS
    assert max(abs(after) for _, after, _ in rows) < 20 * defect.FRACTION
    assert last_freeze(rows) < end + 75
    assert frozen_span(rows) == (CLEAN_WORDS, last_freeze(rows))


def test_reference_holds_in_long_dropout():
    """A 500-bit dropout to a tenth with a DC step of -100 on it. S holds once the
    amplitude is below 168, so it ends where the clean signal left it."""
    samples = clean(4 * CLEAN_WORDS)
    samples += [x // 10 - 100 for x in clean(4 * DEFECT_WORDS)]
    samples += clean(4 * AFTER_WORDS)
    rows = trace(samples)
    assert check_reference(rows) >= DEFECT_WORDS - 10
    end = CLEAN_WORDS + DEFECT_WORDS
    assert abs(rows[end][0][2]) < 10 * defect.FRACTION
    assert last_freeze(rows) < end + 75
    assert frozen_span(rows) == (CLEAN_WORDS, last_freeze(rows))


def test_reference_follows_clean_data():
    """Clean data with a DC offset of 60 never holds S, which climbs towards 60."""
    rows = trace([x + 60 for x in clean(4 * 400)])
    assert check_reference(rows) == 0
    assert rows[-1][1] > 50 * defect.FRACTION
    assert not any(row[2].freeze for row in rows)


def settled_unit(samples, cfg, pending):
    unit = defect.Defect(cfg)
    unit.set_pending(pending)
    for number in range(len(samples) // 4):
        unit.push(number, BitWord(1, 4 * number, tuple(samples[4 * number : 4 * number + 4]), 0,
                                  SwitchTag()))
    return unit, len(samples) // 4


@pytest.mark.parametrize("working, tagged, held", [
    (168, 240, True),
    (240, 168, False),
    (240, 0, False),
])
def test_hold_takes_fields_of_word(working, tagged, held):
    """Envelopes settled at an amplitude of 200 with a DC offset of 60, which stand in a
    dropout at the level of 240 and not at 168. A tagged word brings the pending level, and
    that level decides whether S holds on the tagged word itself."""
    samples = [160, 160, -40, -40] * 60
    unit, number = settled_unit(samples, recommended(dropout_level=working),
                                recommended(dropout_level=tagged))
    peak, bottom, reference = unit.peak, unit.bottom, unit.reference
    assert 190 * defect.FRACTION < peak - bottom < 210 * defect.FRACTION
    assert step_reference(reference, peak, bottom) != reference
    unit.push(number, BitWord(1, 4 * number, (160, 160, 160, 160), 0, SwitchTag(1, 0, 1)))
    assert (unit.reference == reference) == held


def test_dropout_after_hit_is_flagged_whole():
    """A lifted sample, then a dropout over three words 100 words later. The lifted hit adds
    nothing to G, so all three words of the dropout are flagged."""
    total = CLEAN_WORDS + 140
    samples = hits_at({CLEAN_WORDS}, total)
    word = 4 * (CLEAN_WORDS + 100)
    samples[word : word + 12] = [x // 10 for x in samples[word : word + 12]]
    spans = defects(run(samples))
    assert spans[1:] == [(word, word + 11)]


def test_fresh_word_mid_stream():
    """A restart mid-stream sends a few fresh words. A fresh word of quiet samples is no hit
    and no near miss, and the first word after it is judged like a first word: its quiet
    lane 0 has no partner in the fresh word, while the same pair inside one word is a hit."""
    unit = defect.Defect(recommended())
    run(clean(4 * CLEAN_WORDS), unit)
    clock, index = CLEAN_WORDS, 4 * CLEAN_WORDS
    reference = unit.reference >> 8
    quiet = (reference, reference, reference, reference)
    state = unit.push(clock, fresh_word(index, quiet, 0x3))[0][1]
    assert not state.start and not unit.hit and not unit.armed
    state = unit.push(clock + 1, fresh_word(index + 4, (reference, 200, 100, 250), 0))[0][1]
    assert not state.start and not unit.hit
    state = unit.push(clock + 2, fresh_word(index + 8, (250, reference, reference, 250), 0))[0][1]
    assert unit.hit
