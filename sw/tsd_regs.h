/* Tsodilo-L1D register map */

#ifndef TSD_REGS_H
#define TSD_REGS_H

#include <stdint.h>

/*
 * The block is an APB4 slave with 32-bit registers at word-aligned offsets in a 4 KiB window.
 * An access to an offset not listed here, or to one that is not word aligned, ends with a
 * slave error, reads as zero and has no effect. Writes to read-only registers are ignored.
 * Write strobes select the bytes written.
 */

/* Register offsets */
#define TSD_REG_ID                  0x000u /* RO */
#define TSD_REG_VERSION             0x004u /* RO */
#define TSD_REG_HWCFG               0x008u /* RO */
#define TSD_REG_LRSC_WINDOW         0x010u /* RW */
#define TSD_REG_ERR_STATUS          0x020u /* W1C */
#define TSD_REG_ERR_IRQ_EN          0x024u /* RW */
#define TSD_REG_ERR_COUNT           0x028u /* RO, any write clears */
#define TSD_REG_ERR_FIRST_INFO      0x030u /* RO, bit 31 W1C */
#define TSD_REG_ERR_FIRST_ADDR_LO   0x034u /* RO */
#define TSD_REG_ERR_FIRST_ADDR_HI   0x038u /* RO */

/* Reserved windows for later register groups */
#define TSD_REGS_ECC_LOG_BASE       0x100u
#define TSD_REGS_ECC_LOG_SIZE       0x100u
#define TSD_REGS_ECC_INJECT_BASE    0x200u
#define TSD_REGS_ECC_INJECT_SIZE    0x100u
#define TSD_REGS_MAINT_BASE         0x300u
#define TSD_REGS_MAINT_SIZE         0x100u

/* Identification */
#define TSD_ID_VALUE                0x5453444Cu /* "TSDL" */
#define TSD_VERSION_MAJOR_SHIFT     16u
#define TSD_VERSION_MAJOR_MASK      0xFFFF0000u
#define TSD_VERSION_MINOR_SHIFT     0u
#define TSD_VERSION_MINOR_MASK      0x0000FFFFu
#define TSD_VERSION_VALUE           0x00010000u /* 1.0 */

/* HWCFG fields, set by the build */
#define TSD_HWCFG_CORES_SHIFT       0u
#define TSD_HWCFG_CORES_MASK        0x0000000Fu
#define TSD_HWCFG_THREADS_SHIFT     4u
#define TSD_HWCFG_THREADS_MASK      0x000000F0u
#define TSD_HWCFG_L2_SHIFT          8u
#define TSD_HWCFG_L2_MASK           0x00000100u

/* LR/SC forward-progress window in cycles */
#define TSD_LRSC_WINDOW_CYCLES_SHIFT 0u
#define TSD_LRSC_WINDOW_CYCLES_MASK 0x0000FFFFu
#define TSD_LRSC_WINDOW_RESET       0x00000080u

/* Error kinds, one status and enable bit each */
#define TSD_ERR_AXI_RD_SLVERR       0u
#define TSD_ERR_AXI_RD_DECERR       1u
#define TSD_ERR_AXI_WR_SLVERR       2u
#define TSD_ERR_AXI_WR_DECERR       3u
#define TSD_ERR_ECC_CORR            4u
#define TSD_ERR_ECC_UNCORR          5u
#define TSD_ERR_STORE_DROP          6u
#define TSD_ERR_KINDS               7u
#define TSD_ERR_KIND_BIT(kind)      (1u << (kind))
#define TSD_ERR_KIND_ALL            0x0000007Fu

/* Error sources: an L1 reports its core number */
#define TSD_ERR_SRC_MEM_PORT        8u

/* ERR_STATUS and ERR_IRQ_EN use the error kind bits */
#define TSD_ERR_STATUS_RESET        0x00000000u
#define TSD_ERR_IRQ_EN_RESET        0x00000000u

/* ERR_COUNT saturates at all ones */
#define TSD_ERR_COUNT_RESET         0x00000000u
#define TSD_ERR_COUNT_MAX           0xFFFFFFFFu

/*
 * ERR_FIRST_INFO and the two address registers hold the first error seen while VALID is clear.
 * When several sources report in one cycle, the lowest source number is captured. Writing 1
 * to VALID clears the capture and rearms it. Every error sets its kind bit in ERR_STATUS and counts.
 */
#define TSD_ERR_FIRST_KIND_SHIFT    0u
#define TSD_ERR_FIRST_KIND_MASK     0x00000007u
#define TSD_ERR_FIRST_SRC_SHIFT     8u
#define TSD_ERR_FIRST_SRC_MASK      0x00000F00u
#define TSD_ERR_FIRST_VALID_SHIFT   31u
#define TSD_ERR_FIRST_VALID_MASK    0x80000000u
#define TSD_ERR_FIRST_INFO_RESET    0x00000000u

/* ERR_FIRST_ADDR_HI holds physical address bits 39 to 32 */
#define TSD_ERR_FIRST_ADDR_HI_MASK  0x000000FFu
#define TSD_ERR_FIRST_ADDR_RESET    0x00000000u

/* Accessors for a memory-mapped base */
#define TSD_REG_PTR(base, offset) \
  ((volatile uint32_t *)((uintptr_t)(base) + (offset)))

static inline uint32_t tsd_reg_read(uintptr_t base, uint32_t offset)
{
  return *TSD_REG_PTR(base, offset);
}

static inline void tsd_reg_write(uintptr_t base, uint32_t offset, uint32_t value)
{
  *TSD_REG_PTR(base, offset) = value;
}

#endif /* TSD_REGS_H */
