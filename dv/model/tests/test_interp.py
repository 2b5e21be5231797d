"""NCO and interpolator model against the rules and examples of the interpolator page."""

from types import SimpleNamespace

from sw_model import formats, interp
from sw_model.words import NcoCtrl, SwitchReq

ZERO = SimpleNamespace(sample=(0, 0, 0, 0), fresh=0)
ONE = interp.ONE


def cfg_of(row, target=None):
    if target is None:
        return formats.mode_cfg(row)
    return formats.mode_cfg(row, detect__target=target)


def instants(unit, clocks, first_clock=0, controls=(), after_push=None):
    """Push zero words in the given clocks and return (index, time in samples, tag) per bit."""
    controls = sorted(controls, key=lambda item: item[0])
    found = []
    for number, clock in enumerate(clocks):
        while controls and controls[0][0] < clock:
            when, action = controls.pop(0)
            action(when)
        index = unit.index
        unit.push(clock, ZERO)
        for lane, (n, mu, tag) in enumerate(unit.pending_bits):
            found.append((index + lane, 4 * number + n + mu / 1024, tag))
        if after_push:
            after_push(clock)
    return found


def test_number_formats():
    assert interp.NCO_PERIOD_MIN == -(-(1 << 19) * 1000 // 985)
    assert interp.NCO_PERIOD_MIN / ONE >= 1 / 0.985
    assert (interp.NCO_PERIOD_MIN - 1) / ONE < 1 / 0.985
    assert interp.NCO_PERIOD_MAX == 16 * ONE
    assert formats.FORMATS["ARC"].period_word == 559241
    assert formats.FORMATS["CD1"].period_word == round(ONE / 0.10804)


def test_period_pipeline_clamp():
    assert interp.period(0, 0) == (interp.NCO_PERIOD_MIN, True)
    assert interp.period(559241, 0) == (559241, False)
    # A positive frequency shortens the period, floor of the product
    assert interp.period(559241, 1 << 17) == (559241 - ((559241 << 17) >> 24), False)
    assert interp.period(interp.NCO_PERIOD_MAX, -(1 << 18)) == (interp.NCO_PERIOD_MAX, True)


def test_farrow_end_points():
    assert interp.farrow(10, 20, 30, 40, 0) == 20
    assert interp.farrow(10, 20, 30, 40, 1023) == 30
    assert interp.farrow(-7, 100, -300, 5, 0) == 100


def test_clamp_after_reset_in_words_3_and_4():
    unit = interp.Interp(cfg_of("BD4"))
    for clock in range(10):
        unit.push(clock, ZERO)
    clamps = [clock for clock, name, _ in unit.take_events() if name == "clamp"]
    assert clamps == [4, 5]


def test_open_loop_rate():
    cfg = cfg_of("BD4")
    words = [(clock, ZERO) for clock in range(1000)]
    out, _ = interp.run(words, cfg)
    # The words of clocks 0 to 4 run on the reset period
    expected = (1000 - 5) * 4 * ONE / cfg.nco.period + 5 * 4 * ONE / interp.NCO_PERIOD_MIN
    assert -8 <= 4 * len(out) - expected <= 0
    assert [w.index for _, w in out[:3]] == [0, 4, 8]


def test_freq_reaches_word_five_clocks_later():
    def run(freq_clock):
        unit = interp.Interp(cfg_of("ARC"))
        times = []
        for clock in range(40):
            if clock == freq_clock:
                unit.nco_ctrl(clock, NcoCtrl(1, 1 << 18, 0, 0))
            unit.push(clock, ZERO)
            times.append((unit.index, unit.t))
        return times

    plain, moved = run(None), run(20)
    assert plain[:25] == moved[:25]
    assert plain[25] != moved[25]


def test_kick_applied_two_clocks_later():
    period = formats.FORMATS["ARC"].period_word
    kick = -(1 << 20)

    def run(kick_clock):
        unit = interp.Interp(cfg_of("ARC"))
        times = []
        for clock in range(30):
            if clock == kick_clock:
                unit.nco_ctrl(clock, NcoCtrl(0, 0, 1, kick))
            unit.push(clock, ZERO)
            times.append(unit.t)
        return times

    plain, moved = run(None), run(20)
    assert plain[:22] == moved[:22]
    assert moved[22] - plain[22] == -((kick * period) >> 24)


def test_negative_kick_after_advance():
    """t = 0.02 after a word's advance and a kick that moves it by -0.03 samples at
    T = 1.067 puts the next instant in the last sample interval of the word before, with
    no bit lost. The timing loop's kick is positive when instants should come earlier."""
    period = formats.FORMATS["ARC"].period_word
    unit = interp.Interp(cfg_of("ARC"))
    for clock in range(10):
        unit.push(clock, ZERO)
    kick = round(0.03 / (period / ONE) * (1 << 24))
    unit.nco_ctrl(10, NcoCtrl(0, 0, 1, kick))
    unit.push(11, ZERO)
    advance = round(0.02 * ONE)
    unit.t = advance - 4 * period + interp.FOUR
    index = unit.index
    unit.push(12, ZERO)
    assert unit.index == index + 4
    assert unit.t == advance - ((kick * period) >> 24)
    assert unit.t < 0
    time = unit.t
    unit.push(13, ZERO)
    n, mu, _ = unit.pending_bits[0]
    assert (n, mu) == (-1, (time & (ONE - 1)) >> 9)
    assert len(unit.pending_bits) == 4
    assert unit.corners["kick_behind_word"] == 1


def test_negative_kick_limited_to_gap():
    """Kicks that pile up between two words are cut at L = NCO_GAP_MIN - min(T, 4)."""
    for row in ("CD1", "ARC"):
        period = formats.FORMATS[row].period_word

        def run(kicks):
            unit = interp.Interp(cfg_of(row))
            for clock in range(10):
                unit.push(clock, ZERO)
            for clock in range(11, 11 + kicks):
                unit.nco_ctrl(clock, NcoCtrl(0, 0, 1, (1 << 21) - 1))
            unit.push(30, ZERO)
            return unit

        plain, moved = run(0), run(8)
        assert moved.t - plain.t == interp.NCO_GAP_MIN - min(period, interp.FOUR)
        assert moved.corners["kick_limited"] == 1


def switch_run(old_row, new_row, old_target=None, new_target=None, words=200, lead=60):
    old, new = cfg_of(old_row, old_target), cfg_of(new_row, new_target)
    unit = interp.Interp(old)
    unit.set_pending(new)
    boundary = []

    def request(clock):
        boundary.append((unit.index + lead) & 0xFFFF)
        unit.switch_req(clock, SwitchReq(1, boundary[0], 1))

    bits = instants(unit, range(words), controls=[(20, request)])
    return unit, bits, boundary[0], old, new


def gaps_at(bits, boundary):
    times = {index: time for index, time, _ in bits}
    return times[boundary] - times[boundary - 1], times[boundary + 1] - times[boundary]


def test_switch_ratio_3_same_target():
    """CD 2x to DVD 1x at D = 8: the gap to B is T_old x (1 - phi) + T_new x phi."""
    for target, expected in ((0, (4.6277 + 1.52905) / 2), (1, 4.6277)):
        unit, bits, boundary, old, new = switch_run("CD2", "DVD1", target, target)
        before, after = gaps_at(bits, boundary)
        assert abs(before - expected) < 2 / 1024, (target, before)
        assert abs(after - new.nco.period / ONE) < 2 / 1024
        tagged = [index for index, _, tag in bits if tag is not None]
        assert tagged == [boundary]
        assert unit.corners["switch"] == 1


def test_target_round_trip_returns_phase():
    """PR(a,b,a) to PR(a,b,b,a) and back at the top rate gives gaps of T/2 and 3T/2."""
    period = formats.FORMATS["ARC"].period_word
    forward = interp.Interp(cfg_of("ARC"))
    plain = interp.Interp(cfg_of("ARC"))
    there, back = cfg_of("ARC", 1), cfg_of("ARC", 0)
    forward.set_pending(there)
    marks = []

    def request(clock, cfg):
        def action(when):
            forward.set_pending(cfg)
            marks.append((forward.index + 40) & 0xFFFF)
            forward.switch_req(when, SwitchReq(1, marks[-1], 1))
        return action

    controls = [(10, request(10, there)), (60, request(60, back))]
    bits = instants(forward, range(120), controls=controls)
    for clock in range(120):
        plain.push(clock, ZERO)
    short, _ = gaps_at(bits, marks[0])
    long, _ = gaps_at(bits, marks[1])
    assert abs(short - (period - (period >> 1)) / ONE) < 2 / 1024
    assert abs(long - (period + (period >> 1)) / ONE) < 2 / 1024
    assert forward.index == plain.index
    assert abs(forward.t - plain.t) <= 1
    assert forward.corners["switch"] == 2
    assert forward.corners.get("junction_below_one_sample", 0) == 1


def test_fifth_instant_is_carried():
    """With the short junction gap a word can hold five instants, and the fifth is carried
    into the next word as a negative t."""
    carried = 0
    for lead in range(40, 48):
        unit, bits, boundary, _, _ = switch_run("ARC", "ARC", 0, 1, words=60, lead=lead)
        indices = [index for index, _, _ in bits]
        assert indices == list(range(indices[0], indices[0] + len(indices)))
        carried += unit.corners.get("fifth_instant", 0)
    assert carried > 0


def test_kick_limit_while_armed():
    """While a switch is armed the limit also holds against the upper half of T_R, the
    shortest switch gap, and against T_X."""
    period = formats.FORMATS["ARC"].period_word
    cd1 = cfg_of("CD1")

    def run(kicks, armed):
        unit = interp.Interp(cfg_of("ARC"))
        unit.set_pending(cd1)
        for clock in range(10):
            unit.push(clock, ZERO)
        if armed:
            unit.switch_req(10, SwitchReq(1, (unit.index + 200) & 0xFFFF, 1))
        for clock in range(12, 12 + kicks):
            unit.nco_ctrl(clock, NcoCtrl(0, 0, 1, (1 << 21) - 1))
        unit.push(30, ZERO)
        return unit

    assert run(8, True).t - run(0, True).t == interp.NCO_GAP_MIN - (period - (period >> 1))
    assert run(8, False).t - run(0, False).t == interp.NCO_GAP_MIN - period


def test_fresh_bits_after_reset_and_restart():
    """After a reset the bits reaching the 14 fresh samples of the front end or the zero
    history are fresh: at 2 samples per bit bits 0 to 7. A later fresh sample marks exactly
    the bits whose four samples include it."""
    cfg = SimpleNamespace(nco=SimpleNamespace(period=2 * ONE), detect=SimpleNamespace(target=0))
    unit = interp.Interp(cfg)
    unit.set_pending(cfg)
    words = []
    for number in range(12):
        fresh = sum(1 << lane for lane in range(4) if 4 * number + lane < 14)
        if number == 8:
            fresh = 0b0100  # sample 34
        words += unit.push(6 + number, SimpleNamespace(sample=(0, 0, 0, 0), fresh=fresh))
    marked = [word.index + lane for _, word in words for lane in range(4) if word.fresh >> lane & 1]
    # Bit k sits at sample 2k and reads samples 2k - 1 to 2k + 2
    assert marked == list(range(8)) + [16, 17]
