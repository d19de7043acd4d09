/* Register map of the software header for the testbench */

#include <stdint.h>
#include <string.h>

#include "../../sw/tsd_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Register flags */
#define REG_BUILD      0x1u /* reset value set by the build, checked by the test */
#define REG_WRITE_CLR  0x2u /* any write clears the register */
#define REG_ACTION     0x4u /* a write starts an action, so the test writes it only on purpose */
#define REG_VOLATILE   0x8u /* hardware may change it while idle */

struct tsd_reg {
  const char *name;
  uint32_t    offset;
  uint32_t    reset;
  uint32_t    rw_mask;
  uint32_t    w1c_mask;
  uint32_t    flags;
};

/* Every register of the header, with its access type from the interface's register map */
static const struct tsd_reg registers[] = {
  {"ID", TSD_REG_ID, TSD_ID_VALUE, 0u, 0u, 0u},
  {"VERSION", TSD_REG_VERSION, TSD_VERSION_VALUE, 0u, 0u, 0u},
  {"HWCFG", TSD_REG_HWCFG, 0u, 0u, 0u, REG_BUILD},
  {"LRSC_WINDOW", TSD_REG_LRSC_WINDOW, TSD_LRSC_WINDOW_RESET, TSD_LRSC_WINDOW_CYCLES_MASK, 0u,
   0u},
  {"ERR_STATUS", TSD_REG_ERR_STATUS, TSD_ERR_STATUS_RESET, 0u, TSD_ERR_KIND_ALL, 0u},
  {"ERR_IRQ_EN", TSD_REG_ERR_IRQ_EN, TSD_ERR_IRQ_EN_RESET, TSD_ERR_KIND_ALL, 0u, 0u},
  {"ERR_COUNT", TSD_REG_ERR_COUNT, TSD_ERR_COUNT_RESET, 0u, 0u, REG_WRITE_CLR},
  {"ERR_FIRST_INFO", TSD_REG_ERR_FIRST_INFO, TSD_ERR_FIRST_INFO_RESET, 0u,
   TSD_ERR_FIRST_VALID_MASK, 0u},
  {"ERR_FIRST_ADDR_LO", TSD_REG_ERR_FIRST_ADDR_LO, TSD_ERR_FIRST_ADDR_RESET, 0u, 0u, 0u},
  {"ERR_FIRST_ADDR_HI", TSD_REG_ERR_FIRST_ADDR_HI, TSD_ERR_FIRST_ADDR_RESET, 0u, 0u, 0u},
};

/* Named constants of the header that the tests use */
#define HEADER_VALUE(name) {#name, (uint32_t)(name)}

struct tsd_const {
  const char *name;
  uint32_t    value;
};

static const struct tsd_const constants[] = {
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
  HEADER_VALUE(TSD_ID_VALUE),
  HEADER_VALUE(TSD_VERSION_VALUE),
  HEADER_VALUE(TSD_HWCFG_CORES_SHIFT),
  HEADER_VALUE(TSD_HWCFG_CORES_MASK),
  HEADER_VALUE(TSD_HWCFG_THREADS_SHIFT),
  HEADER_VALUE(TSD_HWCFG_THREADS_MASK),
  HEADER_VALUE(TSD_HWCFG_L2_SHIFT),
  HEADER_VALUE(TSD_HWCFG_L2_MASK),
  HEADER_VALUE(TSD_LRSC_WINDOW_CYCLES_MASK),
  HEADER_VALUE(TSD_LRSC_WINDOW_RESET),
  HEADER_VALUE(TSD_ERR_AXI_RD_SLVERR),
  HEADER_VALUE(TSD_ERR_AXI_RD_DECERR),
  HEADER_VALUE(TSD_ERR_AXI_WR_SLVERR),
  HEADER_VALUE(TSD_ERR_AXI_WR_DECERR),
  HEADER_VALUE(TSD_ERR_ECC_CORR),
  HEADER_VALUE(TSD_ERR_ECC_UNCORR),
  HEADER_VALUE(TSD_ERR_STORE_DROP),
  HEADER_VALUE(TSD_ERR_KIND_ALL),
  HEADER_VALUE(TSD_ERR_SRC_MEM_PORT),
  HEADER_VALUE(TSD_ERR_COUNT_MAX),
  HEADER_VALUE(TSD_ERR_FIRST_KIND_SHIFT),
  HEADER_VALUE(TSD_ERR_FIRST_KIND_MASK),
  HEADER_VALUE(TSD_ERR_FIRST_SRC_SHIFT),
  HEADER_VALUE(TSD_ERR_FIRST_SRC_MASK),
  HEADER_VALUE(TSD_ERR_FIRST_VALID_MASK),
  HEADER_VALUE(TSD_ERR_FIRST_ADDR_HI_MASK),
  HEADER_VALUE(TSD_REGS_ECC_LOG_BASE),
  HEADER_VALUE(TSD_REGS_ECC_INJECT_BASE),
  HEADER_VALUE(TSD_REGS_MAINT_BASE),
};

#define COUNT_OF(table) ((int)(sizeof(table) / sizeof((table)[0])))

/* Register table, one row by index */
int tsd_regs_count(void) { return COUNT_OF(registers); }

static const struct tsd_reg *row(int index)
{
  static const struct tsd_reg none = {"", 0xFFFFFFFFu, 0u, 0u, 0u, 0u};
  if ((index < 0) || (index >= COUNT_OF(registers))) return &none;
  return &registers[index];
}

const char *tsd_regs_name(int index) { return row(index)->name; }
unsigned int tsd_regs_offset(int index) { return row(index)->offset; }
unsigned int tsd_regs_reset(int index) { return row(index)->reset; }
unsigned int tsd_regs_rw_mask(int index) { return row(index)->rw_mask; }
unsigned int tsd_regs_w1c_mask(int index) { return row(index)->w1c_mask; }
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
