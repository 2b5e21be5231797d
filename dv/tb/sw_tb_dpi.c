/* Register programming of the top-level testbench through the software header */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "sw_prml_regs.h"
#include "sw_tb_dpi.h"

#define REG(name) {#name, SW_PRML_##name}

/* Global registers by their header names */
static const struct {
  const char *name;
  uint32_t addr;
} registers[] = {
    REG(ID),
    REG(VERSION),
    REG(CTRL),
    REG(MODE_CTRL),
    REG(MODE_STATUS),
    REG(STATUS),
    REG(NCO_PERIOD),
    REG(FREQ),
    REG(IRQ_STATUS),
    REG(IRQ_ENABLE),
    REG(CNT_CTRL),
    REG(CNT_ADC_CLIP_LO),
    REG(CNT_ADC_CLIP_HI),
    REG(CNT_RLL_CORR_LO),
    REG(CNT_RLL_CORR_HI),
    REG(CNT_FIFO_OVERFLOW),
    REG(CNT_SYNC_FOUND),
    REG(CNT_SYNC_INSERTED),
    REG(CNT_SLIP),
    REG(CNT_FRAME_LOST),
    REG(CNT_LOCK_LOST),
    REG(ADAPT_CTRL),
    REG(CNT_DEFECT),
    REG(CNT_VIT_DIS_LO),
    REG(CNT_VIT_DIS_HI),
    REG(DEFECT_LAST),
    REG(QM_CTRL),
    REG(QM_JITTER),
    REG(QM_MARGIN),
    REG(QM_STATUS),
    REG(CAP_CTRL),
    REG(CAP_STATUS),
    REG(BASELINE),
};

#define MAX_LINES 4096

typedef struct {
  int timed_clock; /* -1 for a setup line */
  uint32_t addr;
  uint32_t value;
  int read;      /* a timed read checks value under mask */
  uint32_t mask;
} config_line_t;

static config_line_t lines[MAX_LINES];
static int line_count;
static int next_timed;
static int last_clock = -1;

static void report(const char *format, const char *a, int b) {
  char message[256];
  snprintf(message, sizeof message, format, a, b);
  sw_tb_error(message);
}

static int lookup_reg(const char *name, uint32_t *addr) {
  for (size_t i = 0; i < sizeof registers / sizeof registers[0]; i++) {
    if (strcmp(registers[i].name, name) == 0) {
      *addr = registers[i].addr;
      return 1;
    }
  }
  return 0;
}

static int parse_hex(const char *text, uint32_t *value) {
  char *end;
  unsigned long parsed;
  if (text == NULL) return 0;
  parsed = strtoul(text, &end, 16);
  if (*end != '\0' || parsed > 0xFFFFFFFFul) return 0;
  *value = (uint32_t)parsed;
  return 1;
}

static int parse_dec(const char *text, long *value) {
  char *end;
  if (text == NULL) return 0;
  *value = strtol(text, &end, 10);
  return *end == '\0';
}

/* REG <NAME> <value>, with the tokens after the keyword */
static int parse_reg(char **tokens, int count, config_line_t *line) {
  if (count != 2 || !lookup_reg(tokens[0], &line->addr)) return 0;
  return parse_hex(tokens[1], &line->value);
}

int sw_tb_config_open(const char *path) {
  FILE *file = fopen(path, "r");
  char text[512];
  int number = 0;

  line_count = 0;
  next_timed = 0;
  last_clock = -1;
  if (file == NULL) return -1;

  while (fgets(text, sizeof text, file) != NULL) {
    char *tokens[8];
    int count = 0;
    char *hash = strchr(text, '#');
    config_line_t line = {-1, 0, 0, 0, 0};
    int ok = 0;

    number++;
    if (hash != NULL) *hash = '\0';
    for (char *token = strtok(text, " \t\r\n"); token != NULL && count < 8;
         token = strtok(NULL, " \t\r\n")) {
      tokens[count++] = token;
    }
    if (count == 0) continue;

    if (strcmp(tokens[0], "MODE") == 0 && count == 4) {
      long mode, word;
      if (parse_dec(tokens[1], &mode) && parse_dec(tokens[2], &word) && mode >= 0 &&
          mode < (long)SW_PRML_MODE_COUNT && word >= 0 && word < (long)SW_PRML_MODE_WORDS &&
          parse_hex(tokens[3], &line.value)) {
        line.addr = SW_PRML_MODE_BASE(mode) + (uint32_t)word * 4u;
        ok = 1;
      }
    } else if (strcmp(tokens[0], "REG") == 0) {
      ok = parse_reg(tokens + 1, count - 1, &line);
    } else if (strcmp(tokens[0], "TIMED") == 0 && count >= 3 && strcmp(tokens[2], "REG") == 0) {
      long clock;
      if (parse_dec(tokens[1], &clock) && clock >= 0 && clock >= last_clock) {
        line.timed_clock = (int)clock;
        last_clock = (int)clock;
        ok = parse_reg(tokens + 3, count - 3, &line);
      }
    } else if (strcmp(tokens[0], "TIMED") == 0 && count == 6 && strcmp(tokens[2], "READ") == 0) {
      /* TIMED <clock> READ <NAME> <value> <mask> */
      long clock;
      if (parse_dec(tokens[1], &clock) && clock >= 0 && clock >= last_clock &&
          lookup_reg(tokens[3], &line.addr) && parse_hex(tokens[4], &line.value) &&
          parse_hex(tokens[5], &line.mask)) {
        line.timed_clock = (int)clock;
        line.read = 1;
        last_clock = (int)clock;
        ok = 1;
      }
    }

    if (!ok || line_count == MAX_LINES) {
      report("%s line %d not understood", path, number);
      fclose(file);
      return -1;
    }
    lines[line_count++] = line;
  }
  fclose(file);
  return line_count;
}

/* DP_RESET is held around the table so that stream clock 0 starts from a clean datapath */
void sw_tb_config_setup(void) {
  sw_apb_write(SW_PRML_CTRL, SW_PRML_CTRL_DP_RESET_MASK);
  for (int i = 0; i < line_count; i++) {
    if (lines[i].timed_clock < 0) sw_apb_write((int)lines[i].addr, (int)lines[i].value);
  }
  sw_apb_write(SW_PRML_CTRL, 0);
  while (next_timed < line_count && lines[next_timed].timed_clock < 0) next_timed++;
}

void sw_tb_config_timed(int clock) {
  while (next_timed < line_count) {
    config_line_t *line = &lines[next_timed];
    if (line->timed_clock < 0) {
      next_timed++;
      continue;
    }
    if (line->timed_clock > clock) break;
    if (line->read) {
      sw_apb_access(0, (int)line->addr, (int)line->value, 0xF, 0, (int)line->mask, 0);
    } else {
      sw_apb_timed_write(line->timed_clock, (int)line->addr, (int)line->value);
    }
    next_timed++;
  }
}

int sw_tb_config_last_clock(void) { return last_clock; }

/* READ <addr> <value> <mask> <error> and WRITE <addr> <value> <mask> <error> lines of
   reads.txt, checked after the stream drained. A write's mask is not used. */
int sw_tb_reads_run(const char *path) {
  FILE *file = fopen(path, "r");
  char text[256];
  int number = 0;
  int queued = 0;

  if (file == NULL) return -1;
  while (fgets(text, sizeof text, file) != NULL) {
    char keyword[16];
    unsigned addr, value, mask;
    int error;
    char *hash = strchr(text, '#');

    number++;
    if (hash != NULL) *hash = '\0';
    if (strspn(text, " \t\r\n") == strlen(text)) continue;
    if (sscanf(text, "%15s %x %x %x %d", keyword, &addr, &value, &mask, &error) != 5 ||
        (strcmp(keyword, "READ") != 0 && strcmp(keyword, "WRITE") != 0) ||
        (error != 0 && error != 1)) {
      report("%s line %d not understood", path, number);
      fclose(file);
      return -1;
    }
    if (strcmp(keyword, "WRITE") == 0) {
      sw_apb_access(1, (int)addr, (int)value, 0xF, 0, 0, error);
    } else {
      sw_apb_access(0, (int)addr, (int)value, 0xF, 0, (int)mask, error);
    }
    queued++;
  }
  fclose(file);
  return queued;
}
