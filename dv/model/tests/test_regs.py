"""Register model against the clamps, joint rules and examples of the interface page."""

from sw_model import fields as F
from sw_model import regs


def mode_addr(mode, word):
    return regs.MODE_BASE + mode * regs.MODE_STRIDE + 4 * word


def write(rf, addr, value, strb=0xF):
    if isinstance(addr, str):
        addr = regs.GLOBALS[addr]
    return rf.step(regs.Access(True, addr, value, strb))


def read(rf, addr):
    if isinstance(addr, str):
        addr = regs.GLOBALS[addr]
    return rf.step(regs.Access(False, addr))


def refused_bit():
    return 1 << regs.IRQ_BITS["cfg_refused"]


# Clamps


def test_mu_shift_example():
    rf = regs.RegisterFile()
    assert write(rf, mode_addr(1, F.MW_EQ_CTRL), 0x0000_0A03) == (0, False)
    assert read(rf, mode_addr(1, F.MW_EQ_CTRL)) == (0x0000_0A08, False)


def test_bright_level_is_signed():
    rf = regs.RegisterFile()
    addr = mode_addr(0, F.MW_DEF_LEVEL)
    for written, stored in ((0, 50), (0x3FF, 50), (0x200, 50), (49, 50), (50, 50),
                            (128, 128), (225, 225), (226, 225), (300, 225), (0x1FF, 225)):
        write(rf, addr, written << 16 | 192)
        assert read(rf, addr)[0] == stored << 16 | 192, written


def test_defect_clamps():
    rf = regs.RegisterFile()
    write(rf, mode_addr(1, F.MW_DEF_ENV), 0x0000_1F1F)
    assert read(rf, mode_addr(1, F.MW_DEF_ENV))[0] == 0x0000_021F
    for written, stored in ((0, 144), (0x7F, 144), (128, 144), (143, 144), (144, 144),
                            (145, 145), (0x3FF, 0x3FF)):
        write(rf, mode_addr(1, F.MW_DEF_LEVEL), 0x0080_0000 | written)
        assert read(rf, mode_addr(1, F.MW_DEF_LEVEL))[0] == 0x0080_0000 | stored, written
    write(rf, mode_addr(1, F.MW_DEF_GUARD), 0x0004_0020)
    assert read(rf, mode_addr(1, F.MW_DEF_GUARD))[0] == 0x0004_0038
    write(rf, mode_addr(1, F.MW_DEF_GUARD), 0x0004_00FF)
    assert read(rf, mode_addr(1, F.MW_DEF_GUARD))[0] == 0x0004_00FF
    write(rf, mode_addr(1, F.MW_DEF_HYST), 0)
    assert read(rf, mode_addr(1, F.MW_DEF_HYST))[0] == 0x0040_0060
    write(rf, mode_addr(1, F.MW_DEF_HYST), 0x03FF_03FF)
    assert read(rf, mode_addr(1, F.MW_DEF_HYST))[0] == 0x03FF_03FF


def test_lock_quality_clamps():
    rf = regs.RegisterFile()
    write(rf, mode_addr(2, F.MW_LQC_CTRL), 0x00FF_0000)
    assert read(rf, mode_addr(2, F.MW_LQC_CTRL))[0] == 0x00FF_0103
    write(rf, mode_addr(2, F.MW_LQC_CTRL), 0x0000_0F07)
    assert read(rf, mode_addr(2, F.MW_LQC_CTRL))[0] == 0x0000_0F05
    write(rf, mode_addr(2, F.MW_LQC_LIMIT), 0x00FF_FFFF)
    assert read(rf, mode_addr(2, F.MW_LQC_LIMIT))[0] == 0x0040_FF0C
    write(rf, mode_addr(2, F.MW_LQC_LIMIT), 0)
    assert read(rf, mode_addr(2, F.MW_LQC_LIMIT))[0] == 0x0001_0101


def test_asymmetry_shift_clamps():
    rf = regs.RegisterFile()
    addr = mode_addr(1, F.MW_ASYM_CTRL)
    assert read(rf, addr)[0] == 0x0000_0600
    write(rf, addr, 0x00C8_0002)
    assert read(rf, addr)[0] == 0x00C8_0608
    write(rf, addr, 0x0000_1F00)
    assert read(rf, addr)[0] == 0x0000_0800
    for shift in range(32):
        write(rf, addr, shift << 8 | shift)
        baseline = shift if shift == 0 or shift >= 8 else 8
        cross = min(max(shift, 6), 8)
        assert read(rf, addr)[0] == cross << 8 | baseline, shift


def test_asymmetry_clamp_reaches_the_units():
    rf = regs.RegisterFile()
    write(rf, mode_addr(0, F.MW_ASYM_CTRL), 0x00C8_0002)
    active = rf.cfg_active().asym
    assert (active.baseline_shift, active.cross_shift) == (8, 6)


def test_strobes_keep_a_clamped_field():
    rf = regs.RegisterFile()
    addr = mode_addr(0, F.MW_LQC_CTRL)
    write(rf, addr, 0x0000_0004)
    write(rf, addr, 0x0008_0000, strb=0b0100)
    assert read(rf, addr)[0] == 0x0008_0104


def test_reset_values_are_safe():
    rf = regs.RegisterFile()
    for mode in range(regs.MODES):
        assert regs.entry_safe(rf.tables[mode])
        assert read(rf, mode_addr(mode, F.MW_FRAMER_CTRL))[0] == 0x20
        assert read(rf, mode_addr(mode, F.MW_LQC_LIMIT))[0] == 0x0001_0101
    assert read(rf, mode_addr(3, F.MW_DEF_LEVEL))[0] == 0x0032_0090
    assert read(rf, mode_addr(3, F.MW_DEF_GUARD))[0] == 0x0000_4038
    assert read(rf, mode_addr(3, F.MW_DEF_HYST))[0] == 0x0040_0060
    assert read(rf, mode_addr(3, F.MW_EQ_CTRL))[0] == 0x0000_0008
    for mode in range(regs.MODES):
        assert regs.clamp(F.MW_DEF_GUARD, rf.tables[mode][F.MW_DEF_GUARD]) == 0x0000_4038


def test_timing_loop_clamps():
    """The issue's settings store the largest safe gain and loss-test fields."""
    rf = regs.RegisterFile()
    write(rf, mode_addr(1, F.MW_TL_GAIN), 0x0711_0105)
    assert read(rf, mode_addr(1, F.MW_TL_GAIN))[0] == 0x070E_0105
    write(rf, mode_addr(1, F.MW_TL_LOSS), 0x008A_833D)
    assert read(rf, mode_addr(1, F.MW_TL_LOSS))[0] == 0x0028_4010
    write(rf, mode_addr(1, F.MW_TL_LOSS), 0x001C_400C)
    assert read(rf, mode_addr(1, F.MW_TL_LOSS))[0] == 0x001C_400C
    write(rf, mode_addr(1, F.MW_DEF_GUARD), 0x0000_3F3C)
    assert read(rf, mode_addr(1, F.MW_DEF_GUARD))[0] == 0x0000_403C


# Joint rules


def test_arm_refused_then_accepted():
    """Entry 1 at its reset values with SYNC_LEN 16 and TOLERANCE 3 has 16 care bits
    against 32."""
    rf = regs.RegisterFile()
    write(rf, mode_addr(1, F.MW_FRAMER_CTRL), 0x0000_0310)
    assert write(rf, "MODE_CTRL", 0x0000_0101) == (0, True)
    assert rf.irq_status & refused_bit()
    assert read(rf, "MODE_CTRL")[0] == 0 and not rf.armed
    write(rf, mode_addr(1, F.MW_FRAMER_CTRL), 0x0000_0110)
    assert write(rf, "MODE_CTRL", 0x0000_0101) == (0, False)
    assert rf.armed and read(rf, "MODE_CTRL")[0] == 1


def test_switch_now_refused_keeps_active_entry():
    rf = regs.RegisterFile()
    write(rf, mode_addr(2, F.MW_LQC_CTRL), 0x0009_0003)
    assert write(rf, "MODE_CTRL", 0x0000_0202) == (0, True)
    assert not rf.switch_now and rf.active_mode == 0 and rf.next_mode == 0
    write(rf, mode_addr(2, F.MW_LQC_CTRL), 0x0009_0004)
    assert write(rf, "MODE_CTRL", 0x0000_0202) == (0, False)
    assert rf.switch_now


def test_release_of_unsafe_active_entry_refused():
    rf = regs.RegisterFile()
    write(rf, "CTRL", 1)
    write(rf, mode_addr(0, F.MW_SYNC_MASK), 0x0000_00FF)
    write(rf, mode_addr(0, F.MW_FRAMER_CTRL), 0x0000_0120)
    assert write(rf, "CTRL", 0) == (0, True)
    assert rf.dp_reset and not rf.load_active and rf.irq_status & refused_bit()
    write(rf, mode_addr(0, F.MW_FRAMER_CTRL), 0x0000_0020)
    assert write(rf, "CTRL", 0) == (0, False)
    assert not rf.dp_reset and rf.load_active


def test_switch_rule_comes_first():
    """Both command bits at once are refused by the switch rules, so CFG_REFUSED stays
    clear although the entry is unsafe too."""
    rf = regs.RegisterFile()
    write(rf, mode_addr(1, F.MW_SYNC_MASK), 0)
    assert write(rf, "MODE_CTRL", 0x0000_0301) == (0, True)
    assert not rf.irq_status & refused_bit()
    assert write(rf, "MODE_CTRL", 0x0000_0001) == (0, False)
    assert not rf.irq_status & refused_bit() and rf.next_mode == 1


def test_sync_length_above_32_counts_32_bits():
    words = regs.reset_entry()
    words[F.MW_FRAMER_CTRL] = 0x0000_033F
    assert regs.entry_safe(words)
    words[F.MW_SYNC_MASK] = 0x7FFF_FFFF
    assert not regs.entry_safe(words)


def test_viterbi_target_rule():
    words = regs.reset_entry()
    assert regs.entry_safe(words)
    words[F.MW_DETECT_CTRL] = 0x9
    for levels, safe in ((0x0096_003C, True), (0x0000_001E, False), (0x00C4_003C, False),
                         (0x00C3_003C, True), (0x0014_000A, False)):
        words[F.MW_PR_LEVELS] = levels
        assert regs.entry_safe(words) == safe
    words[F.MW_DETECT_CTRL] = 0x8
    words[F.MW_PR_LEVELS] = 0x00C8_0064
    assert regs.entry_safe(words)
    words[F.MW_DETECT_CTRL] = 0x1
    words[F.MW_PR_LEVELS] = 0x0000_001E
    assert regs.entry_safe(words)


# Status and counters


def test_quality_status_and_counters():
    rf = regs.RegisterFile()
    rf.step(events={"quality_fail": 1, "quality_reinit": 1},
            status={"quality_ok": 1, "frame_confirmed": 1, "lock_state": 2})
    assert read(rf, "STATUS")[0] == 0x182
    assert read(rf, "CNT_QUALITY_FAIL")[0] == 1
    assert read(rf, "CNT_QUALITY_REINIT")[0] == 1
    assert rf.irq_status == 1 << regs.IRQ_BITS["quality_fail"]
    write(rf, "IRQ_ENABLE", 0xFFFF_FFFF)
    assert read(rf, "IRQ_ENABLE")[0] == 0x3FFFF


def test_top_stays_in_reset_when_release_is_refused():
    """An active entry with too few care bits for its tolerance keeps DP_RESET set, so no
    word leaves."""
    import numpy as np

    from sw_model import formats, top

    config = regs.Config()
    config.tables[0] = formats.mode_words("BD4", framer__mask=0xFF)
    model = top.Top(config.lines())
    assert model.registers.dp_reset
    assert model.registers.irq_status & refused_bit()
    valid = np.ones(400, dtype=bool)
    codes = np.tile(np.array([[200, 200, 60, 60]], dtype=np.uint8), (400, 1))
    assert model.run(valid, codes, tail=256) == []


def test_in_flight_holds_until_armed_falls():
    """The framer's request lasts one clock, IN_FLIGHT stays high until the switch is done."""
    rf = regs.RegisterFile()
    write(rf, "MODE_CTRL", 0x0000_0101)
    rf.step(status={"switch_in_flight": 1})
    rf.step(status={"switch_in_flight": 0})
    for _ in range(4):
        rf.step()
    assert read(rf, "MODE_STATUS")[0] == 0x300
    rf.step(events={"switch_done": 1})
    assert read(rf, "MODE_STATUS")[0] == 0x001


def test_in_flight_never_without_armed():
    rf = regs.RegisterFile()
    rf.step(status={"switch_in_flight": 1})
    rf.step()
    assert read(rf, "MODE_STATUS")[0] == 0
