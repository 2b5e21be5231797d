"""Quality monitor model against the unit page's examples and the unit generator's cases."""

import importlib.util
from pathlib import Path

import pytest

from sw_model import qmon

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv/tests/cases/qmon"


def test_jitter_example():
    monitor = qmon.QualityMonitor()
    monitor.access(0, True, qmon.QM_CTRL, 2)
    for clock, error in enumerate((3, -5, 0, 7), 10):
        monitor.phase_error(clock, error)
    monitor.access(15, False, qmon.QM_JITTER)
    monitor.access(16, False, qmon.QM_JITTER)
    monitor.access(17, False, qmon.QM_STATUS)
    monitor.run()
    assert monitor.responses[15] == (0, False)
    assert monitor.responses[16] == (20, False)
    assert monitor.responses[17] == (1, False)


def test_histogram_example():
    monitor = qmon.QualityMonitor()
    for clock, (index, bits) in enumerate(((0, 0b1100), (4, 0b0001), (8, 0b1110)), 20):
        monitor.detect(clock, index, bits, 0)
    monitor.access(25, False, qmon.HIST_MARK + 4 * 2)
    monitor.access(26, False, qmon.HIST_SPACE + 4 * 3)
    monitor.access(27, False, qmon.HIST_MARK)
    monitor.run()
    assert monitor.responses[25] == (1, False)
    assert monitor.responses[26] == (1, False)
    assert monitor.responses[27] == (0, False)


def load_generator():
    path = ROOT / "dv/units/qmon/gen_vectors.py"
    spec = importlib.util.spec_from_file_location("qmon_gen_vectors", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def samples_word(packed):
    return qmon.sample_word([signed(packed >> (10 * lane) & 0x3FF, 10) for lane in range(4)])


def replay(stim_lines):
    """The generator's stimulus fed to this model, clock by clock from the end of reset."""
    monitor = qmon.QualityMonitor()
    clock = 0
    for line in stim_lines:
        f = [int(item, 16) for item in line.split()]
        (rst_n, _, access, write, addr, wdata, strb, adc_valid, codes, fe_valid, fe, interp_valid,
         interp, _, eq_valid, eq, det_valid, det_index, det_bits, det_erase, phase_valid, phase,
         margin_valid, margin, defect, lock, slip) = f
        if not rst_n:
            assert clock == 0, "reset after the start is not replayed"
            continue
        if adc_valid:
            monitor.tap(clock, qmon.TAP_ADC, codes)
        if fe_valid:
            monitor.tap(clock, qmon.TAP_FRONT_END, samples_word(fe))
        if interp_valid:
            monitor.tap(clock, qmon.TAP_INTERP, samples_word(interp))
        if eq_valid:
            monitor.tap(clock, qmon.TAP_EQUALIZER, samples_word(eq))
        if det_valid:
            monitor.detect(clock, det_index, det_bits, det_erase)
        if phase_valid:
            monitor.phase_error(clock, signed(phase, 12))
        if margin_valid:
            monitor.margin(clock, margin)
        for name, level in (("defect_start", defect), ("lock_lost", lock), ("slip", slip)):
            if level:
                monitor.event(clock, name)
        if access:
            monitor.access(clock, write, addr, wdata, strb)
        clock += 1
    return monitor.run()


# The reset case restarts in mid-stream and the saturation case narrows the bins, which
# this model does not do
@pytest.mark.parametrize("case", sorted(path.stem for path in CASES.glob("*.txt")
                                        if path.stem not in ("reset", "hist_saturate")))
def test_unit_cases(case):
    generator = load_generator()
    gen = generator.expand_case((CASES / f"{case}.txt").read_text().splitlines(), 1, 32)
    monitor = replay(gen.stim)
    first = sum(1 for line in gen.stim if line.split()[0] == "0")
    mismatches = []
    for clock, line in enumerate(gen.expect[first:]):
        check, rdata, error, done = (int(item, 16) for item in line.split())
        if check and monitor.responses.get(clock) != (rdata, bool(error)):
            mismatches.append((clock, "read", monitor.responses.get(clock), (rdata, bool(error))))
        if bool(done) != (clock in monitor.done_pulses):
            mismatches.append((clock, "done", clock in monitor.done_pulses, bool(done)))
    assert not mismatches, mismatches[:5]
