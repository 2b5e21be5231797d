"""Equalizer and Viterbi models against their unit pages, and a CI-sized accuracy check."""

import subprocess
import sys
from pathlib import Path

import numpy as np

import accuracy
import gen_case
from sw_model import adeq, channel, formats, mlse, viterbi
from sw_model.words import BitWord, DecisionWord, SwitchTag


def random_nrz(row, bits, seed):
    fmt = formats.FORMATS[row]
    rng = np.random.default_rng(seed)
    runs = channel.draw_runs(rng, bits // fmt.run_min + 8, fmt.run_min, fmt.run_max)
    return (np.cumsum(channel.runs_to_transitions(list(runs), bits)) & 1).astype(np.uint8)


def words_of(samples, first_clock=0):
    return [(first_clock + j, BitWord(1, (4 * j) & 0xFFFF, tuple(int(v) for v in samples[4 * j : 4 * j + 4]), 0))
            for j in range(samples.size // 4)]


def cursor(samples):
    """Samples as the equalizer gives them, five bits behind their bit."""
    return np.concatenate([np.zeros(5), samples])[: samples.size]


def decided_bits(out):
    return np.array([(word.bits >> lane) & 1 for _, word in out for lane in range(4)], dtype=np.uint8)


# Viterbi page

def test_initial_levels_follow_the_branch_table():
    assert viterbi.initial_levels(0, 100, 200) == [-400, -200, 200, 400, 400, 200, -200, -400, -200, 200]
    a, b = 60, 150
    assert viterbi.initial_levels(1, a, b) == [-2 * a - 2 * b, -2 * b, 0, 2 * b, 2 * a + 2 * b, 2 * b, 0,
                                               -2 * b, 2 * a - 2 * b, -2 * a + 2 * b]
    assert max(viterbi.initial_levels(1, 511, 511)) == 511


def test_merged_trellis_counts():
    """The fourth power of the single-step matrix, as tabled on the page."""
    expected = [[1, 1, 1, 2, 2, 1], [1, 1, 0, 1, 1, 1], [2, 2, 1, 1, 1, 1],
                [2, 2, 1, 1, 1, 1], [1, 1, 1, 1, 1, 0], [1, 1, 1, 2, 2, 1]]
    counts = [[0] * 6 for _ in range(6)]
    for j, into in enumerate(viterbi.MERGED):
        for i, paths in into:
            counts[i][j] = len(paths)
    assert counts == expected
    assert sum(1 for into in viterbi.MERGED for _ in into) == 34


def test_branch_metric_saturates():
    assert viterbi.branch_metric(511, -512) == viterbi.BM_MAX == 4080
    assert viterbi.branch_metric(10, 2) == 1


def test_clean_targets_decode_exactly_and_stay_in_the_spread_bound():
    for row in ("DVD8", "BD4"):
        cfg = formats.mode_cfg(row)
        nrz = random_nrz(row, 8_000, 3)
        ideal = mlse.pr_reference(nrz, cfg.detect.target, cfg.detect.level_a, cfg.detect.level_b)
        noisy = np.clip(np.round(ideal + np.random.default_rng(4).normal(0, 30, ideal.size)), -512, 511)
        out, unit = viterbi.run(words_of(cursor(noisy)), cfg)
        bits = decided_bits(out)
        assert out[0][1].index == 0 and out[0][0] == viterbi.LAT_WORDS + viterbi.LAT_CLOCKS
        assert np.array_equal(bits[8:], nrz[8 : bits.size])
        assert unit.spread <= 5 * viterbi.BM_MAX
        assert unit.candidate_spread < 1 << (viterbi.METRIC_W - 1)


def test_levels_follow_an_offset_and_hold_when_frozen():
    cfg = formats.mode_cfg("BD4")
    nrz = random_nrz("BD4", 20_000, 5)
    shifted = mlse.pr_reference(nrz, 0, cfg.detect.level_a, cfg.detect.level_b) + 40
    stream = words_of(cursor(np.clip(shifted, -512, 511)))
    out, moving = viterbi.run(stream, cfg)
    _, frozen = viterbi.run(stream, cfg, freeze=True)
    start = viterbi.initial_levels(0, cfg.detect.level_a, cfg.detect.level_b)
    assert frozen.levels == start
    assert all(level - first > 20 for level, first in zip(moving.levels, start))
    assert all(abs(total) < 16 * cfg.vit.threshold for total in moving.accumulator)


def test_switch_loads_levels_at_the_sample_of_bit_b():
    """A tag in lane 3 loads the table in the word after the next one."""
    aba, abba = formats.mode_cfg("BD4"), formats.mode_cfg("DVD8")
    unit = viterbi.Viterbi(aba)
    unit.set_pending(abba)
    start = viterbi.initial_levels(0, aba.detect.level_a, aba.detect.level_b)
    for j in range(20):
        tag = SwitchTag(1, 3, 1) if j == 10 else SwitchTag()
        unit.push(j, BitWord(1, 4 * j, (0, 0, 0, 0), 0, tag))
        if j in (10, 11):
            assert unit.levels == start
    assert unit.levels == viterbi.initial_levels(1, abba.detect.level_a, abba.detect.level_b)
    assert unit.threshold == abba.vit.threshold


# Equalizer page

def test_identity_taps_delay_five_bits():
    cfg = formats.mode_cfg("DVD8", eq__leak_shift=0)
    rng = np.random.default_rng(6)
    x = rng.integers(-512, 512, 400)
    out, _ = adeq.run(words_of(x), [], cfg, freeze=True)
    y = np.array([v for _, word in out for v in word.sample])
    assert np.array_equal(y[5:], x[:-5])
    assert out[0][0] == adeq.LAT_CLOCKS


def test_reference_and_quantizer_examples():
    assert adeq.reference([0, 1, 1, 1], 1, 60, 150) == 300
    assert adeq.quantize(37) == (-1, 5)
    assert adeq.quantize(-1) == (1, 0)
    assert adeq.quantize(0) == (0, 0)
    assert adeq.scaled_step(-3, 1) == -1


def test_taps_converge_towards_the_target_and_saturate():
    cfg = formats.mode_cfg("DVD8")
    nrz = random_nrz("DVD8", 24_000, 7)
    target = mlse.pr_reference(nrz, 1, cfg.detect.level_a, cfg.detect.level_b)
    x = np.clip(np.round(0.7 * target), -512, 511).astype(int)
    corrected = words_of(x)
    decisions = [(clock + 2 + 2, adeq_decision(nrz, j)) for j, (clock, _) in enumerate(corrected)]
    out, unit = adeq.run(corrected, decisions, cfg)
    y = np.array([v for _, word in out for v in word.sample])
    late = slice(20_000, 23_900)
    reference = target[late.start - 5 : late.stop - 5]
    assert np.mean(np.abs(y[late] - reference)) < 12
    assert unit.taps[adeq.CURSOR] > 1.2 * adeq.INIT_SCALE * 256
    assert all(adeq.TAP_MIN <= tap <= adeq.TAP_MAX for tap in unit.taps)


def adeq_decision(nrz, j):
    bits = sum(int(nrz[4 * j + lane]) << lane for lane in range(4))
    return DecisionWord(valid=1, index=4 * j, bits=bits)


# Accuracy, CI-sized

def test_model_viterbi_within_half_a_db_of_the_float_mlse():
    """The accuracy target at CI size on a 100,000-bit DVD8 stream: the model's error
    rate 0.5 dB above an SNR is at most the float MLSE's error rate at that SNR, and both
    are far below the threshold detector's."""
    low = accuracy.measure_stream("DVD8", 100_000, 21, 10.0)
    high = accuracy.measure_stream("DVD8", 100_000, 21, 10.5, floats=False)
    assert high["viterbi"].bits > 75_000 and low["mlse"].errors >= 20
    assert high["viterbi"].rate <= low["mlse"].rate
    assert low["viterbi"].rate < 0.05 * low["threshold"].rate


def test_level_adaptation_holds_under_asymmetry():
    """A CI-sized point of the asymmetry sweep: on DVD8 at 11 dB with a quarter bit of
    asymmetry, the adapted levels give at most a quarter of the errors of frozen ones.
    The baseline loop runs slowly and without its crossing term, so the levels have to
    take the asymmetry."""
    fields = {"asym__baseline_shift": 10, "asym__cross_shift": 0}
    adaptive = accuracy.measure_stream("DVD8", 60_000, 11, 11.0, asymmetry=0.25, floats=False,
                                       fields=fields)
    frozen = accuracy.measure_stream("DVD8", 60_000, 11, 11.0, asymmetry=0.25,
                                     freeze_levels=True, floats=False, fields=fields)
    assert frozen["viterbi"].bits > 35_000 and frozen["viterbi"].errors >= 20
    assert 4 * adaptive["viterbi"].errors <= frozen["viterbi"].errors


def test_viterbi_and_threshold_copies_share_the_index():
    """Both detectors must give the bits of one index to the detector select."""
    result = accuracy.measure_stream("BD4", 60_000, 22, 16.0, floats=False)
    assert result["index_skew"] == 0


def test_equalizer_agrees_with_the_unit_generator(tmp_path):
    """Every equalizer case, generated by the unit's own implementation of the page, gives
    the same output words, taps and error words in every clock as this model, the re-init
    case included."""
    root = Path(__file__).resolve().parents[3]
    cases = sorted((root / "dv/tests/cases/adeq").glob("*.txt"))
    assert "reinit" in [case.stem for case in cases], "no equalizer re-init case found"
    for case in cases:
        out = tmp_path / case.stem
        out.mkdir()
        subprocess.run([sys.executable, str(root / "dv/units/adeq/gen_vectors.py"), str(case), str(out),
                        "--seed", "1"], check=True, capture_output=True)
        stim = (out / "stim.txt").read_text().splitlines()
        expect = (out / "expect.txt").read_text().splitlines()
        got = adeq.replay(stim)
        assert len(got) == len(expect)
        assert all(len(line.split()) == len(expect[0].split()) for line in got)
        differ = [n for n, (a, b) in enumerate(zip(got, expect)) if a.split() != b.split()]
        assert not differ, f"{case.stem}: first difference in clock {differ[0]}"


def test_equalizer_replay_sends_errors_and_applies_re_inits(tmp_path):
    """The comparison above is only worth something if the cases carry used error words and
    the re-init case actually reloads the taps."""
    root = Path(__file__).resolve().parents[3]
    out = tmp_path / "reinit"
    out.mkdir()
    subprocess.run([sys.executable, str(root / "dv/units/adeq/gen_vectors.py"),
                    str(root / "dv/tests/cases/adeq/reinit.txt"), str(out), "--seed", "1"],
                   check=True, capture_output=True)
    lines = [line.split() for line in adeq.replay((out / "stim.txt").read_text().splitlines())]
    errors = [line[8 + adeq.TAPS :] for line in lines if line[8 + adeq.TAPS] == "1"]
    assert sum(1 for error in errors if error[-1] == "f") > 100
    assert sum(1 for error in errors if error[-1] == "0") > 10
    reloads = sum(1 for before, after in zip(lines, lines[1:])
                  if after[8 : 8 + adeq.TAPS] != before[8 : 8 + adeq.TAPS]
                  and after[8 + adeq.CURSOR] == "4000" and after[8 : 8 + adeq.CURSOR] == ["0"] * adeq.CURSOR)
    assert reloads >= 3


def test_spread_bound_holds_on_random_full_scale_samples():
    """Samples drawn anywhere in the sample range, the worst case for the metrics."""
    cfg = formats.mode_cfg("DVD8")
    rng = np.random.default_rng(9)
    samples = rng.choice([-512, 511, 0, -300, 300], size=40_000)
    _, unit = viterbi.run(words_of(samples), cfg)
    assert unit.spread <= 5 * viterbi.BM_MAX
    assert unit.candidate_spread <= 9 * viterbi.BM_MAX


def test_viterbi_agrees_with_the_unit_generator(tmp_path):
    """Every Viterbi case, generated by the unit's own implementation of the page, gives
    the same detect_o, margin_o, levels and detector select output in every clock as
    this model, the re-init case with its requests included."""
    root = Path(__file__).resolve().parents[3]
    cases = sorted((root / "dv/tests/cases/viterbi").glob("*.txt"))
    assert "reinit" in [case.stem for case in cases], "no Viterbi re-init case found"
    for case in cases:
        out = tmp_path / case.stem
        subprocess.run([sys.executable, str(root / "dv/units/viterbi/gen_vectors.py"), str(case), str(out),
                        "--seed", "1"], check=True, capture_output=True)
        stim = (out / "stim.txt").read_text().splitlines()
        expect = (out / "expect.txt").read_text().splitlines()
        got = viterbi.replay(stim)
        assert len(got) == len(expect)
        differ = [n for n, (a, b) in enumerate(zip(got, expect)) if a.split() != b.split()]
        assert not differ, f"{case.stem}: first difference in clock {differ[0]}"


def test_viterbi_replay_applies_level_re_inits(tmp_path):
    """Without its requests the replay of the re-init case must differ, so the comparison
    above does check that the model applies them."""
    root = Path(__file__).resolve().parents[3]
    out = tmp_path / "reinit"
    subprocess.run([sys.executable, str(root / "dv/units/viterbi/gen_vectors.py"),
                    str(root / "dv/tests/cases/viterbi/reinit.txt"), str(out), "--seed", "1"],
                   check=True, capture_output=True)
    stim = (out / "stim.txt").read_text().splitlines()
    assert any(line.split()[29] == "1" for line in stim)
    without = [" ".join(line.split()[:29] + ["0"] * 4) for line in stim]
    assert viterbi.replay(without) != viterbi.replay(stim)


def test_select_pairs_both_detectors_in_one_clock():
    """In the top model with the Viterbi selected, every threshold copy meets the
    Viterbi word of its own index in the same clock, and the noisy stream stays clean."""
    chan, config, ready, _ = gen_case.build("noisy", "BD4", 31, 12_000)
    config.tables[0] = formats.mode_words("BD4", detect__detector=1)
    model = accuracy.ViterbiTop(config.lines(), ready)
    pairs = []
    original = model._deliver

    def watch(clock, kind, sequence, word, created):
        if kind == accuracy.top.THRESHOLD and model._alive(kind, created, clock):
            made = model.decided.get(clock)
            pairs.append(made is not None and made.index == word.index)
        original(clock, kind, sequence, word, created)

    model._deliver = watch
    model.run(chan.valid, chan.adc)
    assert len(pairs) > 2_500 and all(pairs)
    assert model.select.copy(model.end) == 1
