/* Register map of the software header for the testbench */

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../sw/tsd_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Register flags of the testbench, beside the header's build-reset flag */
#define REG_BUILD      0x1u /* reset value set by the build, checked by the test */
#define REG_LOG        0x2u /* a register of an error log */

struct tsd_reg {
  const char *name;
  uint32_t    offset;
  uint32_t    reset;
  uint32_t    defined;
  uint32_t    rw_mask;
  uint32_t    w1c_mask;
  uint32_t    wc_mask;
  uint32_t    w1s_mask;
  uint32_t    flags;
};

/* The header's tables, fixed registers and one log block */
#define FIXED_ROW(name, offset, reset, defined, rw, w1c, wc, w1s, flags) \
  {#name, offset, reset, defined, rw, w1c, wc, w1s, (flags) & TSD_REG_FLAG_BUILD_RESET ? REG_BUILD : 0u},
#define LOG_ROW(name, offset, reset, defined, rw, w1c, wc, w1s, flags) \
  {#name, offset, reset, defined, rw, w1c, wc, w1s, REG_LOG},

static const struct tsd_reg fixed_rows[] = {TSD_REGS_TABLE(FIXED_ROW)};
static const struct tsd_reg log_rows[] = {TSD_LOG_TABLE(LOG_ROW)};

#define COUNT_OF(table) ((int)(sizeof(table) / sizeof((table)[0])))

/* Registers of the build: the fixed ones, then the log blocks of the sources it has */
#define MAX_ROWS (COUNT_OF(fixed_rows) + TSD_SOURCES * COUNT_OF(log_rows))

static struct tsd_reg registers[MAX_ROWS];
static char log_names[MAX_ROWS][32];
static int register_count;

int tsd_regs_build(int cores, int l2_build)
{
  register_count = 0;
  for (int index = 0; index < COUNT_OF(fixed_rows); index++) {
    registers[register_count++] = fixed_rows[index];
  }
  for (uint32_t source = 0; source < TSD_SOURCES; source++) {
    if (!tsd_log_present(source, (uint32_t)cores, l2_build)) continue;
    for (int index = 0; index < COUNT_OF(log_rows); index++) {
      struct tsd_reg *row = &registers[register_count];
      *row = log_rows[index];
      row->offset = TSD_REG_LOG(source, log_rows[index].offset);
      snprintf(log_names[register_count], sizeof(log_names[0]), "%s[%u]", log_rows[index].name,
               source);
      row->name = log_names[register_count];
      register_count++;
    }
  }
  return register_count;
}

/* Offsets of the tables against the header's own macros; returns the number that differ */
#define CHECK_FIXED(name, offset, ...) mismatches += (offset) != TSD_REG_##name;
#define CHECK_LOG(name, offset, ...) mismatches += (offset) != TSD_##name;

int tsd_regs_table_mismatches(void)
{
  int mismatches = 0;
  TSD_REGS_TABLE(CHECK_FIXED)
  TSD_LOG_TABLE(CHECK_LOG)
  return mismatches;
}

/* Named constants of the header that the tests use */
#define HEADER_VALUE(name) {#name, (uint32_t)(name)}

struct tsd_const {
  const char *name;
  uint32_t    value;
};

static const struct tsd_const constants[] = {
  HEADER_VALUE(TSD_ACCESS_RO),
  HEADER_VALUE(TSD_ACCESS_RW),
  HEADER_VALUE(TSD_ACCESS_W1C),
  HEADER_VALUE(TSD_ACCESS_W1S),
  HEADER_VALUE(TSD_ACCESS_WC),
  HEADER_VALUE(TSD_REG_ID),
  HEADER_VALUE(TSD_REG_VERSION),
  HEADER_VALUE(TSD_REG_HWCFG),
  HEADER_VALUE(TSD_REG_LRSC_WINDOW),
  HEADER_VALUE(TSD_REG_ERR_STATUS),
  HEADER_VALUE(TSD_REG_ERR_IRQ_EN),
  HEADER_VALUE(TSD_REG_ERR_COUNT),
  HEADER_VALUE(TSD_REG_ERR_FIRST_INFO),
  HEADER_VALUE(TSD_REG_ERR_FIRST_ADDR_LO),
  HEADER_VALUE(TSD_REG_ERR_FIRST_ADDR_HI),
  HEADER_VALUE(TSD_REG_INJ_CTRL),
  HEADER_VALUE(TSD_REG_INJ_STATUS),
  HEADER_VALUE(TSD_REG_MAINT_CTRL),
  HEADER_VALUE(TSD_REG_MAINT_ADDR_LO),
  HEADER_VALUE(TSD_REG_MAINT_ADDR_HI),
  HEADER_VALUE(TSD_REG_MAINT_STATUS),
  HEADER_VALUE(TSD_LOG_BASE),
  HEADER_VALUE(TSD_LOG_STRIDE),
  HEADER_VALUE(TSD_LOG_INFO),
  HEADER_VALUE(TSD_LOG_ADDR_LO),
  HEADER_VALUE(TSD_LOG_ADDR_HI),
  HEADER_VALUE(TSD_LOG_COUNT),
  HEADER_VALUE(TSD_LOG_REGS),
  HEADER_VALUE(TSD_SRC_AXI),
  HEADER_VALUE(TSD_SRC_L2_BANK(0)),
  HEADER_VALUE(TSD_SRC_L1_MAX),
  HEADER_VALUE(TSD_SRC_L2_BANKS),
  HEADER_VALUE(TSD_SOURCES),
  HEADER_VALUE(TSD_ID_VALUE),
  HEADER_VALUE(TSD_VERSION_MAJOR_SHIFT),
  HEADER_VALUE(TSD_VERSION_MAJOR_MASK),
  HEADER_VALUE(TSD_VERSION_MINOR_SHIFT),
  HEADER_VALUE(TSD_VERSION_MINOR_MASK),
  HEADER_VALUE(TSD_VERSION_VALUE),
  HEADER_VALUE(TSD_HWCFG_CORES_SHIFT),
  HEADER_VALUE(TSD_HWCFG_CORES_MASK),
  HEADER_VALUE(TSD_HWCFG_THREADS_SHIFT),
  HEADER_VALUE(TSD_HWCFG_THREADS_MASK),
  HEADER_VALUE(TSD_HWCFG_L2_SHIFT),
  HEADER_VALUE(TSD_HWCFG_L2_MASK),
  HEADER_VALUE(TSD_LRSC_WINDOW_CYCLES_SHIFT),
  HEADER_VALUE(TSD_LRSC_WINDOW_CYCLES_MASK),
  HEADER_VALUE(TSD_LRSC_WINDOW_RESET),
  HEADER_VALUE(TSD_ERR_AXI_RD_SLVERR),
  HEADER_VALUE(TSD_ERR_AXI_RD_DECERR),
  HEADER_VALUE(TSD_ERR_AXI_WR_SLVERR),
  HEADER_VALUE(TSD_ERR_AXI_WR_DECERR),
  HEADER_VALUE(TSD_ERR_ECC_CORR),
  HEADER_VALUE(TSD_ERR_ECC_UNCORR),
  HEADER_VALUE(TSD_ERR_STORE_DROP),
  HEADER_VALUE(TSD_ERR_KINDS),
  HEADER_VALUE(TSD_ERR_KIND_ALL),
  HEADER_VALUE(TSD_IRQ_MAINT_DONE),
  HEADER_VALUE(TSD_IRQ_CLASSES),
  HEADER_VALUE(TSD_IRQ_CLASS_ALL),
  HEADER_VALUE(TSD_ERR_STATUS_RESET),
  HEADER_VALUE(TSD_ERR_IRQ_EN_RESET),
  HEADER_VALUE(TSD_ERR_COUNT_RESET),
  HEADER_VALUE(TSD_ERR_COUNT_MAX),
  HEADER_VALUE(TSD_ERR_FIRST_KIND_SHIFT),
  HEADER_VALUE(TSD_ERR_FIRST_KIND_MASK),
  HEADER_VALUE(TSD_ERR_FIRST_SRC_SHIFT),
  HEADER_VALUE(TSD_ERR_FIRST_SRC_MASK),
  HEADER_VALUE(TSD_ERR_FIRST_VALID_SHIFT),
  HEADER_VALUE(TSD_ERR_FIRST_VALID_MASK),
  HEADER_VALUE(TSD_ERR_FIRST_INFO_RESET),
  HEADER_VALUE(TSD_ERR_FIRST_ADDR_HI_MASK),
  HEADER_VALUE(TSD_ERR_FIRST_ADDR_RESET),
  HEADER_VALUE(TSD_LOG_INFO_KIND_SHIFT),
  HEADER_VALUE(TSD_LOG_INFO_KIND_MASK),
  HEADER_VALUE(TSD_LOG_INFO_ORIGIN_SHIFT),
  HEADER_VALUE(TSD_LOG_INFO_ORIGIN_MASK),
  HEADER_VALUE(TSD_LOG_INFO_SYNDROME_SHIFT),
  HEADER_VALUE(TSD_LOG_INFO_SYNDROME_MASK),
  HEADER_VALUE(TSD_LOG_INFO_OVERFLOW_SHIFT),
  HEADER_VALUE(TSD_LOG_INFO_OVERFLOW_MASK),
  HEADER_VALUE(TSD_LOG_INFO_VALID_SHIFT),
  HEADER_VALUE(TSD_LOG_INFO_VALID_MASK),
  HEADER_VALUE(TSD_LOG_INFO_RESET),
  HEADER_VALUE(TSD_ORIGIN_PIPE),
  HEADER_VALUE(TSD_ORIGIN_COPY),
  HEADER_VALUE(TSD_ORIGIN_MEM),
  HEADER_VALUE(TSD_SYNDROME_POISON),
  HEADER_VALUE(TSD_SYNDROME_RESP_MASK),
  HEADER_VALUE(TSD_LOG_COUNT_CORR_SHIFT),
  HEADER_VALUE(TSD_LOG_COUNT_CORR_MASK),
  HEADER_VALUE(TSD_LOG_COUNT_UNCORR_SHIFT),
  HEADER_VALUE(TSD_LOG_COUNT_UNCORR_MASK),
  HEADER_VALUE(TSD_LOG_COUNT_MAX),
  HEADER_VALUE(TSD_LOG_COUNT_RESET),
  HEADER_VALUE(TSD_INJ_CTRL_TARGET_SHIFT),
  HEADER_VALUE(TSD_INJ_CTRL_TARGET_MASK),
  HEADER_VALUE(TSD_INJ_CTRL_WORD_SHIFT),
  HEADER_VALUE(TSD_INJ_CTRL_WORD_MASK),
  HEADER_VALUE(TSD_INJ_CTRL_DOUBLE_SHIFT),
  HEADER_VALUE(TSD_INJ_CTRL_DOUBLE_MASK),
  HEADER_VALUE(TSD_INJ_CTRL_BIT0_SHIFT),
  HEADER_VALUE(TSD_INJ_CTRL_BIT0_MASK),
  HEADER_VALUE(TSD_INJ_CTRL_BIT1_SHIFT),
  HEADER_VALUE(TSD_INJ_CTRL_BIT1_MASK),
  HEADER_VALUE(TSD_INJ_CTRL_ARM_SHIFT),
  HEADER_VALUE(TSD_INJ_CTRL_ARM_MASK),
  HEADER_VALUE(TSD_INJ_CTRL_RESET),
  HEADER_VALUE(TSD_INJ_CODE_BITS),
  HEADER_VALUE(TSD_INJ_STATUS_SET_SHIFT),
  HEADER_VALUE(TSD_INJ_STATUS_SET_MASK),
  HEADER_VALUE(TSD_INJ_STATUS_WAY_SHIFT),
  HEADER_VALUE(TSD_INJ_STATUS_WAY_MASK),
  HEADER_VALUE(TSD_INJ_STATUS_TARGET_SHIFT),
  HEADER_VALUE(TSD_INJ_STATUS_TARGET_MASK),
  HEADER_VALUE(TSD_INJ_STATUS_FIRED_SHIFT),
  HEADER_VALUE(TSD_INJ_STATUS_FIRED_MASK),
  HEADER_VALUE(TSD_INJ_STATUS_RESET),
  HEADER_VALUE(TSD_MAINT_CTRL_OP_SHIFT),
  HEADER_VALUE(TSD_MAINT_CTRL_OP_MASK),
  HEADER_VALUE(TSD_MAINT_CTRL_SCOPE_SHIFT),
  HEADER_VALUE(TSD_MAINT_CTRL_SCOPE_MASK),
  HEADER_VALUE(TSD_MAINT_CTRL_TARGET_SHIFT),
  HEADER_VALUE(TSD_MAINT_CTRL_TARGET_MASK),
  HEADER_VALUE(TSD_MAINT_CTRL_START_SHIFT),
  HEADER_VALUE(TSD_MAINT_CTRL_START_MASK),
  HEADER_VALUE(TSD_MAINT_CTRL_RESET),
  HEADER_VALUE(TSD_MAINT_OP_INVALIDATE),
  HEADER_VALUE(TSD_MAINT_OP_CLEAN),
  HEADER_VALUE(TSD_MAINT_OP_FLUSH),
  HEADER_VALUE(TSD_MAINT_SCOPE_L1),
  HEADER_VALUE(TSD_MAINT_SCOPE_L2),
  HEADER_VALUE(TSD_MAINT_SCOPE_LINE),
  HEADER_VALUE(TSD_MAINT_SCOPE_ALL),
  HEADER_VALUE(TSD_MAINT_ADDR_LO_MASK),
  HEADER_VALUE(TSD_MAINT_ADDR_HI_MASK),
  HEADER_VALUE(TSD_MAINT_ADDR_RESET),
  HEADER_VALUE(TSD_MAINT_STATUS_BUSY_SHIFT),
  HEADER_VALUE(TSD_MAINT_STATUS_BUSY_MASK),
  HEADER_VALUE(TSD_MAINT_STATUS_DONE_SHIFT),
  HEADER_VALUE(TSD_MAINT_STATUS_DONE_MASK),
  HEADER_VALUE(TSD_MAINT_STATUS_RESET),
  HEADER_VALUE(TSD_REG_FLAG_BUILD_RESET),
};

/* Register table, one row by index */
int tsd_regs_count(void) { return register_count; }

static const struct tsd_reg *row(int index)
{
  static const struct tsd_reg none = {"", 0xFFFFFFFFu, 0u, 0u, 0u, 0u, 0u, 0u, 0u};
  if ((index < 0) || (index >= register_count)) return &none;
  return &registers[index];
}

const char *tsd_regs_name(int index) { return row(index)->name; }
unsigned int tsd_regs_offset(int index) { return row(index)->offset; }
unsigned int tsd_regs_reset(int index) { return row(index)->reset; }
unsigned int tsd_regs_defined(int index) { return row(index)->defined; }
unsigned int tsd_regs_rw_mask(int index) { return row(index)->rw_mask; }
unsigned int tsd_regs_w1c_mask(int index) { return row(index)->w1c_mask; }
unsigned int tsd_regs_wc_mask(int index) { return row(index)->wc_mask; }
unsigned int tsd_regs_w1s_mask(int index) { return row(index)->w1s_mask; }
unsigned int tsd_regs_flags(int index) { return row(index)->flags; }

/* Header constants by name; a name not in the table reports found = 0 */
int tsd_header_has(const char *name)
{
  for (int index = 0; index < COUNT_OF(constants); index++) {
    if (strcmp(constants[index].name, name) == 0) return 1;
  }
  return 0;
}

unsigned int tsd_header_value(const char *name)
{
  for (int index = 0; index < COUNT_OF(constants); index++) {
    if (strcmp(constants[index].name, name) == 0) return constants[index].value;
  }
  return 0xFFFFFFFFu;
}

#ifdef __cplusplus
}
#endif
