"""Unit models against the worked examples and exact rules of the unit pages."""

from types import SimpleNamespace

import numpy as np

from sw_model import detect, fields, formats, framer, front_end, regs, timing_loop
from sw_model.words import BitWord, DecisionWord, DetectWord, SwitchTag, SyncEvent


# Mode-table map against sw_pkg.sv


def package_masks():
    from pathlib import Path

    text = (Path(__file__).resolve().parents[3] / "rtl/pkg/sw_pkg.sv").read_text()
    offsets = {}
    for line in text.splitlines():
        parts = line.replace(";", "").split()
        if len(parts) == 5 and parts[:2] == ["localparam", "int"] and parts[2].startswith("MW_"):
            offsets[parts[2]] = int(parts[4])
    masks = {}
    for line in text.splitlines():
        line = line.strip()
        if line.startswith("if (word") and "return 32'h" in line:
            value = int(line.split("32'h")[1].rstrip(";").replace("_", ""), 16)
            condition = line.split("return")[0]
            names = [name for name in offsets if name in condition]
            for name in names:
                masks.setdefault(name, value)
    return offsets, masks


def test_field_map_matches_package():
    offsets, masks = package_masks()
    for name, offset in offsets.items():
        assert getattr(fields, name) == offset
        assert fields.word_mask(offset) == masks[name], name


def test_decode_of_row():
    cfg = formats.mode_cfg("CD8")
    assert cfg.nco.period == round((1 << 19) / 0.86436)
    assert cfg.framer.pattern == 0x00400801
    assert cfg.framer.mask == 0x00FFFFFF
    assert cfg.tl.frame_recip == 57065
    assert regs.decode(regs.encode(formats.values("BD4"))) == formats.mode_cfg("BD4")


# Front end


def run_codes(codes, gain=64, offset=0, decim=0, coef=None):
    fe = SimpleNamespace(gain=gain, offset=offset, decim=decim, coef=coef or [256] + [0] * 14)
    codes = np.array(codes, dtype=np.uint8).reshape(-1, 4)
    return front_end.run(np.ones(len(codes), dtype=bool), codes, SimpleNamespace(fe=fe))


def test_front_end_gain_examples():
    clocks, samples = run_codes([129, 127, 0, 255])
    assert clocks[0] == 6
    assert samples[0].tolist() == [4, -4, -512, 508]


def test_front_end_impulse_and_decimation():
    coef = [0] * 15
    coef[5] = 256
    codes = [192] + [128] * 31
    _, samples = run_codes(codes, coef=coef)
    assert samples.reshape(-1)[5] == 256
    clocks, samples = run_codes([130] * 32, decim=3)
    assert clocks.tolist() == [13]
    assert samples.reshape(-1).tolist() == [8, 8, 8, 8]


# Threshold detector


def decision_run(samples, target, d, enable=1):
    cfg = SimpleNamespace(detect=SimpleNamespace(target=target, rll=d - 1, rll_enable=enable))
    words = []
    for number in range(0, len(samples), 4):
        words.append((10 + number, BitWord(1, number, tuple(samples[number : number + 4]), 0, SwitchTag())))
    decisions, _ = detect.run(words, cfg)
    return decisions


def test_abba_slicing_example():
    decisions = decision_run([40, -6, -30, 12] + [100] * 12, target=1, d=2, enable=0)
    first = decisions[0][1]
    assert first.crossing[:2] == (40, -6)
    assert first.raw & 3 == 0b01
    assert decisions[0][0] == 10 + 8 + detect.DECISION_CLOCKS


def test_aba_crossings_carry_the_previous_lane_3_midpoint():
    """On PR(a,b,a) lane i carries m[n - 1], and lane 0 the mid-point of lane 3 of the
    previous word, 0 for the first word after a reset."""
    samples = [10, 30, -10, 50, -70, 0, 0, 0] + [0] * 8
    decisions = decision_run(samples, target=0, d=1, enable=0)
    assert decisions[0][1].crossing == (0, 20, 10, 20)
    assert decisions[1][1].crossing[0] == -10


def test_crossings_follow_the_tagged_word():
    """The tagged word and the words after it take the pending entry's target as a whole."""
    old = SimpleNamespace(detect=SimpleNamespace(target=0, rll=0, rll_enable=0))
    new = SimpleNamespace(detect=SimpleNamespace(target=1, rll=0, rll_enable=0))
    words = []
    for number in range(4):
        tag = SwitchTag(active=1, lane=2, mode=1) if number == 1 else SwitchTag()
        words.append((10 + number, BitWord(1, 4 * number, (8, 4, -4, 6), 0, tag)))
    decisions, _ = detect.run(words, old, pending=new)
    assert decisions[0][1].crossing == (0, 6, 0, 1)
    assert decisions[1][1].crossing == (8, 4, -4, 6)


def test_rule_b_d2_example():
    """0 0 0 0 1 0 0 0 with magnitudes (90 80 70 60 20 10 50 80) after a long run of zeros."""
    level = [-90, -80, -70, -60, 20, -10, -50, -80]
    samples = [-100] * 8 + level + [-100] * 16
    decisions = decision_run(samples, target=0, d=2)
    bits = []
    for _, word in decisions:
        bits += [(word.bits >> lane) & 1 for lane in range(4)]
    assert bits[8:16] == [0, 0, 0, 0, 1, 1, 1, 0]


def test_rule_a_pair():
    """Two equal decisions whose zero-crossing value opposes both are flipped (PR(a,b,b,a))."""
    samples = [-80] * 8 + [-80, 30, 30, 30, -30, 25, 80, 80] + [80] * 8
    loose = decision_run(samples, target=1, d=1, enable=0)
    fixed = decision_run(samples, target=1, d=1, enable=1)
    assert any(w.corrected for _, w in fixed)
    assert all(w.corrected == 0 for _, w in loose)


# Timing loop


def quiet_word(index):
    return DecisionWord(1, index, (50,) * 4, (50,) * 4, 0xF, 0xF, 0, 0, SwitchTag())


def test_phase_detector_example():
    cfg = formats.mode_cfg("DVD8")
    loop = timing_loop.TimingLoop(cfg)
    loop.push(10, quiet_word(0))
    word = DecisionWord(1, 4, (-20, 7, 12, 30), (-20, 7, 12, 30), 0b1100, 0b1100, 0, 0,
                        SwitchTag())
    counts = loop._detector(word, loop.copy, blank=False)
    assert (counts.error, counts.transitions) == (32, 2)


def test_stage2_example():
    """BD, I at 0 over the interval and a distance of 1894 give T = 329992."""
    cfg = formats.mode_cfg("BD4")
    loop = timing_loop.TimingLoop(cfg)
    loop.sync(10, SyncEvent(1, 0, 0, 1))
    freq = []
    for number in range(20):
        clock = 10 + number
        if number == 8:
            loop.sync(clock, SyncEvent(1, 1894, 1894, 0))
        freq += [ctrl.freq for _, ctrl in loop.push(clock, quiet_word(4 * number))]
    assert freq[8 + 2] == 0
    assert freq[8 + 3] == 329_992


def test_stage2_result_ends_freq_acq():
    """The word that applies a stage-2 result in FREQ_ACQ moves the loop to PHASE_ACQ."""
    cfg = formats.mode_cfg("BD4")
    loop = timing_loop.TimingLoop(cfg)
    loop.sync(10, SyncEvent(1, 0, 0, 1))
    for number in range(14):
        clock = 10 + number
        if number == 8:
            loop.sync(clock, SyncEvent(1, 1894, 1894, 0))
        loop.push(clock, quiet_word(4 * number))
    assert loop.lock_state(10 + 10 + 2) == timing_loop.FREQ_ACQ
    assert loop.lock_state(10 + 11 + 2) == timing_loop.PHASE_ACQ


def test_sync_after_switch_now_waits_for_next_word():
    """A sync in a clock after switch_now primes stage 2 with the next word."""
    cfg = formats.mode_cfg("BD4")
    loop = timing_loop.TimingLoop(cfg)
    for number in range(4):
        loop.push(10 + number, quiet_word(4 * number))
    loop.load(20, cfg, restart=True)
    loop.sync(21, SyncEvent(1, 100, 0, 0))
    freq = []
    for number in range(12):
        clock = 23 + number
        if number == 4:
            loop.sync(clock, SyncEvent(1, 1994, 1894, 0))
        freq += [ctrl.freq for _, ctrl in loop.push(clock, quiet_word(4 * number))]
    assert freq[4 + 2] == 0
    assert freq[4 + 3] == 329_992


def test_words_before_first_load_use_zero_copy():
    loop = timing_loop.TimingLoop(None)
    first = loop.push(10, quiet_word(0))
    # PR(a,b,a): lane 0 takes the previous word's lane-3 mid-point, 50
    word = DecisionWord(1, 4, (0,) * 4, (50, 0, 0, 0), 0b1100, 0b1100, 0, 0, SwitchTag())
    second = loop.push(11, word)
    assert [clock for clock, _ in first] == [12]
    assert (second[0][1].kick, second[0][1].freq) == (-50, -50)


def test_soft_reset_drops_word_in_flight():
    cfg = formats.mode_cfg("DVD8")
    loop = timing_loop.TimingLoop(cfg)
    loop.push(9, quiet_word(0))
    word = DecisionWord(1, 4, (-20, 7, 12, 30), (-20, 7, 12, 30), 0b1100, 0b1100, 0, 0,
                        SwitchTag())
    loop.push(10, word)
    loop.push(11, quiet_word(8))
    withdrawn = loop.soft_reset(12)
    assert [clock for clock, _ in withdrawn] == [13]
    assert loop.control(12).kick == 32 << cfg.tl.kp_acq
    assert loop.control(13) is None
    assert loop.freq(12) != 0 and loop.freq(13) == 0



def phase_word(index, bits, sample=(0,) * 4, crossing=None, tag=0):
    """A decision word whose crossings are its samples, as on PR(a,b,b,a), unless given."""
    crossing = sample if crossing is None else crossing
    return DecisionWord(1, index, sample, crossing, bits, bits, 0, 0, SwitchTag(active=tag))


def test_phase_error_not_exported_for_two_transitions():
    """The page's example (E = 32, N = 2) gives no phase error to the monitor."""
    loop = timing_loop.TimingLoop(formats.mode_cfg("DVD8"))
    loop.push(10, quiet_word(0))
    loop.push(11, phase_word(4, 0b1100, sample=(-20, 7, 12, 30)))
    assert loop.control(13).kick == 32 << loop.copy.kp_acq
    assert loop.phase_errors == {}


def test_phase_error_of_one_transition_abba():
    """A single falling transition into lane 3 is exported two clocks after its word."""
    loop = timing_loop.TimingLoop(formats.mode_cfg("DVD8"))
    loop.push(10, quiet_word(0))
    loop.push(11, phase_word(4, 0b0111, sample=(5, 6, 7, -9)))
    assert loop.phase_error(12) is None
    assert loop.phase_error(13) == 9
    assert loop.phase_error(14) is None


def test_phase_error_of_one_transition_aba_into_lane_0():
    """With PR(a,b,a) a transition into lane 0 uses the crossing of lane 0, which the
    detector takes from lane 3 of the previous word's midpoints."""
    loop = timing_loop.TimingLoop(formats.mode_cfg("BD4"))
    loop.push(10, phase_word(0, 0b0000, crossing=(0, 1, 2, 3)))
    loop.push(11, phase_word(4, 0b1111, crossing=(-6, 40, 40, 40)))
    assert loop.phase_errors == {13: -6}


def test_phase_error_skips_first_lane_after_blank_word():
    """The first word after a restart cannot count a transition into lane 0."""
    loop = timing_loop.TimingLoop(formats.mode_cfg("BD4"))
    loop.push(10, phase_word(0, 0b1111, crossing=(-7, 0, 0, 0)))
    assert loop.phase_errors == {}


def test_phase_error_not_exported_for_held_and_tagged_words():
    """A held word, the word leaving HOLD and a tagged word give none, the words after do."""
    cfg = formats.mode_cfg("DVD8")
    loop = timing_loop.TimingLoop(cfg)
    loop.set_pending(cfg)
    loop.push(10, quiet_word(0))
    loop.push(11, phase_word(4, 0b0111, sample=(0, 0, 0, -9)), hold_req=1)
    loop.push(12, phase_word(8, 0b1111, sample=(0, 0, 0, 0)))
    assert loop.lock_state(13) == timing_loop.HOLD
    loop.push(13, phase_word(12, 0b0001, sample=(0, -2, 0, 0)))
    loop.push(14, phase_word(16, 0b0011, sample=(0, 0, 11, 0), tag=1))
    loop.push(15, phase_word(20, 0b0111, sample=(0, 0, 0, -4)))
    assert loop.phase_errors == {15: 2, 17: 4}


def test_soft_reset_drops_phase_error_in_flight():
    loop = timing_loop.TimingLoop(formats.mode_cfg("DVD8"))
    loop.push(9, quiet_word(0))
    loop.push(10, phase_word(4, 0b0111, sample=(0, 0, 0, -3)))
    loop.push(11, phase_word(8, 0b0011, sample=(0, 0, 0, -5)))
    loop.soft_reset(12)
    assert loop.phase_errors == {12: 3}

def run_states(loop, words, lost_at=None):
    """Feed per-word counts straight into the lock state machine, return the states."""
    states = []
    for number, (transitions, poor, slow, big) in enumerate(words):
        counts = SimpleNamespace(transitions=transitions, poor=poor, slow=slow, fast=0, big=big,
                                 violations=0, quiet=True)
        before = loop.state
        loop.state = loop._state_machine(100 + number, loop.copy, before, False, 0, counts,
                                         number == lost_at)
        states.append(loop.state)
    return states


def lock_window(poor, slow):
    """16 words, 20 transitions, the first ``poor`` of them poor, ``slow`` slow slips."""
    loop = timing_loop.TimingLoop(formats.mode_cfg("DVD8", tl__phase_lock_words=16))
    loop.state = timing_loop.PHASE_ACQ
    words = []
    for number in range(16):
        transitions = 2 if number < 4 else 1
        used = sum(word[0] for word in words)
        words.append((transitions, max(0, min(transitions, poor - used)), int(number < slow), 0))
    return run_states(loop, words)[-1]


def test_lock_window_example():
    assert lock_window(poor=6, slow=1) == timing_loop.TRACK
    assert lock_window(poor=7, slow=1) == timing_loop.PHASE_ACQ
    assert lock_window(poor=6, slow=3) == timing_loop.PHASE_ACQ


def slip_counts(errors):
    """Slow and fast slips of one-transition words with these phase errors, the transitions
    alternating in direction as they must."""
    cfg = formats.mode_cfg("BD2", tl__loss_phase_level=40)
    loop = timing_loop.TimingLoop(cfg)
    slow = fast = 0
    bit = 0
    for error in errors:
        bits = [bit, bit, 1 - bit, 1 - bit]
        crossing = (0, 0, error if bits[2] else -error, 0)
        value = sum(b << lane for lane, b in enumerate(bits))
        word = DecisionWord(valid=1, crossing=crossing, raw=value, bits=value, corrected=value)
        counts = loop._detector(word, loop.copy, False)
        slow, fast = slow + counts.slow, fast + counts.fast
        bit = 1 - bit
    return slow, fast


def test_slips_compare_each_direction():
    # Neighbours alternating across the level, as short marks give, are no slip
    assert slip_counts([60, -60] * 6) == (0, 0)
    assert slip_counts([60, 5, -60, 5, 60, 5]) == (1, 1)
    assert slip_counts([60, 60, -60, -60]) == (2, 0)


def test_frame_loss_needs_settled_track():
    cfg = formats.mode_cfg("DVD8")
    early = timing_loop.TimingLoop(cfg)
    early.state = timing_loop.TRACK
    assert run_states(early, [(1, 0, 0, 0)] * 20, lost_at=15)[-1] == timing_loop.TRACK
    late = timing_loop.TimingLoop(cfg)
    late.state = timing_loop.TRACK
    states = run_states(late, [(1, 0, 0, 0)] * 20, lost_at=16)
    assert states[15] == timing_loop.TRACK and states[16] == timing_loop.FREQ_ACQ


def test_phase_balance_at_loss_window_end():
    """Half the transitions big still passes, one more fails the window on its last word.
    The window is summed over the unmarked TRACK words leaving the verdict queue."""
    cfg = formats.mode_cfg("DVD8")
    for big, verdict in ((32, 0), (33, 1)):
        loop = timing_loop.TimingLoop(cfg)
        results = [loop._loss_window((0, int(number < big), 1)) for number in range(64)]
        assert results[:63] == [0] * 63 and results[63] == verdict
        assert loop.window_words == 0


def test_loss_window_skips_marked_words():
    """Words that a defect or its guards mark leave the queue without touching the window,
    so it stretches across the defect."""
    cfg = formats.mode_cfg("DVD8", tl__loss_window=4, tl__loss_viol_limit=3)
    loop = timing_loop.TimingLoop(cfg)
    marks = [0, 0, 1, 1, 1, 0, 0]
    for number, mark in enumerate(marks):
        loop._enter(100 + number, number * 4, (2 if mark else 0, 0, 1))
    for number in range(len(marks), len(marks) + timing_loop.VERDICT_WORDS):
        loop._enter(100 + number, number * 4)
    for number, mark in enumerate(marks):
        leave = 101 + number + timing_loop.VERDICT_WORDS + timing_loop.VERDICT_CLOCKS
        loop.defect_mark(leave, number * 4, mark)
    loop._resolve(200)
    assert not loop.pending_loss and loop.window_words == 0
    assert loop.window_violations == 0


# Framer


def detect_words(transitions):
    level, levels = 0, []
    for transition in transitions:
        level ^= transition
        levels.append(level)
    levels += [0] * (-len(levels) % 4)
    words = []
    for number in range(0, len(levels), 4):
        bits = sum(bit << lane for lane, bit in enumerate(levels[number : number + 4]))
        words.append((100 + number, DetectWord(1, number, bits, 0, SwitchTag())))
    return words


def test_sync_window_before_reset_never_matches():
    """The CD sync without its first transition is one error away, but reaches before bit 0.

    A 4T run follows the sync, because a longer one would put a second match within one
    error 11 bits later, and the neighbour rule would drop both.
    """
    cfg = formats.mode_cfg("CD8")
    sync = [int(bit) for bit in formats.CD_SYNC]
    _, early = framer.run(detect_words(sync[1:] + [0, 0, 0, 1] + [0] * 40), cfg, lock_state=0)
    _, later = framer.run(detect_words([0] * 9 + sync + [0, 0, 1] + [0] * 40), cfg, lock_state=0)
    assert [name for _, name, _ in early if name == "sync"] == []
    assert [value.index for _, name, value in later if name == "sync"][:1] == [9]


def test_first_sync_distance_counts_from_zero():
    cfg = formats.mode_cfg("CD8")
    sync = [int(bit) for bit in formats.CD_SYNC]
    _, events = framer.run(detect_words([0] * 9 + sync + [0, 0, 1] + [0] * 40), cfg,
                           lock_state=0)
    first = [value for _, name, value in events if name == "sync"][0]
    assert (first.index, first.distance, first.first) == (9, 9, 1)


def test_output_latency():
    """An output word leaves 72 words plus 8 clocks after the word that completes it."""
    cfg = formats.mode_cfg("CD8")
    out, _ = framer.run(detect_words([0] * 4 * 100), cfg, lock_state=0)
    first_clock = 100 + 4 * (7 + framer.DELAY_WORDS)
    assert out[0][0] == first_clock + 8


def data_runs(runs):
    """Transitions of back-to-back runs, each run starting with its transition."""
    out = []
    for run in runs:
        out += [1] + [0] * (run - 1)
    return out


def sync_events(words, cfg, states):
    """Framer events for detect words, with the lock state of each word from states."""
    unit = framer.Framer(cfg)
    unit.set_pending(cfg)
    for number, (clock, word) in enumerate(words):
        unit.push(clock, word, states(number))
    return unit.take_events()


def test_run_detector_finds_dvd_sync_off_frequency():
    """The 14T-4T pair matches at s + 27 with start s. A 15T run still matches, and its
    start is counted back from the end of the pair, one bit late."""
    cfg = formats.mode_cfg("DVD8")
    for long_run, start in ((14, 40), (15, 41)):
        sync = data_runs([4, 5, long_run, 4, 4])
        lead = data_runs([4, 6, 5, 7, 3, 6, 9])
        words = detect_words(lead + sync + data_runs([5, 3, 7, 4] * 6))
        events = sync_events(words, cfg, lambda number: timing_loop.FREQ_ACQ)
        found = [value.index for _, name, value in events if name == "sync"]
        assert found == [start], (long_run, found)


def test_neighbour_match_drops_cd_alias_pair():
    """An 11T run right before the CD sync matches the pattern 11 bits early. Neither
    match gives an event, and a lone sync in the same stream does."""
    cfg = formats.mode_cfg("CD8")
    lead = data_runs([4, 6, 5, 7, 3, 6, 9, 4])
    sync = data_runs([11, 11])
    body = data_runs([4, 5, 3, 7, 6, 4, 3, 5, 8, 4, 6, 3])
    stream = lead + data_runs([11]) + sync + body + sync + body
    alias = len(lead)
    lone = alias + 11 + 22 + len(body)
    for state in (timing_loop.FREQ_ACQ, timing_loop.TRACK):
        events = sync_events(detect_words(stream), cfg, lambda number: state)
        found = [value.index for _, name, value in events if name == "sync"]
        assert found == [lone], (state, found, alias)


def hold_names(third_sync):
    """Framing events of four CD frames, framed in TRACK, with HOLD from inside the second
    frame to inside the third and HOLD_EXPIRED after it. third_sync gives the runs at the
    start of the third frame."""
    cfg = formats.mode_cfg("CD8")
    frame_len = cfg.framer.frame_len
    sync = data_runs([11, 11])
    body = data_runs(([4, 5, 3, 7, 6, 4, 3, 5, 8, 4, 6, 3] * 20))[: frame_len - 22]
    lead = data_runs([4, 6, 5, 7, 3, 6, 9, 4])
    stream = lead + (sync + body) * 2 + data_runs(third_sync) + body + sync + body
    words = detect_words(stream + data_runs([4] * 40))
    first_hold = (len(lead) + frame_len + 300) // 4
    expire = (len(lead) + 2 * frame_len + 300) // 4

    def states(number):
        if number < first_hold:
            return timing_loop.TRACK
        return timing_loop.HOLD if number < expire else timing_loop.HOLD_EXPIRED

    return [name for _, name, _ in sync_events(words, cfg, states)]


def test_flywheel_runs_through_hold():
    """A HOLD across a sync position whose sync the defect wiped inserts it and keeps the
    frame, and HOLD_EXPIRED drops it."""
    names = hold_names([4, 7, 6, 5])
    assert names.count("sync_found") == 2
    assert names.count("sync_inserted") == 1
    assert names.index("sync_inserted") < names.index("frame_lost")
    assert names.count("frame_lost") == 1


def test_clean_sync_at_flywheel_found_in_hold():
    """A clean sync at d = 0 inside the HOLD is held and accepted, not inserted."""
    names = hold_names([11, 11])
    assert names.count("sync_found") == 3
    assert names.count("sync_inserted") == 0
    assert names.count("frame_lost") == 1


def test_match_from_acquisition_words_frames_in_track():
    """The CD sync at bit 9 ends in PHASE_ACQ words and resolves in the first TRACK words,
    so it starts framing there. Had TRACK begun only after the resolution, the same match
    would give an acquisition event alone."""
    cfg = formats.mode_cfg("CD8")
    sync = [int(bit) for bit in formats.CD_SYNC]
    words = detect_words([0] * 9 + sync + data_runs([4, 3, 5, 3] * 6))
    last_sync_word = (9 + len(sync) - 1) // 4
    for first_track, framed in ((last_sync_word + 1, True), (len(words), False)):
        events = sync_events(words, cfg, lambda number, first=first_track: (
            framer.LOCK_TRACK if number >= first else timing_loop.PHASE_ACQ))
        names = [name for _, name, _ in events]
        assert [value.index for _, name, value in events if name == "sync"] == [9]
        assert ("sync_found" in names) == framed


def failed_lock_counts():
    """Counts of a word whose two transitions both miss PHASE_LOCK_LEVEL."""
    return SimpleNamespace(quiet=False, poor=2, transitions=2, slow=0, fast=0, big=0,
                           violations=0)


def run_phase_acq(loop, words, clock=100):
    states = []
    for number in range(words):
        state = loop._state_machine(clock + number, loop.copy, timing_loop.PHASE_ACQ, False, 0,
                                    failed_lock_counts(), False)
        states.append(state)
        if state != timing_loop.PHASE_ACQ:
            break
    return states


def test_phase_acq_gives_up_after_failed_tests():
    """The fourth failed lock test returns the loop to FREQ_ACQ without a lock_lost event."""
    loop = timing_loop.TimingLoop(formats.mode_cfg("BD2"))
    window = loop.copy.phase_lock_words
    states = run_phase_acq(loop, 10 * window)
    assert len(states) == timing_loop.PHASE_ACQ_TRIES * window
    assert states[-1] == timing_loop.FREQ_ACQ
    assert not loop.events
    assert loop.fail_count == 0 and loop.lock_count == 0


def test_fail_count_clears_at_state_change():
    """Three failed tests, a held word and the return to PHASE_ACQ leave four more tries."""
    loop = timing_loop.TimingLoop(formats.mode_cfg("BD2"))
    window = loop.copy.phase_lock_words
    assert run_phase_acq(loop, 3 * window)[-1] == timing_loop.PHASE_ACQ
    assert loop.fail_count == 3
    assert loop._state_machine(500, loop.copy, timing_loop.PHASE_ACQ, True, 1,
                               failed_lock_counts(), False) == timing_loop.HOLD
    assert loop._state_machine(501, loop.copy, timing_loop.HOLD, True, 0,
                               failed_lock_counts(), False) == timing_loop.PHASE_ACQ
    assert len(run_phase_acq(loop, 10 * window)) == timing_loop.PHASE_ACQ_TRIES * window


def test_fourth_lock_test_can_still_lock():
    """Three failed tests and a passing fourth take the loop to TRACK."""
    loop = timing_loop.TimingLoop(formats.mode_cfg("BD2"))
    window = loop.copy.phase_lock_words
    assert run_phase_acq(loop, 3 * window)[-1] == timing_loop.PHASE_ACQ
    clean = SimpleNamespace(quiet=False, poor=0, transitions=2, slow=0, fast=0, big=0,
                            violations=0)
    states = [loop._state_machine(900 + number, loop.copy, timing_loop.PHASE_ACQ, False, 0,
                                  clean, False) for number in range(window)]
    assert states[-1] == timing_loop.TRACK and states[-2] == timing_loop.PHASE_ACQ
    assert [event[1] for event in loop.events] == ["lock_acquired"]
