/* Register names of the case files resolved through the driver header */

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "sw_prml_regs.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" int sw_reg_address(const char *name);
#endif

struct named_offset {
  const char *name;
  uint32_t offset;
};

static const struct named_offset global_registers[] = {
    {"ID", SW_PRML_ID},
    {"VERSION", SW_PRML_VERSION},
    {"CTRL", SW_PRML_CTRL},
    {"MODE_CTRL", SW_PRML_MODE_CTRL},
    {"MODE_STATUS", SW_PRML_MODE_STATUS},
    {"STATUS", SW_PRML_STATUS},
    {"NCO_PERIOD", SW_PRML_NCO_PERIOD},
    {"FREQ", SW_PRML_FREQ},
    {"IRQ_STATUS", SW_PRML_IRQ_STATUS},
    {"IRQ_ENABLE", SW_PRML_IRQ_ENABLE},
    {"CNT_CTRL", SW_PRML_CNT_CTRL},
    {"CNT_ADC_CLIP_LO", SW_PRML_CNT_ADC_CLIP_LO},
    {"CNT_ADC_CLIP_HI", SW_PRML_CNT_ADC_CLIP_HI},
    {"CNT_RLL_CORR_LO", SW_PRML_CNT_RLL_CORR_LO},
    {"CNT_RLL_CORR_HI", SW_PRML_CNT_RLL_CORR_HI},
    {"CNT_FIFO_OVERFLOW", SW_PRML_CNT_FIFO_OVERFLOW},
    {"CNT_SYNC_FOUND", SW_PRML_CNT_SYNC_FOUND},
    {"CNT_SYNC_INSERTED", SW_PRML_CNT_SYNC_INSERTED},
    {"CNT_SLIP", SW_PRML_CNT_SLIP},
    {"CNT_FRAME_LOST", SW_PRML_CNT_FRAME_LOST},
    {"CNT_LOCK_LOST", SW_PRML_CNT_LOCK_LOST},
    {"ADAPT_CTRL", SW_PRML_ADAPT_CTRL},
    {"CNT_DEFECT", SW_PRML_CNT_DEFECT},
    {"CNT_VIT_DIS_LO", SW_PRML_CNT_VIT_DIS_LO},
    {"CNT_VIT_DIS_HI", SW_PRML_CNT_VIT_DIS_HI},
    {"DEFECT_LAST", SW_PRML_DEFECT_LAST},
    {"BASELINE", SW_PRML_BASELINE},
    {"CNT_QUALITY_FAIL", SW_PRML_CNT_QUALITY_FAIL},
    {"CNT_QUALITY_REINIT", SW_PRML_CNT_QUALITY_REINIT},
    {"CNT_QUALITY_RESTART", SW_PRML_CNT_QUALITY_RESTART},
    {"CNT_ACQ_RESTART", SW_PRML_CNT_ACQ_RESTART},
};

static const struct named_offset mode_words[] = {
    {"FE_CTRL", SW_PRML_MW_FE_CTRL},
    {"NCO_PERIOD", SW_PRML_MW_NCO_PERIOD},
    {"DETECT_CTRL", SW_PRML_MW_DETECT_CTRL},
    {"PR_LEVELS", SW_PRML_MW_PR_LEVELS},
    {"TL_GAIN", SW_PRML_MW_TL_GAIN},
    {"TL_FD1", SW_PRML_MW_TL_FD1},
    {"TL_FD2", SW_PRML_MW_TL_FD2},
    {"TL_LOCK", SW_PRML_MW_TL_LOCK},
    {"TL_HOLD", SW_PRML_MW_TL_HOLD},
    {"TL_LOSS", SW_PRML_MW_TL_LOSS},
    {"TL_ACQ", SW_PRML_MW_TL_ACQ},
    {"SYNC_PATTERN", SW_PRML_MW_SYNC_PATTERN},
    {"SYNC_MASK", SW_PRML_MW_SYNC_MASK},
    {"FRAMER_CTRL", SW_PRML_MW_FRAMER_CTRL},
    {"FRAME_LEN", SW_PRML_MW_FRAME_LEN},
    {"ASYM_CTRL", SW_PRML_MW_ASYM_CTRL},
    {"LIMIT_EQ", SW_PRML_MW_LIMIT_EQ},
    {"EQ_CTRL", SW_PRML_MW_EQ_CTRL},
    {"VIT_CTRL", SW_PRML_MW_VIT_CTRL},
    {"DEF_ENV", SW_PRML_MW_DEF_ENV},
    {"DEF_LEVEL", SW_PRML_MW_DEF_LEVEL},
    {"DEF_GUARD", SW_PRML_MW_DEF_GUARD},
    {"DEF_HYST", SW_PRML_MW_DEF_HYST},
    {"ASYM_ACQ", SW_PRML_MW_ASYM_ACQ},
    {"LQC_CTRL", SW_PRML_MW_LQC_CTRL},
    {"LQC_LIMIT", SW_PRML_MW_LQC_LIMIT},
};

#define COUNT_OF(table) (sizeof(table) / sizeof((table)[0]))

static int find(const struct named_offset *table, size_t count, const char *name) {
  for (size_t i = 0; i < count; i++) {
    if (strcmp(table[i].name, name) == 0) {
      return (int)table[i].offset;
    }
  }
  return -1;
}

static int indexed_word(const char *word, const char *prefix, uint32_t base_of_zero,
                        unsigned taps) {
  size_t length = strlen(prefix);
  char *end;
  unsigned long tap;

  if (strncmp(word, prefix, length) != 0 || word[length] == '\0') {
    return -1;
  }
  tap = strtoul(word + length, &end, 10);
  if (*end != '\0' || tap >= taps) {
    return -1;
  }
  return (int)(base_of_zero + 4u * (uint32_t)tap);
}

/* Byte address of NAME, EQ_TAPk, VIT_LEVELk, MODEm.WORD, MODEm.FIR_COEFk, MODEm.EQ_TAPk or 0xHHHH;
   -1 if unknown */
int sw_reg_address(const char *name) {
  char *end;
  int offset;

  if (strncmp(name, "0x", 2) == 0) {
    unsigned long raw = strtoul(name + 2, &end, 16);
    return (*end == '\0' && raw <= 0xFFFFu) ? (int)raw : -1;
  }

  if (strncmp(name, "MODE", 4) == 0 && name[4] >= '0' && name[4] <= '3' && name[5] == '.') {
    const char *word = name + 6;
    uint32_t base = SW_PRML_MODE_BASE(name[4] - '0');

    offset = find(mode_words, COUNT_OF(mode_words), word);
    if (offset < 0) {
      offset = indexed_word(word, "FIR_COEF", SW_PRML_MW_FIR_COEF(0), SW_PRML_FIR_TAPS);
    }
    if (offset < 0) {
      offset = indexed_word(word, "EQ_TAP", SW_PRML_MW_EQ_TAP(0), SW_PRML_EQ_TAPS);
    }
    return offset < 0 ? -1 : (int)(base + (uint32_t)offset);
  }

  offset = find(global_registers, COUNT_OF(global_registers), name);
  if (offset < 0) {
    offset = indexed_word(name, "EQ_TAP", SW_PRML_EQ_TAP(0), SW_PRML_EQ_TAP_COUNT);
  }
  if (offset < 0) {
    offset = indexed_word(name, "VIT_LEVEL", SW_PRML_VIT_LEVEL(0), SW_PRML_VIT_LEVEL_COUNT);
  }
  return offset;
}
