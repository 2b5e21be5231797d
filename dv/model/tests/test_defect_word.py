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


def gate_levels(hits, total):
    """G before every word for a set of hit words, from the gate's rule."""
    level, since, levels = 0, 16, []
    for number in range(total):
        levels.append(level)
        hit = number in hits
        level = level - (level >> 8) + (1024 if hit and since >= 16 else 0)
        since = 0 if hit else min(since + 1, 16)
    return levels


def test_hits_within_sixteen_words_form_one_event():
    hits = set(range(CLEAN_WORDS, CLEAN_WORDS + 300, 10))
    unit = defect.Defect(recommended())
    spans = defects(run(hits_at(hits, 400), unit))
    assert [first // 4 for first, _ in spans] == sorted(hits)
    assert unit.gate < 1024


def test_gate_shuts_under_burst_and_reopens():
    """Events every 20 words: the first two are flagged, and the gate then stays shut until
    G has leaked below 1536."""
    burst = list(range(CLEAN_WORDS, CLEAN_WORDS + 400, 20))
    spans = defects(run(hits_at(set(burst), 500)))
    assert [first // 4 for first, _ in spans] == burst[:2]

    levels = gate_levels(set(burst), 2000)
    reopen = next(number for number in range(burst[-1] + 1, 2000) if levels[number] < 1536)
    assert reopen - burst[-1] > 400
    for probe, flagged in ((reopen - 1, False), (reopen, True)):
        spans = defects(run(hits_at(set(burst) | {probe}, probe + 10)))
        assert (probe * 4 in [first for first, _ in spans]) == flagged


def test_gate_spares_defects_140_words_apart():
    hits = set(range(CLEAN_WORDS, CLEAN_WORDS + 140 * 20, 140))
    spans = defects(run(hits_at(hits, CLEAN_WORDS + 140 * 20 + 10)))
    assert len(spans) == len(hits)


# Soft reset


def test_soft_reset_forgets_word_before_and_gate():
    """Before the reset the gate is shut and the last word ends on a quiet sample. After it
    the first word's quiet lane 0 has no partner, and the first hit is flagged."""
    burst = list(range(CLEAN_WORDS, CLEAN_WORDS + 200, 20))
    unit = defect.Defect(recommended())
    samples = hits_at(set(burst), CLEAN_WORDS + 200)
    samples[-4:] = [250, 120, 400, 0]
    run(samples, unit)
    assert unit.gate >= 1536

    unit.soft_reset(10_000)
    unit.load(10_000, recommended())
    assert (unit.reference, unit.gate, unit.since_hit) == (0, 0, 16)
    first = unit.push(10_001, BitWord(1, 0, (-10, 250, 120, -120), 0, SwitchTag()))[0][1]
    assert not first.start and not unit.hit
    again = unit.push(10_002, BitWord(1, 4, (250, 420, 250, 120), 0, SwitchTag()))[0][1]
    assert again.start and again.first == 4


def test_first_word_after_reset_takes_no_jump():
    """Without a word before, a first word that starts 500 below the reset reference of 0 is
    no hit, and the same word after one at +250 is."""
    unit = defect.Defect(recommended())
    assert not unit.push(0, BitWord(1, 0, (-250, -250, -250, -250), 0, SwitchTag()))[0][1].start
    unit = defect.Defect(recommended())
    unit.push(0, BitWord(1, 0, (250, 250, 250, 250), 0, SwitchTag()))
    assert unit.push(1, BitWord(1, 4, (-250, -250, -250, -250), 0, SwitchTag()))[0][1].start


@pytest.mark.parametrize("gap, flagged_words", [(100, 1), (300, 3)])
def test_event_of_first_hit_blocks_later_hits(gap, flagged_words):
    """A lifted sample, then a dropout over three words. G has leaked to about 690 after 100
    words, so the dropout's own event shuts the gate behind its first word. After 300 words
    G is under 512 and all three words are flagged."""
    total = CLEAN_WORDS + gap + 40
    samples = hits_at({CLEAN_WORDS}, total)
    word = 4 * (CLEAN_WORDS + gap)
    samples[word : word + 12] = [x // 10 for x in samples[word : word + 12]]
    spans = defects(run(samples))
    assert spans[1:] == [(word, word + 4 * flagged_words - 1)]
