/* Directed register tests at the top level, written against the software header */

#include <stdint.h>
#include <string.h>

#include "svdpi.h"
#include "sw_prml_regs.h"
#include "sw_tb_dpi.h"

#define ALL 0xFFFFFFFFu
#define MODE_WORD(m, w) (SW_PRML_MODE_BASE(m) + (uint32_t)(w) * 4u)

#define WORD_DETECT_CTRL 18
#define WORD_PR_LEVELS 19
#define WORD_SYNC_MASK 29
#define WORD_FRAMER_CTRL 30
#define WORD_ASYM_CTRL 32
#define WORD_EQ_CTRL 34
#define WORD_DEF_ENV 48
#define WORD_DEF_LEVEL 49
#define WORD_DEF_GUARD 50
#define WORD_LQC_CTRL 52
#define WORD_LQC_LIMIT 53
#define WORD_DEF_HYST 54
#define WORD_TL_ACQ 26
#define WORD_TL_GAIN 20
#define WORD_TL_LOSS 25

/* Mapped words of a mode entry and their writable bits */
static const struct {
  int word;
  uint32_t mask;
} mode_words[] = {
    {0, SW_PRML_MW_FE_CTRL_GAIN_MASK | SW_PRML_MW_FE_CTRL_OFFSET_MASK |
            SW_PRML_MW_FE_CTRL_DECIM_MASK},
    {1, SW_PRML_MW_FIR_COEF_COEF_MASK},
    {2, SW_PRML_MW_FIR_COEF_COEF_MASK},
    {3, SW_PRML_MW_FIR_COEF_COEF_MASK},
    {4, SW_PRML_MW_FIR_COEF_COEF_MASK},
    {5, SW_PRML_MW_FIR_COEF_COEF_MASK},
    {6, SW_PRML_MW_FIR_COEF_COEF_MASK},
    {7, SW_PRML_MW_FIR_COEF_COEF_MASK},
    {8, SW_PRML_MW_FIR_COEF_COEF_MASK},
    {9, SW_PRML_MW_FIR_COEF_COEF_MASK},
    {10, SW_PRML_MW_FIR_COEF_COEF_MASK},
    {11, SW_PRML_MW_FIR_COEF_COEF_MASK},
    {12, SW_PRML_MW_FIR_COEF_COEF_MASK},
    {13, SW_PRML_MW_FIR_COEF_COEF_MASK},
    {14, SW_PRML_MW_FIR_COEF_COEF_MASK},
    {15, SW_PRML_MW_FIR_COEF_COEF_MASK},
    {16, SW_PRML_MW_NCO_PERIOD_PERIOD_MASK},
    {17, SW_PRML_MW_SYNC_RUNS_ACQ_RUN_A_MASK | SW_PRML_MW_SYNC_RUNS_ACQ_RUN_B_MASK |
             SW_PRML_MW_SYNC_RUNS_ACQ_RUN_TOL_MASK | SW_PRML_MW_SYNC_RUNS_ACQ_RUN_OFFSET_MASK},
    {18, 0x1Fu},
    {19, SW_PRML_MW_PR_LEVELS_LEVEL_A_MASK | SW_PRML_MW_PR_LEVELS_LEVEL_B_MASK},
    {20, 0x1F1F1F1Fu},
    {21, 0xFF1F1F1Fu},
    {22, SW_PRML_MW_TL_FD2_FD2_RANGE_MASK | SW_PRML_MW_TL_FD2_FD2_SHIFT_MASK},
    {23, 0x00FFFFFFu},
    {24, 0xFFFFFFFFu},
    {25, 0x00FFFFFFu},
    {26, SW_PRML_MW_TL_ACQ_ACQ_TIMEOUT_MASK},
    {28, 0xFFFFFFFFu},
    {29, 0xFFFFFFFFu},
    {30, 0x0FFF0F3Fu},
    {31, SW_PRML_MW_FRAME_LEN_FRAME_LEN_MASK},
    {32, SW_PRML_MW_ASYM_CTRL_BASELINE_SHIFT_MASK | SW_PRML_MW_ASYM_CTRL_CROSS_SHIFT_MASK |
            SW_PRML_MW_ASYM_CTRL_LIMIT_LEVEL_MASK},
    {33, SW_PRML_MW_LIMIT_EQ_BOOST_MASK},
    {34, SW_PRML_MW_EQ_CTRL_MU_SHIFT_MASK | SW_PRML_MW_EQ_CTRL_LEAK_SHIFT_MASK},
    {35, SW_PRML_MW_EQ_TAP_TAP_INIT_MASK},
    {36, SW_PRML_MW_EQ_TAP_TAP_INIT_MASK},
    {37, SW_PRML_MW_EQ_TAP_TAP_INIT_MASK},
    {38, SW_PRML_MW_EQ_TAP_TAP_INIT_MASK},
    {39, SW_PRML_MW_EQ_TAP_TAP_INIT_MASK},
    {40, SW_PRML_MW_EQ_TAP_TAP_INIT_MASK},
    {41, SW_PRML_MW_EQ_TAP_TAP_INIT_MASK},
    {42, SW_PRML_MW_EQ_TAP_TAP_INIT_MASK},
    {43, SW_PRML_MW_EQ_TAP_TAP_INIT_MASK},
    {44, SW_PRML_MW_EQ_TAP_TAP_INIT_MASK},
    {45, SW_PRML_MW_EQ_TAP_TAP_INIT_MASK},
    {46, SW_PRML_MW_VIT_CTRL_THRESHOLD_MASK},
    {48, SW_PRML_MW_DEF_ENV_ATTACK_SHIFT_MASK | SW_PRML_MW_DEF_ENV_DECAY_SHIFT_MASK},
    {49, SW_PRML_MW_DEF_LEVEL_DROPOUT_LEVEL_MASK | SW_PRML_MW_DEF_LEVEL_BRIGHT_LEVEL_MASK},
    {50, SW_PRML_MW_DEF_GUARD_PRE_GUARD_MASK | SW_PRML_MW_DEF_GUARD_POST_GUARD_MASK},
    {51, SW_PRML_MW_ASYM_ACQ_BASELINE_ACQ_SHIFT_MASK | SW_PRML_MW_ASYM_ACQ_BASELINE_ACQ_WORDS_MASK},
    {52, SW_PRML_MW_LQC_CTRL_WINDOW_SHIFT_MASK | SW_PRML_MW_LQC_CTRL_SETTLE_WINDOWS_MASK |
             SW_PRML_MW_LQC_CTRL_VIOL_LIMIT_MASK},
    {53, SW_PRML_MW_LQC_LIMIT_MEAN_LIMIT_MASK | SW_PRML_MW_LQC_LIMIT_MSQ_LIMIT_MASK |
             SW_PRML_MW_LQC_LIMIT_PHASE_LIMIT_MASK},
    {54, SW_PRML_MW_DEF_HYST_DROPOUT_HYST_MASK | SW_PRML_MW_DEF_HYST_BRIGHT_HYST_MASK},
};

#define MODE_WORD_COUNT ((int)(sizeof mode_words / sizeof mode_words[0]))

/* Reset value of a mode word; the words not listed reset to zero */
static uint32_t mode_reset(int word) {
  switch (word) {
    case WORD_SYNC_MASK: return SW_PRML_MW_SYNC_MASK_RESET;
    case WORD_FRAMER_CTRL: return SW_PRML_MW_FRAMER_CTRL_RESET;
    case WORD_ASYM_CTRL: return SW_PRML_MW_ASYM_CTRL_RESET;
    case WORD_EQ_CTRL: return SW_PRML_MW_EQ_CTRL_RESET;
    case WORD_DEF_LEVEL: return SW_PRML_MW_DEF_LEVEL_RESET;
    case WORD_DEF_GUARD: return SW_PRML_MW_DEF_GUARD_RESET;
    case WORD_DEF_HYST: return SW_PRML_MW_DEF_HYST_RESET;
    case WORD_LQC_CTRL: return SW_PRML_MW_LQC_CTRL_RESET;
    case WORD_LQC_LIMIT: return SW_PRML_MW_LQC_LIMIT_RESET;
    case WORD_TL_ACQ: return SW_PRML_MW_TL_ACQ_RESET;
    default: return 0;
  }
}

/* Read-back after writing all ones: the writable bits with the clamped fields limited */
static uint32_t mode_all_ones(int word, uint32_t mask) {
  switch (word) {
    case WORD_ASYM_CTRL:
      return SW_PRML_MW_ASYM_CTRL_LIMIT_LEVEL_MASK | SW_PRML_MW_ASYM_CTRL_BASELINE_SHIFT_MASK |
             (SW_PRML_ASYM_CROSS_SHIFT_MAX << SW_PRML_MW_ASYM_CTRL_CROSS_SHIFT_SHIFT);
    case WORD_DEF_ENV:
      return SW_PRML_MW_DEF_ENV_ATTACK_SHIFT_MASK |
             (SW_PRML_DEF_DECAY_SHIFT_MAX << SW_PRML_MW_DEF_ENV_DECAY_SHIFT_SHIFT);
    case WORD_DEF_LEVEL:
      return SW_PRML_MW_DEF_LEVEL_DROPOUT_LEVEL_MASK |
             (SW_PRML_DEF_BRIGHT_LEVEL_MIN << SW_PRML_MW_DEF_LEVEL_BRIGHT_LEVEL_SHIFT);
    case WORD_TL_GAIN:
      return SW_PRML_MW_TL_GAIN_KP_ACQ_MASK | SW_PRML_MW_TL_GAIN_KI_ACQ_MASK |
             SW_PRML_MW_TL_GAIN_KI_TRACK_MASK |
             (SW_PRML_TL_KP_TRACK_MAX << SW_PRML_MW_TL_GAIN_KP_TRACK_SHIFT);
    case WORD_TL_LOSS:
      return SW_PRML_TL_LOSS_VIOL_LIMIT_MAX |
             (SW_PRML_TL_LOSS_WINDOW_MAX << SW_PRML_MW_TL_LOSS_LOSS_WINDOW_SHIFT) |
             (SW_PRML_TL_LOSS_PHASE_LEVEL_MAX << SW_PRML_MW_TL_LOSS_LOSS_PHASE_LEVEL_SHIFT);
    case WORD_LQC_CTRL:
      return SW_PRML_MW_LQC_CTRL_VIOL_LIMIT_MASK | SW_PRML_MW_LQC_CTRL_SETTLE_WINDOWS_MASK |
             SW_PRML_LQC_WINDOW_SHIFT_MAX;
    case WORD_LQC_LIMIT:
      return SW_PRML_LQC_MEAN_LIMIT_MAX |
             (SW_PRML_LQC_MSQ_LIMIT_MAX << SW_PRML_MW_LQC_LIMIT_MSQ_LIMIT_SHIFT) |
             (SW_PRML_LQC_PHASE_LIMIT_MAX << SW_PRML_MW_LQC_LIMIT_PHASE_LIMIT_SHIFT);
    default: return mask;
  }
}

/* Global registers with their reset values */
static const struct {
  uint32_t addr;
  uint32_t reset;
  int read_only;
} globals[] = {
    {SW_PRML_ID, SW_PRML_ID_VALUE, 1},
    {SW_PRML_VERSION, SW_PRML_VERSION_VALUE, 1},
    {SW_PRML_CTRL, 0, 0},
    {SW_PRML_MODE_CTRL, 0, 0},
    {SW_PRML_MODE_STATUS, 0, 1},
    {SW_PRML_STATUS, 0, 1},
    {SW_PRML_NCO_PERIOD, 0x00081F31u, 1},
    {SW_PRML_FREQ, 0, 1},
    {SW_PRML_IRQ_STATUS, 0, 0},
    {SW_PRML_IRQ_ENABLE, 0, 0},
    {SW_PRML_CNT_CTRL, 0, 0},
    {SW_PRML_CNT_ADC_CLIP_LO, 0, 1},
    {SW_PRML_CNT_ADC_CLIP_HI, 0, 1},
    {SW_PRML_CNT_RLL_CORR_LO, 0, 1},
    {SW_PRML_CNT_RLL_CORR_HI, 0, 1},
    {SW_PRML_CNT_FIFO_OVERFLOW, 0, 1},
    {SW_PRML_CNT_SYNC_FOUND, 0, 1},
    {SW_PRML_CNT_SYNC_INSERTED, 0, 1},
    {SW_PRML_CNT_SLIP, 0, 1},
    {SW_PRML_CNT_FRAME_LOST, 0, 1},
    {SW_PRML_CNT_LOCK_LOST, 0, 1},
    {SW_PRML_ADAPT_CTRL, 0, 0},
    {SW_PRML_CNT_DEFECT, 0, 1},
    {SW_PRML_CNT_VIT_DIS_LO, 0, 1},
    {SW_PRML_CNT_VIT_DIS_HI, 0, 1},
    {SW_PRML_CNT_QUALITY_FAIL, 0, 1},
    {SW_PRML_CNT_QUALITY_REINIT, 0, 1},
    {SW_PRML_DEFECT_LAST, 0, 1},
    {SW_PRML_BASELINE, 0, 1},
    {SW_PRML_CNT_ACQ_RESTART, 0, 1},
    {SW_PRML_EQ_TAP(0), 0, 1},
    {SW_PRML_EQ_TAP(1), 0, 1},
    {SW_PRML_EQ_TAP(2), 0, 1},
    {SW_PRML_EQ_TAP(3), 0, 1},
    {SW_PRML_EQ_TAP(4), 0, 1},
    {SW_PRML_EQ_TAP(5), 0, 1},
    {SW_PRML_EQ_TAP(6), 0, 1},
    {SW_PRML_EQ_TAP(7), 0, 1},
    {SW_PRML_EQ_TAP(8), 0, 1},
    {SW_PRML_EQ_TAP(9), 0, 1},
    {SW_PRML_EQ_TAP(10), 0, 1},
    {SW_PRML_VIT_LEVEL(0), 0, 1},
    {SW_PRML_VIT_LEVEL(1), 0, 1},
    {SW_PRML_VIT_LEVEL(2), 0, 1},
    {SW_PRML_VIT_LEVEL(3), 0, 1},
    {SW_PRML_VIT_LEVEL(4), 0, 1},
    {SW_PRML_VIT_LEVEL(5), 0, 1},
    {SW_PRML_VIT_LEVEL(6), 0, 1},
    {SW_PRML_VIT_LEVEL(7), 0, 1},
    {SW_PRML_VIT_LEVEL(8), 0, 1},
    {SW_PRML_VIT_LEVEL(9), 0, 1},
};

#define GLOBAL_COUNT ((int)(sizeof globals / sizeof globals[0]))

static void write_error(uint32_t addr, uint32_t data) {
  sw_apb_access(1, (int)addr, (int)data, 0xF, 0, 0, 1);
}

static void read_error(uint32_t addr) { sw_apb_access(0, (int)addr, 0, 0, 0, (int)ALL, 1); }

static void write_strobe(uint32_t addr, uint32_t data, int strb) {
  sw_apb_access(1, (int)addr, (int)data, strb, 0, 0, 0);
}

static void expect(uint32_t addr, uint32_t value) { sw_apb_read((int)addr, (int)value, (int)ALL); }

static void expect_field(uint32_t addr, uint32_t value, uint32_t mask) {
  sw_apb_read((int)addr, (int)value, (int)mask);
}

static void expect_mode_resets(void) {
  for (int m = 0; m < (int)SW_PRML_MODE_COUNT; m++) {
    for (int i = 0; i < MODE_WORD_COUNT; i++) {
      expect(MODE_WORD(m, mode_words[i].word), mode_reset(mode_words[i].word));
    }
  }
}

static void reset_values(void) {
  for (int i = 0; i < GLOBAL_COUNT; i++) expect(globals[i].addr, globals[i].reset);
  expect_mode_resets();
  sw_apb_expect_irq(0);

  /* Every writable bit set, then reset again */
  for (int m = 0; m < (int)SW_PRML_MODE_COUNT; m++) {
    for (int i = 0; i < MODE_WORD_COUNT; i++) {
      sw_apb_write((int)MODE_WORD(m, mode_words[i].word), (int)ALL);
      expect(MODE_WORD(m, mode_words[i].word),
             mode_all_ones(mode_words[i].word, mode_words[i].mask));
    }
  }
  sw_apb_write(SW_PRML_IRQ_ENABLE, (int)ALL);
  expect(SW_PRML_IRQ_ENABLE, SW_PRML_IRQ_ALL_MASK);
  sw_apb_write(SW_PRML_ADAPT_CTRL, (int)ALL);
  expect(SW_PRML_ADAPT_CTRL, SW_PRML_ADAPT_CTRL_TAP_FREEZE_MASK |
                                 SW_PRML_ADAPT_CTRL_LEVEL_FREEZE_MASK |
                                 SW_PRML_ADAPT_CTRL_BASELINE_FREEZE_MASK);
  sw_apb_write(SW_PRML_MODE_CTRL, (int)SW_PRML_MODE_CTRL_NEXT_MODE_MASK);
  expect(SW_PRML_MODE_CTRL, SW_PRML_MODE_CTRL_NEXT_MODE_MASK);
  sw_apb_reset(4);
  for (int i = 0; i < GLOBAL_COUNT; i++) expect(globals[i].addr, globals[i].reset);
  expect_mode_resets();
}

/* The first setup phase meets the internal reset release, the later ones follow it */
static void first_access(void) {
  expect(SW_PRML_ID, SW_PRML_ID_VALUE);
  sw_apb_write(SW_PRML_IRQ_ENABLE, 0x155);
  expect(SW_PRML_IRQ_ENABLE, 0x155);

  for (int gap = 0; gap < 4; gap++) {
    sw_apb_write((int)MODE_WORD(3, 16), 0x123456);
    sw_apb_reset(3);
    if (gap > 0) sw_apb_idle(gap);
    expect(MODE_WORD(3, 16), 0);
    sw_apb_write((int)MODE_WORD(3, 16), 0x654321);
    expect(MODE_WORD(3, 16), 0x654321);
    expect(SW_PRML_IRQ_ENABLE, 0);
  }

  /* A clamped write and arms as the first access after a reset */
  sw_apb_reset(3);
  sw_apb_write((int)MODE_WORD(2, WORD_LQC_LIMIT), 0);
  expect(MODE_WORD(2, WORD_LQC_LIMIT), SW_PRML_MW_LQC_LIMIT_RESET);
  sw_apb_reset(3);
  sw_apb_write((int)MODE_WORD(2, WORD_TL_ACQ), SW_PRML_ACQ_TIMEOUT_MIN - 1u);
  expect(MODE_WORD(2, WORD_TL_ACQ), SW_PRML_ACQ_TIMEOUT_MIN);
  sw_apb_reset(3);
  sw_apb_write(SW_PRML_MODE_CTRL, 0x101);
  expect(SW_PRML_MODE_STATUS, SW_PRML_MODE_STATUS_ARMED_MASK);
  sw_apb_reset(3);
  sw_apb_write((int)MODE_WORD(1, WORD_FRAMER_CTRL), 0x310);
  write_error(SW_PRML_MODE_CTRL, 0x101);
  expect(SW_PRML_MODE_STATUS, 0);
  expect(SW_PRML_IRQ_STATUS, SW_PRML_IRQ_CFG_REFUSED);
  sw_apb_reset(3);
  write_error(SW_PRML_MODE_CTRL, 0x300);
  expect(SW_PRML_IRQ_STATUS, 0);
}

static void slave_errors(void) {
  static const uint32_t unmapped[] = {0x002C, 0x0034, 0x0038, 0x003C, 0x006C, 0x0090,
                                      0x009C, 0x00CC, 0x00F8, 0x00FC, 0x0540, 0x05FC,
                                      0x0FFC, 0x2000, 0xFFFC};
  static const int reserved_words[] = {27, 47, 58, 63};

  for (size_t i = 0; i < sizeof unmapped / sizeof unmapped[0]; i++) {
    read_error(unmapped[i]);
    write_error(unmapped[i], ALL);
  }
  for (int m = 0; m < (int)SW_PRML_MODE_COUNT; m++) {
    for (size_t i = 0; i < sizeof reserved_words / sizeof reserved_words[0]; i++) {
      read_error(MODE_WORD(m, reserved_words[i]));
      write_error(MODE_WORD(m, reserved_words[i]), ALL);
    }
  }

  /* Misaligned accesses change nothing */
  for (uint32_t low = 1; low < 4; low++) {
    read_error(SW_PRML_ID + low);
    write_error(SW_PRML_IRQ_ENABLE + low, ALL);
    write_error(MODE_WORD(0, 16) + low, ALL);
  }
  expect(SW_PRML_IRQ_ENABLE, 0);
  expect(MODE_WORD(0, 16), 0);

  /* Read-only registers refuse writes and keep their value */
  for (int i = 0; i < GLOBAL_COUNT; i++) {
    if (globals[i].read_only) {
      write_error(globals[i].addr, ALL);
      expect(globals[i].addr, globals[i].reset);
    }
  }

  /* Byte strobes */
  write_strobe(SW_PRML_IRQ_ENABLE, ALL, 0x1);
  expect(SW_PRML_IRQ_ENABLE, 0xFF);
  write_strobe(SW_PRML_IRQ_ENABLE, 0, 0x2);
  expect(SW_PRML_IRQ_ENABLE, 0xFF);
  write_strobe(SW_PRML_IRQ_ENABLE, ALL, 0x2);
  expect(SW_PRML_IRQ_ENABLE, 0xFFFF);
  write_strobe(SW_PRML_IRQ_ENABLE, ALL, 0x4);
  expect(SW_PRML_IRQ_ENABLE, SW_PRML_IRQ_ALL_MASK);
  write_strobe(MODE_WORD(1, 16), 0x00ABCDEF, 0x4);
  expect(MODE_WORD(1, 16), 0x00AB0000);
  write_strobe(MODE_WORD(1, 16), 0x00ABCDEF, 0x0);
  expect(MODE_WORD(1, 16), 0x00AB0000);

  /* Clamped fields read back limited, also after a merge of byte strobes */
  sw_apb_write((int)MODE_WORD(1, WORD_EQ_CTRL), 0x0A03);
  expect(MODE_WORD(1, WORD_EQ_CTRL), 0x0A08);
  sw_apb_write((int)MODE_WORD(1, WORD_EQ_CTRL), 0x0A07);
  expect(MODE_WORD(1, WORD_EQ_CTRL), 0x0A08);
  sw_apb_write((int)MODE_WORD(1, WORD_EQ_CTRL), 0x0A09);
  expect(MODE_WORD(1, WORD_EQ_CTRL), 0x0A09);
  sw_apb_write((int)MODE_WORD(1, WORD_TL_GAIN), 0x07110105);
  expect(MODE_WORD(1, WORD_TL_GAIN), 0x070E0105);
  sw_apb_write((int)MODE_WORD(1, WORD_TL_GAIN), 0x0B0E0C05);
  expect(MODE_WORD(1, WORD_TL_GAIN), 0x0B0E0C05);
  write_strobe(MODE_WORD(1, WORD_TL_GAIN), 0x000F0000, 0x4);
  expect(MODE_WORD(1, WORD_TL_GAIN), 0x0B0E0C05);
  sw_apb_write((int)MODE_WORD(1, WORD_TL_LOSS), 0x008A833D);
  expect(MODE_WORD(1, WORD_TL_LOSS), 0x00284010);
  sw_apb_write((int)MODE_WORD(1, WORD_TL_LOSS), 0x00294111);
  expect(MODE_WORD(1, WORD_TL_LOSS), 0x00284010);
  sw_apb_write((int)MODE_WORD(1, WORD_TL_LOSS), 0x0028400C);
  expect(MODE_WORD(1, WORD_TL_LOSS), 0x0028400C);
  write_strobe(MODE_WORD(1, WORD_TL_LOSS), 0x00000011, 0x1);
  expect(MODE_WORD(1, WORD_TL_LOSS), 0x00284010);
  sw_apb_write((int)MODE_WORD(2, WORD_DEF_LEVEL), 0x00E20078);
  expect(MODE_WORD(2, WORD_DEF_LEVEL), 0x00E10090);
  sw_apb_write((int)MODE_WORD(2, WORD_DEF_LEVEL), 0x00E10080);
  expect(MODE_WORD(2, WORD_DEF_LEVEL), 0x00E10090);
  sw_apb_write((int)MODE_WORD(2, WORD_DEF_LEVEL), 0x00E1008F);
  expect(MODE_WORD(2, WORD_DEF_LEVEL), 0x00E10090);
  sw_apb_write((int)MODE_WORD(2, WORD_DEF_LEVEL), 0x00E10091);
  expect(MODE_WORD(2, WORD_DEF_LEVEL), 0x00E10091);
  sw_apb_write((int)MODE_WORD(2, WORD_DEF_LEVEL), 0x020000C0);
  expect(MODE_WORD(2, WORD_DEF_LEVEL), 0x003200C0);
  sw_apb_write((int)MODE_WORD(2, WORD_DEF_LEVEL), 0x00310000);
  expect(MODE_WORD(2, WORD_DEF_LEVEL), 0x00320090);
  sw_apb_write((int)MODE_WORD(2, WORD_DEF_LEVEL), 0x00E10000);
  expect(MODE_WORD(2, WORD_DEF_LEVEL), 0x00E10090);
  write_strobe(MODE_WORD(2, WORD_DEF_LEVEL), 0, 0x4);
  expect(MODE_WORD(2, WORD_DEF_LEVEL), 0x00320090);
  write_strobe(MODE_WORD(2, WORD_DEF_LEVEL), 0x01000000, 0x8);
  expect(MODE_WORD(2, WORD_DEF_LEVEL), 0x00E10090);
  write_strobe(MODE_WORD(2, WORD_DEF_LEVEL), 0, 0x1);
  expect(MODE_WORD(2, WORD_DEF_LEVEL), 0x00E10090);
  sw_apb_write((int)MODE_WORD(2, WORD_DEF_ENV), 0x00000301);
  expect(MODE_WORD(2, WORD_DEF_ENV), 0x00000201);
  sw_apb_write((int)MODE_WORD(2, WORD_DEF_ENV), 0x00000102);
  expect(MODE_WORD(2, WORD_DEF_ENV), 0x00000102);
  sw_apb_write((int)MODE_WORD(2, WORD_DEF_GUARD), 0x00040020);
  expect(MODE_WORD(2, WORD_DEF_GUARD), 0x00040038);
  sw_apb_write((int)MODE_WORD(2, WORD_DEF_GUARD), 0x0004003C);
  expect(MODE_WORD(2, WORD_DEF_GUARD), 0x0004003C);
  write_strobe(MODE_WORD(2, WORD_DEF_GUARD), 0x00000010, 0x1);
  expect(MODE_WORD(2, WORD_DEF_GUARD), 0x00040038);
  sw_apb_write((int)MODE_WORD(2, WORD_DEF_GUARD), 0x00003F3C);
  expect(MODE_WORD(2, WORD_DEF_GUARD), 0x0000403C);
  sw_apb_write((int)MODE_WORD(2, WORD_DEF_GUARD), 0x0000413C);
  expect(MODE_WORD(2, WORD_DEF_GUARD), 0x0000413C);
  write_strobe(MODE_WORD(2, WORD_DEF_GUARD), 0, 0x2);
  expect(MODE_WORD(2, WORD_DEF_GUARD), 0x0000403C);
  sw_apb_write((int)MODE_WORD(2, WORD_DEF_HYST), 0);
  expect(MODE_WORD(2, WORD_DEF_HYST), SW_PRML_MW_DEF_HYST_RESET);
  sw_apb_write((int)MODE_WORD(2, WORD_DEF_HYST), 0x00800070);
  expect(MODE_WORD(2, WORD_DEF_HYST), 0x00800070);
  write_strobe(MODE_WORD(2, WORD_DEF_HYST), 0x00200010, 0x5);
  expect(MODE_WORD(2, WORD_DEF_HYST), 0x00400060);
  sw_apb_write((int)MODE_WORD(3, WORD_LQC_CTRL), 0);
  expect(MODE_WORD(3, WORD_LQC_CTRL), 0x0103);
  sw_apb_write((int)MODE_WORD(3, WORD_LQC_CTRL), 0x00200F07);
  expect(MODE_WORD(3, WORD_LQC_CTRL), 0x00200F05);
  sw_apb_write((int)MODE_WORD(3, WORD_LQC_CTRL), 0x00000204);
  expect(MODE_WORD(3, WORD_LQC_CTRL), 0x00000204);
  sw_apb_write((int)MODE_WORD(3, WORD_LQC_LIMIT), 0x0041FF20);
  expect(MODE_WORD(3, WORD_LQC_LIMIT), 0x0040FF0C);
  sw_apb_write((int)MODE_WORD(3, WORD_LQC_LIMIT), 0x00403F0D);
  expect(MODE_WORD(3, WORD_LQC_LIMIT), 0x00403F00u | SW_PRML_LQC_MEAN_LIMIT_MAX);
  sw_apb_write((int)MODE_WORD(3, WORD_LQC_LIMIT), 0x00403F09);
  expect(MODE_WORD(3, WORD_LQC_LIMIT), 0x00403F09);
  write_strobe(MODE_WORD(3, WORD_LQC_LIMIT), 0x00000000, 0x6);
  expect(MODE_WORD(3, WORD_LQC_LIMIT), 0x00010109);

  /* Baseline shifts 1 to 7 and crossing shifts outside 5 to 8, whole words and by byte */
  for (uint32_t shift = 0; shift < 32; shift++) {
    uint32_t baseline = (shift == 0 || shift >= SW_PRML_ASYM_BASELINE_SHIFT_MIN)
                            ? shift
                            : SW_PRML_ASYM_BASELINE_SHIFT_MIN;
    uint32_t cross = shift < SW_PRML_ASYM_CROSS_SHIFT_MIN   ? SW_PRML_ASYM_CROSS_SHIFT_MIN
                     : shift > SW_PRML_ASYM_CROSS_SHIFT_MAX ? SW_PRML_ASYM_CROSS_SHIFT_MAX
                                                            : shift;
    sw_apb_write((int)MODE_WORD(1, WORD_ASYM_CTRL), (int)(0x00C80000u | shift << 8 | shift));
    expect(MODE_WORD(1, WORD_ASYM_CTRL), 0x00C80000u | cross << 8 | baseline);
  }
  sw_apb_write((int)MODE_WORD(2, WORD_ASYM_CTRL), 0x00C80002);
  expect(MODE_WORD(2, WORD_ASYM_CTRL), 0x00C80608);
  write_strobe(MODE_WORD(2, WORD_ASYM_CTRL), 0x00001F1F, 0x2);
  expect(MODE_WORD(2, WORD_ASYM_CTRL), 0x00C80808);
  write_strobe(MODE_WORD(2, WORD_ASYM_CTRL), 0x00000000, 0x1);
  expect(MODE_WORD(2, WORD_ASYM_CTRL), 0x00C80800);
  write_strobe(MODE_WORD(2, WORD_ASYM_CTRL), 0x00000301, 0x3);
  expect(MODE_WORD(2, WORD_ASYM_CTRL), 0x00C80608);
  write_strobe(MODE_WORD(2, WORD_ASYM_CTRL), 0x00000000, 0x4);
  expect(MODE_WORD(2, WORD_ASYM_CTRL), 0x00000608);

  /* pprot is ignored */
  sw_apb_access(1, (int)SW_PRML_IRQ_ENABLE, 0x21, 0xF, 7, 0, 0);
  sw_apb_access(0, (int)SW_PRML_IRQ_ENABLE, 0x21, 0, 7, (int)ALL, 0);

  /* Command registers read as zero */
  sw_apb_write(SW_PRML_CNT_CTRL, 1);
  expect(SW_PRML_CNT_CTRL, 0);
  expect(SW_PRML_CNT_ADC_CLIP_HI, 0);
}

/* Joint rules at arming and at the end of a soft reset */
static void safe_rules(void) {
  sw_apb_write(SW_PRML_IRQ_STATUS, (int)SW_PRML_IRQ_ALL_MASK);
  sw_apb_write(SW_PRML_IRQ_ENABLE, (int)SW_PRML_IRQ_CFG_REFUSED);

  /* 16 care bits with a tolerance of 3, armed in the next transfer */
  sw_apb_write((int)MODE_WORD(1, WORD_FRAMER_CTRL), 0x310);
  write_error(SW_PRML_MODE_CTRL, 0x101);
  expect(SW_PRML_MODE_STATUS, 0);
  expect(SW_PRML_MODE_CTRL, 0);
  expect(SW_PRML_IRQ_STATUS, SW_PRML_IRQ_CFG_REFUSED);
  sw_apb_expect_irq(1);
  write_error(SW_PRML_MODE_CTRL, 0x201);
  sw_apb_idle(2);
  expect(SW_PRML_MODE_STATUS, 0);
  expect(SW_PRML_MODE_CTRL, 0);
  sw_apb_write(SW_PRML_IRQ_STATUS, (int)SW_PRML_IRQ_CFG_REFUSED);
  sw_apb_idle(2);
  sw_apb_expect_irq(0);

  /* A tolerance of 1 is safe with 16 care bits, and the next transfer sees it */
  sw_apb_write((int)MODE_WORD(1, WORD_FRAMER_CTRL), 0x110);
  sw_apb_write(SW_PRML_MODE_CTRL, 0x101);
  expect(SW_PRML_MODE_STATUS, SW_PRML_MODE_STATUS_ARMED_MASK);
  sw_apb_write(SW_PRML_CTRL, 1);
  sw_apb_write(SW_PRML_IRQ_STATUS, (int)SW_PRML_IRQ_ALL_MASK);

  /* Masked care bits do not count, and a mask outside SYNC_LEN is ignored */
  sw_apb_write((int)MODE_WORD(1, WORD_SYNC_MASK), 0xFFFF7FFF);
  write_error(SW_PRML_MODE_CTRL, 0x201);
  sw_apb_write((int)MODE_WORD(1, WORD_SYNC_MASK), 0xFFFF8000);
  write_error(SW_PRML_MODE_CTRL, 0x201);
  sw_apb_write((int)MODE_WORD(1, WORD_FRAMER_CTRL), 0x020);
  sw_apb_write((int)MODE_WORD(1, WORD_SYNC_MASK), 0x00FF0000);
  sw_apb_write(SW_PRML_MODE_CTRL, 0x201);
  sw_apb_idle(2);
  expect(SW_PRML_MODE_STATUS, 1);

  /* Violation limit above the window, refused when the soft reset ends */
  sw_apb_write((int)MODE_WORD(1, WORD_LQC_CTRL), 0x00090003);
  expect(MODE_WORD(1, WORD_LQC_CTRL), 0x00090103);
  expect(SW_PRML_IRQ_STATUS, SW_PRML_IRQ_CFG_REFUSED);
  sw_apb_write(SW_PRML_IRQ_STATUS, (int)SW_PRML_IRQ_ALL_MASK);
  write_error(SW_PRML_CTRL, 0);
  expect(SW_PRML_CTRL, 1);
  expect(SW_PRML_IRQ_STATUS, SW_PRML_IRQ_CFG_REFUSED);
  sw_apb_write((int)MODE_WORD(1, WORD_LQC_CTRL), 0x00200005);
  sw_apb_write(SW_PRML_CTRL, 0);
  expect(SW_PRML_CTRL, 0);
  sw_apb_write(SW_PRML_IRQ_STATUS, (int)SW_PRML_IRQ_ALL_MASK);

  /* The active entry may be written unsafe; only its next load is refused */
  sw_apb_write((int)MODE_WORD(1, WORD_SYNC_MASK), 0);
  sw_apb_write(SW_PRML_CTRL, 0);
  sw_apb_write(SW_PRML_CTRL, 1);
  write_error(SW_PRML_CTRL, 0);
  sw_apb_write((int)MODE_WORD(1, WORD_SYNC_MASK), 0xFF);
  sw_apb_write(SW_PRML_CTRL, 0);
  expect(SW_PRML_CTRL, 0);

  /* With the Viterbi on PR(a,b,b,a), a = 60 takes b up to 195, so that the peak stays at
     or below SW_PRML_VIT_PEAK_MAX */
  sw_apb_write(SW_PRML_IRQ_STATUS, (int)SW_PRML_IRQ_ALL_MASK);
  sw_apb_write((int)MODE_WORD(3, WORD_DETECT_CTRL),
               (int)(SW_PRML_MW_DETECT_CTRL_TARGET_MASK | SW_PRML_MW_DETECT_CTRL_DETECTOR_MASK));
  sw_apb_write((int)MODE_WORD(3, WORD_PR_LEVELS),
               (int)(60u | ((SW_PRML_VIT_PEAK_MAX - 119u) / 2u) << SW_PRML_MW_PR_LEVELS_LEVEL_B_SHIFT));
  write_error(SW_PRML_MODE_CTRL, 0x203);
  expect(SW_PRML_IRQ_STATUS, SW_PRML_IRQ_CFG_REFUSED);
  sw_apb_write(SW_PRML_IRQ_STATUS, (int)SW_PRML_IRQ_ALL_MASK);
  sw_apb_write((int)MODE_WORD(3, WORD_PR_LEVELS),
               (int)(60u | ((SW_PRML_VIT_PEAK_MAX - 121u) / 2u) << SW_PRML_MW_PR_LEVELS_LEVEL_B_SHIFT));
  sw_apb_write(SW_PRML_MODE_CTRL, 0x203);
  sw_apb_idle(2);
  expect(SW_PRML_MODE_STATUS, 3);
  expect(SW_PRML_IRQ_STATUS, 0);
  sw_apb_write(SW_PRML_MODE_CTRL, 0x201);
  sw_apb_idle(2);
  expect(SW_PRML_MODE_STATUS, 1);

  /* A write refused by a switch rule does not report the joint rules */
  sw_apb_write(SW_PRML_IRQ_STATUS, (int)SW_PRML_IRQ_ALL_MASK);
  sw_apb_write((int)MODE_WORD(2, WORD_SYNC_MASK), 0);
  write_error(SW_PRML_MODE_CTRL, 0x102);
  write_error(SW_PRML_MODE_CTRL, 0x302);
  expect(SW_PRML_IRQ_STATUS, 0);
  sw_apb_write(SW_PRML_MODE_CTRL, 0x2);
  expect(SW_PRML_MODE_CTRL, 0x2);
  expect(SW_PRML_IRQ_STATUS, 0);
  write_error(SW_PRML_MODE_CTRL, 0x202);
  expect(SW_PRML_IRQ_STATUS, SW_PRML_IRQ_CFG_REFUSED);
  expect(SW_PRML_MODE_CTRL, 0x2);
  expect(SW_PRML_MODE_STATUS, 1);
  sw_apb_write(SW_PRML_IRQ_STATUS, (int)SW_PRML_IRQ_ALL_MASK);
  sw_apb_write(SW_PRML_IRQ_ENABLE, 0);
}

static void switch_rules(void) {
  /* Frame-boundary arm waits for framing, which never comes without a stream */
  sw_apb_write((int)MODE_WORD(1, 0), 0x40);
  sw_apb_write(SW_PRML_MODE_CTRL, 0x101);
  sw_apb_idle(2);
  expect(SW_PRML_MODE_STATUS, SW_PRML_MODE_STATUS_ARMED_MASK);
  expect(SW_PRML_MODE_CTRL, 0x1);

  /* Refused while armed */
  write_error(SW_PRML_MODE_CTRL, 0x2);
  write_error(SW_PRML_MODE_CTRL, 0x101);
  write_error(SW_PRML_MODE_CTRL, 0x201);
  write_error(MODE_WORD(1, 0), 0x80);
  write_error(MODE_WORD(1, 31), 0x24C);
  expect(SW_PRML_MODE_CTRL, 0x1);
  expect(MODE_WORD(1, 0), 0x40);
  expect(MODE_WORD(1, 31), 0);
  sw_apb_write((int)MODE_WORD(2, 0), 0x30040);
  sw_apb_write((int)MODE_WORD(0, 31), 0x24C);
  expect(MODE_WORD(2, 0), 0x30040);

  /* A soft reset cancels the armed switch */
  sw_apb_write(SW_PRML_IRQ_ENABLE, (int)SW_PRML_IRQ_SWITCH_ABORTED);
  sw_apb_write(SW_PRML_CTRL, 1);
  sw_apb_idle(2);
  expect(SW_PRML_MODE_STATUS, 0);
  expect_field(SW_PRML_IRQ_STATUS, SW_PRML_IRQ_SWITCH_ABORTED, SW_PRML_IRQ_ALL_MASK);
  sw_apb_expect_irq(1);

  /* Arm is refused under DP_RESET, a command switch is accepted */
  write_error(SW_PRML_MODE_CTRL, 0x101);
  expect(SW_PRML_MODE_STATUS, 0);
  sw_apb_write(SW_PRML_MODE_CTRL, 0x201);
  sw_apb_idle(2);
  expect(SW_PRML_MODE_STATUS, 1);
  sw_apb_write(SW_PRML_CTRL, 0);
  sw_apb_idle(2);
  expect(SW_PRML_MODE_STATUS, 1);

  /* Arm across decimation and arm with command together are refused */
  write_error(SW_PRML_MODE_CTRL, 0x102);
  write_error(SW_PRML_MODE_CTRL, 0x300);
  sw_apb_idle(2);
  expect(SW_PRML_MODE_STATUS, 1);
  expect(SW_PRML_MODE_CTRL, 0x1);

  /* Command switch back to entry 0 */
  sw_apb_write(SW_PRML_MODE_CTRL, 0x200);
  sw_apb_idle(2);
  expect(SW_PRML_MODE_STATUS, 0);
  expect(SW_PRML_MODE_CTRL, 0);

  safe_rules();
}

static void irq_w1c(void) {
  /* Raise SWITCH_ABORTED with its enable off */
  sw_apb_write(SW_PRML_MODE_CTRL, 0x100);
  sw_apb_write(SW_PRML_CTRL, 1);
  sw_apb_write(SW_PRML_CTRL, 0);
  sw_apb_idle(2);
  expect(SW_PRML_IRQ_STATUS, SW_PRML_IRQ_SWITCH_ABORTED);
  sw_apb_expect_irq(0);

  /* Enable drives irq_o a clock later */
  sw_apb_write(SW_PRML_IRQ_ENABLE, (int)SW_PRML_IRQ_ALL_MASK);
  sw_apb_idle(2);
  sw_apb_expect_irq(1);

  /* Writes of zero, other bits or a disabled byte clear nothing */
  sw_apb_write(SW_PRML_IRQ_STATUS, 0);
  write_strobe(SW_PRML_IRQ_STATUS, SW_PRML_IRQ_SWITCH_ABORTED, 0xE);
  sw_apb_write(SW_PRML_IRQ_STATUS, (int)(SW_PRML_IRQ_ALL_MASK & ~SW_PRML_IRQ_SWITCH_ABORTED));
  sw_apb_idle(2);
  expect(SW_PRML_IRQ_STATUS, SW_PRML_IRQ_SWITCH_ABORTED);
  sw_apb_expect_irq(1);

  /* Soft reset leaves status and irq_o alone */
  sw_apb_write(SW_PRML_CTRL, 1);
  sw_apb_idle(2);
  sw_apb_expect_irq(1);
  expect(SW_PRML_IRQ_STATUS, SW_PRML_IRQ_SWITCH_ABORTED);
  sw_apb_write(SW_PRML_CTRL, 0);

  /* Masking and clearing */
  sw_apb_write(SW_PRML_IRQ_ENABLE, (int)(SW_PRML_IRQ_ALL_MASK & ~SW_PRML_IRQ_SWITCH_ABORTED));
  sw_apb_idle(2);
  sw_apb_expect_irq(0);
  sw_apb_write(SW_PRML_IRQ_ENABLE, (int)SW_PRML_IRQ_ALL_MASK);
  sw_apb_write(SW_PRML_IRQ_STATUS, (int)SW_PRML_IRQ_SWITCH_ABORTED);
  sw_apb_idle(2);
  expect(SW_PRML_IRQ_STATUS, 0);
  sw_apb_expect_irq(0);

  /* A second abort sets it again */
  sw_apb_write(SW_PRML_MODE_CTRL, 0x100);
  sw_apb_write(SW_PRML_CTRL, 1);
  sw_apb_idle(2);
  sw_apb_expect_irq(1);
  sw_apb_write(SW_PRML_CTRL, 0);
  sw_apb_write(SW_PRML_IRQ_STATUS, (int)SW_PRML_IRQ_ALL_MASK);
  sw_apb_idle(2);
  sw_apb_expect_irq(0);
}

int sw_tb_reg_test(const char *name) {
  if (strcmp(name, "reg_reset") == 0) {
    reset_values();
  } else if (strcmp(name, "reg_first_access") == 0) {
    first_access();
  } else if (strcmp(name, "reg_errors") == 0) {
    slave_errors();
  } else if (strcmp(name, "reg_switch_rules") == 0) {
    switch_rules();
  } else if (strcmp(name, "reg_irq_w1c") == 0) {
    irq_w1c();
  } else {
    return -1;
  }
  return 0;
}
