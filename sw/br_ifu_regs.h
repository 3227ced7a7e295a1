/* Brora-IFU register map */
#ifndef BR_IFU_REGS_H
#define BR_IFU_REGS_H

#include <stdint.h>

/* Byte offsets from the block's base. Every register is 64 bits, and the
   bits above a register's field read as zero and ignore writes. */
#define BR_IFU_CTRL              0x000u
#define BR_IFU_CRIT_FE_THRESH    0x008u
#define BR_IFU_CRIT_TOTAL_THRESH 0x010u
#define BR_IFU_CRIT_WINDOWS      0x018u
#define BR_IFU_UOC_PRIO_CAP      0x020u
#define BR_IFU_UOC_HALF_LIFE     0x028u
#define BR_IFU_PMPCFG0           0x100u
#define BR_IFU_PMPCFG2           0x108u
#define BR_IFU_PMPADDR_BASE      0x180u
#define BR_IFU_PMPADDR(i)        (BR_IFU_PMPADDR_BASE + 8u * (uint32_t)(i))
#define BR_IFU_COUNTER_BASE      0x400u
#define BR_IFU_COUNTER(i)        (BR_IFU_COUNTER_BASE + 8u * (uint32_t)(i))

/* CTRL */
#define BR_IFU_CTRL_UOC_EN_SHIFT 0u
#define BR_IFU_CTRL_UOC_EN_MASK  (UINT64_C(1) << BR_IFU_CTRL_UOC_EN_SHIFT)

/* Field masks of the tuning registers, all at bit 0 */
#define BR_IFU_CRIT_FE_THRESH_MASK    UINT64_C(0x7f)
#define BR_IFU_CRIT_TOTAL_THRESH_MASK UINT64_C(0xff)
#define BR_IFU_CRIT_WINDOWS_MASK      UINT64_C(0xf)
#define BR_IFU_UOC_PRIO_CAP_MASK      UINT64_C(0x7)
#define BR_IFU_UOC_HALF_LIFE_MASK     UINT64_C(0xffff)

/* Reset values */
#define BR_IFU_CTRL_RESET              UINT64_C(0x1)
#define BR_IFU_CRIT_FE_THRESH_RESET    UINT64_C(10)
#define BR_IFU_CRIT_TOTAL_THRESH_RESET UINT64_C(20)
#define BR_IFU_CRIT_WINDOWS_RESET      UINT64_C(4)
#define BR_IFU_UOC_PRIO_CAP_RESET      UINT64_C(2)
#define BR_IFU_UOC_HALF_LIFE_RESET     UINT64_C(256)
#define BR_IFU_PMPCFG_RESET            UINT64_C(0)
#define BR_IFU_PMPADDR_RESET           UINT64_C(0)
#define BR_IFU_COUNTER_RESET           UINT64_C(0)

/* PMP entries: pmpNcfg is byte N % 8 of PMPCFG0 (N < 8) or PMPCFG2.
   A PMP write does not reach code already held in the micro-op cache, so
   follow every PMP change with sfence.vma x0, x0. */
#define BR_IFU_PMP_ENTRIES       16u
#define BR_IFU_PMPCFG_REG(n)     ((n) < 8u ? BR_IFU_PMPCFG0 : BR_IFU_PMPCFG2)
#define BR_IFU_PMPCFG_SHIFT(n)   (8u * ((uint32_t)(n) % 8u))
#define BR_IFU_PMPCFG_R          UINT64_C(0x01)
#define BR_IFU_PMPCFG_W          UINT64_C(0x02)
#define BR_IFU_PMPCFG_X          UINT64_C(0x04)
#define BR_IFU_PMPCFG_A_SHIFT    3u
#define BR_IFU_PMPCFG_A_MASK     UINT64_C(0x18)
#define BR_IFU_PMPCFG_A_OFF      UINT64_C(0x00)
#define BR_IFU_PMPCFG_A_TOR      UINT64_C(0x08)
#define BR_IFU_PMPCFG_A_NA4      UINT64_C(0x10)
#define BR_IFU_PMPCFG_A_NAPOT    UINT64_C(0x18)
#define BR_IFU_PMPCFG_L          UINT64_C(0x80)

/* PMPADDRi holds PA[43:2] in bits 41:0 */
#define BR_IFU_PMPADDR_MASK      UINT64_C(0x3ffffffffff)
#define BR_IFU_PMPADDR_SHIFT     2u
#define BR_IFU_PMPADDR_OF(pa)    (((uint64_t)(pa) >> BR_IFU_PMPADDR_SHIFT) & BR_IFU_PMPADDR_MASK)
/* NAPOT region of size bytes (a power of two, at least 8) at an aligned base */
#define BR_IFU_PMPADDR_NAPOT(base, size) \
  ((((uint64_t)(base) | (((uint64_t)(size) >> 1) - 1u)) >> BR_IFU_PMPADDR_SHIFT) & BR_IFU_PMPADDR_MASK)

/* Event counters, 48 bits, wrapping */
#define BR_IFU_COUNTER_BITS      48u
#define BR_IFU_COUNTER_MASK      UINT64_C(0xffffffffffff)
#define BR_IFU_COUNTERS          19u

#define BR_IFU_CNT_UOPS_UOC      0u
#define BR_IFU_CNT_UOPS_DEC      1u
#define BR_IFU_CNT_UOC_LOOKUPS   2u
#define BR_IFU_CNT_UOC_HITS      3u
#define BR_IFU_CNT_EARLY_WAKES   4u
#define BR_IFU_CNT_EMPTY_CYCLES  5u
#define BR_IFU_CNT_SQ_DIR        6u
#define BR_IFU_CNT_SQ_TARGET     7u
#define BR_IFU_CNT_SQ_RET        8u
#define BR_IFU_CNT_SQ_MISFETCH   9u
#define BR_IFU_CNT_SQ_EXC        10u
#define BR_IFU_CNT_SQ_XRET       11u
#define BR_IFU_CNT_SQ_REPLAY     12u
#define BR_IFU_CNT_SQ_OVERRIDE   13u
#define BR_IFU_CNT_SQ_PREDECODE  14u
/* A CYCLES read accepted in the first cycle after reset returns 0, and one
   accepted k cycles later returns k */
#define BR_IFU_CNT_CYCLES        15u
#define BR_IFU_CNT_UOC_FILL_LINES   16u
#define BR_IFU_CNT_UOC_FILL_FULL    17u
#define BR_IFU_CNT_UOC_FILL_FLUSHED 18u

#endif /* BR_IFU_REGS_H */
