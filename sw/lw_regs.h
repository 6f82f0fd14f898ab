#ifndef LW_REGS_H
#define LW_REGS_H

#include <stdint.h>

/* Register offsets, in bytes from the block base. Every register is 64 bits. */
#define LW_CSR_WAY_MASK_T0       0x000u
#define LW_CSR_WAY_MASK_T1       0x008u
#define LW_CSR_MSHR_FLOOR        0x010u
#define LW_CSR_STATUS            0x018u
#define LW_CSR_CNT_T0            0x100u
#define LW_CSR_CNT_T1            0x180u

/* Per-thread counter block */
#define LW_CNT_LQ_OCC            0u
#define LW_CNT_SQ_OCC            1u
#define LW_CNT_CSB_OCC           2u
#define LW_CNT_MSHR_OCC          3u
#define LW_CNT_RPL_TLB           4u
#define LW_CNT_RPL_BANK          5u
#define LW_CNT_RPL_QUOTA         6u
#define LW_CNT_RPL_ORDER         7u
#define LW_CNT_RPL_FWD           8u
#define LW_CNT_RPL_BUSY          9u
#define LW_CNT_MISSES            10u
#define LW_CNT_DISP_STALL        11u
#define LW_CNT_ATOMICS           12u
#define LW_CNT_SC_FAIL           13u
#define LW_CNT_NUM               14u

/* Occupancy counters are read-only. A write to any other counter clears it. */
#define LW_CSR_CNT(thread, index) \
  (((thread) ? LW_CSR_CNT_T1 : LW_CSR_CNT_T0) + 8u * (uint32_t)(index))

/* WAY_MASK_T0, WAY_MASK_T1. A write of zero stores 0xFF. */
#define LW_WAY_MASK_MASK         0xFFull
#define LW_WAY_MASK_RESET        0xFFull

/* MSHR_FLOOR. Values above 8 are stored as 8. */
#define LW_MSHR_FLOOR_MASK       0xFull
#define LW_MSHR_FLOOR_RESET      4ull
#define LW_MSHR_FLOOR_MAX        8ull

/* STATUS, sticky bits cleared by writing 1 */
#define LW_STAT_PROTOCOL         (1ull << 0)
#define LW_STAT_CORE_IF          (1ull << 1)
#define LW_STATUS_RESET          0ull

/* Stride prefetcher */
#define LW_CSR_PF_CTRL           0x020u
#define LW_CSR_PF_CNT_T0         0x200u
#define LW_CSR_PF_CNT_T1         0x220u

#define LW_PF_CNT_SENT           0u
#define LW_PF_CNT_USEFUL         1u
#define LW_PF_CNT_DROPPED        2u
#define LW_PF_CNT_NUM            3u

/* Prefetch counters clear on any write. */
#define LW_CSR_PF_CNT(thread, index) \
  (((thread) ? LW_CSR_PF_CNT_T1 : LW_CSR_PF_CNT_T0) + 8u * (uint32_t)(index))

/* PF_CTRL holds a byte per thread, thread 1 above thread 0. DEGREE is 1 to 8, a write of
   0 stores 1 and a write above 8 stores 8. */
#define LW_PF_CTRL_EN(thread)    (1ull << (8u * (thread)))
#define LW_PF_CTRL_DEGREE_SHIFT(thread) (8u * (thread) + 4u)
#define LW_PF_CTRL_DEGREE_MASK   0xFull
#define LW_PF_CTRL_RESET         0x4040ull
#define LW_PF_DEGREE_MIN         1ull
#define LW_PF_DEGREE_MAX         8ull
#define LW_PF_DEGREE_RESET       4ull

#endif
