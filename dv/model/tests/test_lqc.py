"""The lock-quality check on the worked example of its page, with the sums set by hand."""

from types import SimpleNamespace

from sw_model import lqc
from sw_model.words import DetectWord, SwitchTag

PHASE_ACQ, TRACK = 1, 2
LIMITS = SimpleNamespace(window_shift=3, settle_windows=2, viol_limit=4, mean_limit=4,
                         msq_limit=8, phase_limit=16)


def config(detector=lqc.VITERBI, target=lqc.TARGET_ABBA):
    return SimpleNamespace(lqc=LIMITS, detect=SimpleNamespace(detector=detector, target=target))


def quiet_window():
    """Eight words of S1 = 40, S2 = 2000, P = 30, Np = 20 and V = 1."""
    errors = [(20, 20, 0, 0), (20, -20, 0, 0), (10, -10, 10, -10)] + [(0, 0, 0, 0)] * 5
    phase = [(30, 4, 1)] + [(0, 4, 0)] * 4 + [(0, 0, 0)] * 3
    return list(zip(errors, phase))


def mean_window():
    """S1 = 700 over 32 lanes. S2 = 15359 stays under 64 * 8 * 32, so only the mean fails."""
    errors = [(22, 22, 22, 22)] * 7 + [(22, 21, 21, 21)]
    return [(error, (0, 4, 0)) for error in errors]


def run(words, states, tagged=()):
    check = lqc.QualityCheck(config())
    check.set_pending(config())
    verdicts, reinits = [], []
    for k, ((errors, (phase, count, violations)), state) in enumerate(zip(words, states)):
        index = 4 * k
        word = DetectWord(1, index, 0, 0, SwitchTag(int(k in tagged), 0, 0))
        # The timing loop flags the word with which it leaves TRACK
        lost = int(state == TRACK and k + 1 < len(states) and states[k + 1] == 0)
        residual = lqc.TimingResidual(1, index, state, phase, count, violations, lost)
        error = lqc.DetectorError(1, index, errors, 0xF)
        verdict, reinit = check.push(10 * k, word, residual, None, error)
        if verdict:
            verdicts.append((verdict[1].last, verdict[1].erase))
        if reinit:
            reinits.append((k, reinit[1]))
    return check, verdicts, reinits


def test_worked_example():
    # The verdict of the last window leaves with the third word after it
    words = quiet_window() * 4 + mean_window() + quiet_window() * 5 + quiet_window()[-3:]
    states = [PHASE_ACQ] * 6 + [TRACK] * (len(words) - 6)
    check, verdicts, reinits = run(words, states)

    assert [last for last, _ in verdicts] == [32 * w + 31 for w in range(10)]
    # The mean window's residual of 22 is a burst at msq_limit 8, so it also erases window 3
    assert [erase for _, erase in verdicts] == [1, 1, 1, 1, 1, 1, 1, 0, 0, 0]
    assert reinits == []
    judged = [window[2] for window in check.windows]
    assert judged == [False] + [True] * 9
    assert check.windows[4][3] == ("mean",)
    assert check.settle == 0


def test_loss_of_lock_reinit():
    words = quiet_window() * 4 + quiet_window()[-3:]
    states = [PHASE_ACQ] * 6 + [TRACK] * 20 + [0] + [TRACK] * 8
    check, verdicts, reinits = run(words, states)
    assert [(k, r.baseline, r.taps, r.levels, r.index) for k, r in reinits] == [(25, 1, 1, 1, 228)]
    assert [erase for _, erase in verdicts] == [1, 1, 1, 1]
    assert not check.windows[3][2]
    assert check.settle == 2


def test_lanes_used_and_not_erased():
    """A lane counts when its error word uses it and the framer-input word does not erase
    it. The Viterbi takes both terms from its branch error, the threshold detector the mean
    from the crossings and the square from the LMS error."""
    viterbi = lqc.QualityCheck(config())
    word = DetectWord(1, 0, 0, 0b0100)
    error = lqc.DetectorError(1, 0, (1, 2, 3, 4), 0b1101)
    other = lqc.DetectorError(1, 0, (50, 50, 50, 50), 0xF)
    crossing = (0b0110, (0, 7, 9, 0))
    assert viterbi._lanes(word, other, error, crossing, viterbi.copy) == (5, 2, 17, 2)
    assert viterbi._lanes(word, other, None, crossing, viterbi.copy) == (0, 0, 0, 0)
    assert viterbi._lanes(DetectWord(1, 0, 0, 0xF), other, error, crossing, viterbi.copy) == (
        0, 0, 0, 0)
    threshold = lqc.QualityCheck(config(lqc.THRESHOLD))
    assert threshold._lanes(word, error, other, crossing, threshold.copy) == (7, 1, 17, 2)


def test_crossings_of_a_decision_word():
    """Transitions against the previous word's lane 3, valued by the word's crossings."""
    from sw_model.words import DecisionWord
    word = DecisionWord(1, 0, (10, 20, 30, 40), (-5, 1, 2, 3), 0, 0b0110)
    assert lqc.crossings(word, None) == (0b1010, (0, 1, 0, 3))
    assert lqc.crossings(word, 1) == (0b1011, (-5, 1, 0, 3))


def test_escalation(monkeypatch):
    """After the settle time a mean failure only starts the settle time again, and the next
    one restarts acquisition. Later failures only erase until an unflagged window rearms."""
    monkeypatch.setattr(lqc, "SETTLE_WORDS", 16)
    words = quiet_window() * 3 + mean_window() * 7 + quiet_window() * 3 + mean_window()
    states = [TRACK] * len(words)
    check, verdicts, reinits = run(words, states)
    restarts = [clock for clock, name, _ in check.events if name == "quality_restart"]
    assert reinits == []
    assert restarts == [10 * 55 + lqc.VERDICT_CLOCKS]
    failed = [number for number, window in enumerate(check.windows) if window[3]]
    assert failed == [3, 4, 5, 6, 7, 8, 9, 13]
    # Window 12 passes and rearms, but the burst that opens window 13 erases it
    assert [erase for _, erase in verdicts][10:13] == [1, 1, 1]
    assert check.windows[12][2] and not check.windows[12][3]
    assert check.escalation == lqc.ESCALATE_RESTART


def noisy_window():
    """S2 = 32 * 100^2, far above 64 * 8 * 32, and S1 = 0."""
    return [((100, -100, 100, -100), (0, 4, 0))] * 8


def test_frame_boundary_switch_settles(monkeypatch):
    """A tagged word loads the settle time, so a mean-square failure in the 16 words after
    it only erases, where without the tag it re-inits the taps and levels."""
    monkeypatch.setattr(lqc, "SETTLE_WORDS", 16)
    words = quiet_window() * 3 + noisy_window() + quiet_window() * 3
    states = [TRACK] * len(words)
    check, verdicts, reinits = run(words, states)
    assert [k for k, _ in reinits] == [31]
    check, verdicts, reinits = run(words, states, tagged=(26,))
    assert reinits == []
    assert check.windows[3][3] == ("msq",)
    assert check.escalation == lqc.ESCALATE_REINIT
    assert verdicts[3][1] == 1


def test_mean_square_scale():
    """S2 is judged against 64 * MSQ_LIMIT * N at full width."""
    limits = SimpleNamespace(window_shift=3, settle_windows=1, viol_limit=32, mean_limit=31,
                             msq_limit=255, phase_limit=64)
    for value, fails in ((127, False), (128, True)):
        check = lqc.QualityCheck(SimpleNamespace(lqc=limits, detect=config().detect))
        for k in range(8):
            residual = lqc.TimingResidual(1, 4 * k, TRACK)
            error = lqc.DetectorError(1, 4 * k, (value, -value, value, -value), 0xF)
            check.push(k, DetectWord(1, 4 * k, 0, 0), residual, None, error)
        assert check.windows[0][3] == (("msq",) if fails else ())


def test_pending_request_rules():
    """Taken at the end of its clock, replaced with the flags OR-ed, cleared with a clear in
    its own clock, and one arriving with the word it would apply to waits for the next."""
    pending = lqc.PendingReinit()
    pending.offer(10, lqc.AdaptReinit(1, 1, 0, 0, 420))
    assert pending.take(10, 420) is None
    pending.offer(11, lqc.AdaptReinit(1, 0, 1, 0, 440))
    assert pending.take(12, 436) is None
    request = pending.take(13, 440)
    assert (request.baseline, request.taps, request.index) == (1, 1, 440)
    assert pending.take(14, 444) is None

    pending.offer(20, lqc.AdaptReinit(1, 0, 0, 1, 500))
    pending.offer(21, lqc.AdaptReinit(1, 0, 0, 1, 600))
    assert pending.take(21, 500).index == 500
    assert pending.take(22, 600).index == 600

    pending.offer(30, lqc.AdaptReinit(1, 1, 1, 1, 700))
    pending.clear(31)
    pending.offer(31, lqc.AdaptReinit(1, 1, 1, 1, 700))
    assert pending.take(32, 704) is None


def test_envelope_mid_point_example():
    """P' = 200.5 * 256 and B' = -180.25 * 256 give 10, seen two words later."""
    from sw_model import defect, formats
    from sw_model.words import BitWord

    unit = defect.Defect(formats.mode_cfg("BD4"))
    unit.peak, unit.bottom = int(200.5 * 256), int(-180.25 * 256)
    assert (unit.peak + unit.bottom + 256) >> 9 == 10
    assert unit.envelope_mid() == 0
    for k in range(3):
        unit.push(k, BitWord(1, 4 * k, (0, 0, 0, 0)))
    assert unit.envelope_mid() == unit.mids[0]


def test_burst_reach():
    """Two noisy words opening window 5 skip it and erase window 4 through its held verdict.
    Six opening window 8 erase window 7 the same way, and window 8 is judged and fails the
    mean square."""
    burst = [((100, -100, 100, -100), (0, 4, 0))]
    words = quiet_window() * 5 + burst * 2 + quiet_window()[2:] + quiet_window() * 2
    words += burst * 6 + quiet_window()[6:] + quiet_window() * 2 + quiet_window()[-3:]
    states = [PHASE_ACQ] + [TRACK] * (len(words) - 1)
    check, verdicts, _ = run(words, states)
    assert [erase for _, erase in verdicts] == [1, 1, 1, 0, 1, 1, 0, 1, 1, 1, 1]
    assert [window[2] for window in check.windows] == [False] + [True] * 4 + [False] + [True] * 5
    assert check.windows[8][3] == ("msq",)
