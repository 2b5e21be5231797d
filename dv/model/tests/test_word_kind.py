"""Word kinds that travel with the decision words from the timing loop to the framer."""

import gen_case
import measure
from sw_model import framer, timing_loop, top

HELD = (timing_loop.HOLD, timing_loop.HOLD_EXPIRED)


def run_recorded(monkeypatch, scenario, row, seed, bits):
    """The top model on a gen_case stream, with the state after every word's step in the
    timing loop and the kind that every framer-input word arrives with."""
    chan, config, _, _ = gen_case.build(scenario, row, seed, bits)
    stepped, judged = [], []
    loop_push, framer_push = timing_loop.TimingLoop.push, framer.Framer.push

    def loop_recording(unit, clock, word, hold_req=0):
        out = loop_push(unit, clock, word, hold_req)
        stepped.append((word.index, unit.state))
        return out

    def framer_recording(unit, clock, word, lock_state, *rest):
        judged.append((word.index, lock_state, word.erase))
        return framer_push(unit, clock, word, lock_state, *rest)

    monkeypatch.setattr(timing_loop.TimingLoop, "push", loop_recording)
    monkeypatch.setattr(framer.Framer, "push", framer_recording)
    model = top.Top(config.lines())
    beats = model.run(chan.valid, chan.adc)
    truth = {"transitions": chan.transitions, "nrz": chan.nrz, "frame_start": chan.frame_start,
             "defect": chan.defect}
    return stepped, judged, measure.measure(truth, beats, chan.sampled_bits)


def test_framer_judges_each_word_by_its_own_step(monkeypatch):
    """A dropout that ends 18 bits into the archive sync at 9,660. The framer sees the state
    that the loop reached with the same word, so a held word lies wholly inside the defect's
    erasure, the sync at 9,660 is inserted in a holding word and the frame after it closes
    without frame_error at the sync found at 11,592."""
    stepped, judged, result = run_recorded(monkeypatch, "abrupt_sync_end_vit", "ARC", 1,
                                                  13_000)

    # Same words in the same order, each with the state after its own step
    assert [(index, kind) for index, kind, _ in judged] == stepped[: len(judged)]
    assert len(stepped) - len(judged) < 32

    held = [(index, erase) for index, kind, erase in judged if kind in HELD]
    assert held, "the dropout never held the loop"
    assert all(erase == 0xF for _, erase in held)

    assert result["defect_resume_bits"] is not None
    assert result["defect_resume_bits"] <= 300
    assert result["defect_silent_errors"] == 0
    assert result["silent_errors"] == 0


def test_hold_seen_only_over_the_defect_before_a_nearby_sync(monkeypatch):
    """Two short dropouts on BD4 from -2 %, the second 83 bits after the sync at 11,592.
    No clean word ahead of the second dropout is taken as a holding word, so the sync at
    11,592 is found and the bits after the first dropout resume after its post-guard."""
    stepped, judged, result = run_recorded(monkeypatch, "abrupt_after_sync_vit", "BD4", 1,
                                              13_000)
    assert [(index, kind) for index, kind, _ in judged] == stepped[: len(judged)]
    assert all(erase == 0xF for _, kind, erase in judged if kind in HELD)
    assert [item["resume_bits"] <= 300 for item in result["defects"]] == [True, True]
    assert result["defect_silent_errors"] == 0
