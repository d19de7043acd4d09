/* Tsodilo-L1D register map */

#ifndef TSD_REGS_H
#define TSD_REGS_H

#include <stdint.h>

/*
 * The block is an APB4 slave with 32-bit registers at word-aligned offsets in a 4 KiB window.
 * An access to an offset not listed here, or to one that is not word aligned, ends with a
 * slave error, reads as zero and has no effect. The other slave errors are listed with the
 * registers that cause them. Writes to read-only bits are ignored, and write strobes select
 * the bytes written.
 */

/* Access types, as used in the tables */
#define TSD_ACCESS_RO               0u /* read only */
#define TSD_ACCESS_RW               1u /* read and write */
#define TSD_ACCESS_W1C              2u /* write one to clear */
#define TSD_ACCESS_W1S              3u /* reads zero, write one to start */
#define TSD_ACCESS_WC               4u /* any write clears the field */

/* Register offsets */
#define TSD_REG_ID                  0x000u /* RO */
#define TSD_REG_VERSION             0x004u /* RO */
#define TSD_REG_HWCFG               0x008u /* RO */
#define TSD_REG_LRSC_WINDOW         0x010u /* RW */
#define TSD_REG_ERR_STATUS          0x020u /* W1C */
#define TSD_REG_ERR_IRQ_EN          0x024u /* RW */
#define TSD_REG_ERR_COUNT           0x028u /* WC */
#define TSD_REG_ERR_FIRST_INFO      0x030u /* RO, bit 31 W1C */
#define TSD_REG_ERR_FIRST_ADDR_LO   0x034u /* RO */
#define TSD_REG_ERR_FIRST_ADDR_HI   0x038u /* RO */
#define TSD_REG_INJ_CTRL            0x600u /* RW */
#define TSD_REG_INJ_STATUS          0x604u /* RO, bit 31 W1C */
#define TSD_REG_MAINT_CTRL          0x700u /* RW, bit 31 W1S */
#define TSD_REG_MAINT_ADDR_LO       0x704u /* RW */
#define TSD_REG_MAINT_ADDR_HI       0x708u /* RW */
#define TSD_REG_MAINT_STATUS        0x70Cu /* RO, bit 1 W1C */

/* Error log of one source, four registers in a block of 0x20 bytes */
#define TSD_LOG_BASE                0x400u
#define TSD_LOG_STRIDE              0x020u
#define TSD_LOG_INFO                0x000u /* RO, bits 31 and 30 W1C */
#define TSD_LOG_ADDR_LO             0x004u /* RO */
#define TSD_LOG_ADDR_HI             0x008u /* RO */
#define TSD_LOG_COUNT               0x00Cu /* WC per field */
#define TSD_LOG_REGS                4u
#define TSD_REG_LOG(src, reg)       (TSD_LOG_BASE + (src) * TSD_LOG_STRIDE + (reg))

/* Error sources, also the injection targets (the AXI port is no target) */
#define TSD_SRC_L1(core)            (core)
#define TSD_SRC_AXI                 8u
#define TSD_SRC_L2_BANK(bank)       (9u + (bank))
#define TSD_SRC_L1_MAX              8u
#define TSD_SRC_L2_BANKS            4u
#define TSD_SOURCES                 13u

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

/* Error kinds, also interrupt classes 0 to 6 */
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

/* Interrupt classes: the error kinds and the end of a maintenance operation */
#define TSD_IRQ_MAINT_DONE          7u
#define TSD_IRQ_CLASSES             8u
#define TSD_IRQ_CLASS_BIT(cls)      (1u << (cls))
#define TSD_IRQ_CLASS_ALL           0x000000FFu

/* ERR_STATUS and ERR_IRQ_EN use the interrupt class bits */
#define TSD_ERR_STATUS_RESET        0x00000000u
#define TSD_ERR_IRQ_EN_RESET        0x00000000u

/* ERR_COUNT counts the errors of every source and saturates at all ones */
#define TSD_ERR_COUNT_RESET         0x00000000u
#define TSD_ERR_COUNT_MAX           0xFFFFFFFFu

/*
 * ERR_FIRST_INFO and the two address registers hold the first error of any source seen while
 * VALID is clear. When several sources report in one cycle, the lowest source number is
 * captured. Writing 1 to VALID clears the capture and rearms it.
 */
#define TSD_ERR_FIRST_KIND_SHIFT    0u
#define TSD_ERR_FIRST_KIND_MASK     0x00000007u
#define TSD_ERR_FIRST_SRC_SHIFT     8u
#define TSD_ERR_FIRST_SRC_MASK      0x00000F00u
#define TSD_ERR_FIRST_VALID_SHIFT   31u
#define TSD_ERR_FIRST_VALID_MASK    0x80000000u
#define TSD_ERR_FIRST_INFO_RESET    0x00000000u

/* ERR_FIRST_ADDR_HI and LOG_ADDR_HI hold physical address bits 39 to 32 */
#define TSD_ERR_FIRST_ADDR_HI_MASK  0x000000FFu
#define TSD_ERR_FIRST_ADDR_RESET    0x00000000u

/*
 * LOG_INFO captures the first error of its source while VALID is clear. An error that finds
 * VALID set is counted and sets OVERFLOW. Writing 1 to VALID clears VALID, OVERFLOW and the
 * capture. Writing 1 to OVERFLOW clears OVERFLOW alone.
 */
#define TSD_LOG_INFO_KIND_SHIFT     0u
#define TSD_LOG_INFO_KIND_MASK      0x00000007u
#define TSD_LOG_INFO_ORIGIN_SHIFT   4u
#define TSD_LOG_INFO_ORIGIN_MASK    0x00000030u
#define TSD_LOG_INFO_SYNDROME_SHIFT 8u
#define TSD_LOG_INFO_SYNDROME_MASK  0x0000FF00u
#define TSD_LOG_INFO_OVERFLOW_SHIFT 30u
#define TSD_LOG_INFO_OVERFLOW_MASK  0x40000000u
#define TSD_LOG_INFO_VALID_SHIFT    31u
#define TSD_LOG_INFO_VALID_MASK     0x80000000u
#define TSD_LOG_INFO_RESET          0x00000000u

/* ORIGIN values */
#define TSD_ORIGIN_PIPE             0u /* L1 pipeline read or L2 read for a request */
#define TSD_ORIGIN_COPY             1u /* copy-out, supply, victim or maintenance read */
#define TSD_ORIGIN_MEM              2u /* AXI response or failed fill */

/* SYNDROME of a word stored poisoned, and of an AXI error (RRESP or BRESP) */
#define TSD_SYNDROME_POISON         0xFFu
#define TSD_SYNDROME_RESP_MASK      0x00000300u

/* LOG_COUNT: two counts, each cleared by a write with a strobe in its half */
#define TSD_LOG_COUNT_CORR_SHIFT    0u
#define TSD_LOG_COUNT_CORR_MASK     0x0000FFFFu
#define TSD_LOG_COUNT_UNCORR_SHIFT  16u
#define TSD_LOG_COUNT_UNCORR_MASK   0xFFFF0000u
#define TSD_LOG_COUNT_MAX           0xFFFFu
#define TSD_LOG_COUNT_RESET         0x00000000u

/*
 * INJ_CTRL arms a one-shot flip of BIT0, and of BIT1 when DOUBLE is set, in the codeword of
 * 64-bit word WORD of a line, in the next data-array write of TARGET that writes that word.
 * In an L1, WORD bit 2 is the data bank. Codeword bits 0 to 63 are data, 64 to 71 check bits.
 * Setting ARM while armed, or with a TARGET that is no L1 or L2 bank of the build, is a slave
 * error. ARM clears when the flip is written.
 */
#define TSD_INJ_CTRL_TARGET_SHIFT   0u
#define TSD_INJ_CTRL_TARGET_MASK    0x0000000Fu
#define TSD_INJ_CTRL_WORD_SHIFT     4u
#define TSD_INJ_CTRL_WORD_MASK      0x00000070u
#define TSD_INJ_CTRL_DOUBLE_SHIFT   7u
#define TSD_INJ_CTRL_DOUBLE_MASK    0x00000080u
#define TSD_INJ_CTRL_BIT0_SHIFT     8u
#define TSD_INJ_CTRL_BIT0_MASK      0x00007F00u
#define TSD_INJ_CTRL_BIT1_SHIFT     16u
#define TSD_INJ_CTRL_BIT1_MASK      0x007F0000u
#define TSD_INJ_CTRL_ARM_SHIFT      31u
#define TSD_INJ_CTRL_ARM_MASK       0x80000000u
#define TSD_INJ_CTRL_RESET          0x00000000u
#define TSD_INJ_CODE_BITS           72u

/* INJ_STATUS records where the last flip landed */
#define TSD_INJ_STATUS_SET_SHIFT    0u
#define TSD_INJ_STATUS_SET_MASK     0x000000FFu
#define TSD_INJ_STATUS_WAY_SHIFT    8u
#define TSD_INJ_STATUS_WAY_MASK     0x00000F00u
#define TSD_INJ_STATUS_TARGET_SHIFT 16u
#define TSD_INJ_STATUS_TARGET_MASK  0x000F0000u
#define TSD_INJ_STATUS_FIRED_SHIFT  31u
#define TSD_INJ_STATUS_FIRED_MASK   0x80000000u
#define TSD_INJ_STATUS_RESET        0x00000000u

/*
 * MAINT_CTRL starts an operation when written with START set. A write to MAINT_CTRL or
 * MAINT_ADDR while BUSY, or a start with OP 3 or with a SCOPE and TARGET that name no cache
 * of the build, is a slave error.
 */
#define TSD_MAINT_CTRL_OP_SHIFT     0u
#define TSD_MAINT_CTRL_OP_MASK      0x00000003u
#define TSD_MAINT_CTRL_SCOPE_SHIFT  4u
#define TSD_MAINT_CTRL_SCOPE_MASK   0x00000030u
#define TSD_MAINT_CTRL_TARGET_SHIFT 8u
#define TSD_MAINT_CTRL_TARGET_MASK  0x00000F00u
#define TSD_MAINT_CTRL_START_SHIFT  31u
#define TSD_MAINT_CTRL_START_MASK   0x80000000u
#define TSD_MAINT_CTRL_RESET        0x00000000u

/* OP values */
#define TSD_MAINT_OP_INVALIDATE     0u
#define TSD_MAINT_OP_CLEAN          1u
#define TSD_MAINT_OP_FLUSH          2u

/* SCOPE values */
#define TSD_MAINT_SCOPE_L1          0u /* every line of the L1 of core TARGET */
#define TSD_MAINT_SCOPE_L2          1u /* every line of the L2 */
#define TSD_MAINT_SCOPE_LINE        2u /* one line by address, through the L1 of core TARGET */
#define TSD_MAINT_SCOPE_ALL         3u /* every L1, then the L2 */

/* MAINT_ADDR holds a line address: bits 5 to 0 read as zero */
#define TSD_MAINT_ADDR_LO_MASK      0xFFFFFFC0u
#define TSD_MAINT_ADDR_HI_MASK      0x000000FFu
#define TSD_MAINT_ADDR_RESET        0x00000000u

/* MAINT_STATUS: DONE is the same bit as the MAINT_DONE interrupt class */
#define TSD_MAINT_STATUS_BUSY_SHIFT 0u
#define TSD_MAINT_STATUS_BUSY_MASK  0x00000001u
#define TSD_MAINT_STATUS_DONE_SHIFT 1u
#define TSD_MAINT_STATUS_DONE_MASK  0x00000002u
#define TSD_MAINT_STATUS_RESET      0x00000000u

/*
 * Tables for tests and drivers that walk the map. The columns are the name, the offset, the
 * reset value, the defined bits, then the RW, W1C, WC and W1S bits, and the flags. Defined
 * bits outside the four access masks are read only. The reset of HWCFG depends on the build.
 * A one written to a W1S bit starts an operation, and INJ_CTRL.ARM arms a real flip, so a
 * walk must not write them blindly.
 */
#define TSD_REG_FLAG_BUILD_RESET    1u

#define TSD_REGS_TABLE(X)                                                                  \
  X(ID,                0x000u, 0x5453444Cu, 0xFFFFFFFFu, 0x00000000u, 0x00000000u, 0x00000000u, 0x00000000u, 0u) \
  X(VERSION,           0x004u, 0x00010000u, 0xFFFFFFFFu, 0x00000000u, 0x00000000u, 0x00000000u, 0x00000000u, 0u) \
  X(HWCFG,             0x008u, 0x00000000u, 0x000001FFu, 0x00000000u, 0x00000000u, 0x00000000u, 0x00000000u, 1u) \
  X(LRSC_WINDOW,       0x010u, 0x00000080u, 0x0000FFFFu, 0x0000FFFFu, 0x00000000u, 0x00000000u, 0x00000000u, 0u) \
  X(ERR_STATUS,        0x020u, 0x00000000u, 0x000000FFu, 0x00000000u, 0x000000FFu, 0x00000000u, 0x00000000u, 0u) \
  X(ERR_IRQ_EN,        0x024u, 0x00000000u, 0x000000FFu, 0x000000FFu, 0x00000000u, 0x00000000u, 0x00000000u, 0u) \
  X(ERR_COUNT,         0x028u, 0x00000000u, 0xFFFFFFFFu, 0x00000000u, 0x00000000u, 0xFFFFFFFFu, 0x00000000u, 0u) \
  X(ERR_FIRST_INFO,    0x030u, 0x00000000u, 0x80000F07u, 0x00000000u, 0x80000000u, 0x00000000u, 0x00000000u, 0u) \
  X(ERR_FIRST_ADDR_LO, 0x034u, 0x00000000u, 0xFFFFFFFFu, 0x00000000u, 0x00000000u, 0x00000000u, 0x00000000u, 0u) \
  X(ERR_FIRST_ADDR_HI, 0x038u, 0x00000000u, 0x000000FFu, 0x00000000u, 0x00000000u, 0x00000000u, 0x00000000u, 0u) \
  X(INJ_CTRL,          0x600u, 0x00000000u, 0x807F7FFFu, 0x807F7FFFu, 0x00000000u, 0x00000000u, 0x00000000u, 0u) \
  X(INJ_STATUS,        0x604u, 0x00000000u, 0x800F0FFFu, 0x00000000u, 0x80000000u, 0x00000000u, 0x00000000u, 0u) \
  X(MAINT_CTRL,        0x700u, 0x00000000u, 0x80000F33u, 0x00000F33u, 0x00000000u, 0x00000000u, 0x80000000u, 0u) \
  X(MAINT_ADDR_LO,     0x704u, 0x00000000u, 0xFFFFFFC0u, 0xFFFFFFC0u, 0x00000000u, 0x00000000u, 0x00000000u, 0u) \
  X(MAINT_ADDR_HI,     0x708u, 0x00000000u, 0x000000FFu, 0x000000FFu, 0x00000000u, 0x00000000u, 0x00000000u, 0u) \
  X(MAINT_STATUS,      0x70Cu, 0x00000000u, 0x00000003u, 0x00000000u, 0x00000002u, 0x00000000u, 0x00000000u, 0u)

/* The same columns for the registers of one log block, at offsets from its base */
#define TSD_LOG_TABLE(X)                                                                   \
  X(LOG_INFO,          0x000u, 0x00000000u, 0xC000FF37u, 0x00000000u, 0xC0000000u, 0x00000000u, 0x00000000u, 0u) \
  X(LOG_ADDR_LO,       0x004u, 0x00000000u, 0xFFFFFFFFu, 0x00000000u, 0x00000000u, 0x00000000u, 0x00000000u, 0u) \
  X(LOG_ADDR_HI,       0x008u, 0x00000000u, 0x000000FFu, 0x00000000u, 0x00000000u, 0x00000000u, 0x00000000u, 0u) \
  X(LOG_COUNT,         0x00Cu, 0x00000000u, 0xFFFFFFFFu, 0x00000000u, 0x00000000u, 0xFFFFFFFFu, 0x00000000u, 0u)

/* A log block exists for every L1 of the build, the AXI port and, in the L2 build, each bank */
static inline int tsd_log_present(uint32_t src, uint32_t cores, int l2_build)
{
  if (src < TSD_SRC_L1_MAX) {
    return src < cores;
  }
  if (src == TSD_SRC_AXI) {
    return 1;
  }
  return l2_build && (src < TSD_SOURCES);
}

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
