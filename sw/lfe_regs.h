#ifndef LFE_REGS_H
#define LFE_REGS_H

/* Register offsets, 64-bit registers */
#define LFE_REG_CTRL            0x00u
#define LFE_REG_HART_ID         0x08u
#define LFE_REG_CYCLES          0x40u
#define LFE_REG_UOPS            0x48u
#define LFE_REG_BLOCKS          0x50u
#define LFE_REG_REDIRECTS       0x58u
#define LFE_REG_DREDIRECTS      0x60u
#define LFE_REG_IC_MISSES       0x68u
#define LFE_REG_ITLB_MISSES     0x70u
#define LFE_REG_TC_HITS         0x78u
#define LFE_REG_P1_OVERRIDES    0x80u
#define LFE_REG_IC_ACCESSES     0x88u
#define LFE_REG_PF_ISSUED       0x90u
#define LFE_REG_PF_USEFUL       0x98u
#define LFE_REG_ITLB_LK_MISSES  0xa0u
#define LFE_REG_TC_PARTIAL      0xa8u
#define LFE_REG_TC_FILLS        0xb0u
#define LFE_REG_TC_DROPS        0xb8u
#define LFE_REG_TC_KILLS        0xc0u
#define LFE_REG_UOPQ_EMPTY      0xc8u
#define LFE_REG_RENAME_STALLS   0xd0u
#define LFE_REG_PAIRS           0xd8u
#define LFE_REG_P1B_OVERRIDES   0xe0u
#define LFE_REG_LK_CONFLICTS    0xe8u
#define LFE_REG_TC_RD_CONFLICTS 0xf0u

/* CTRL fields */
#define LFE_CTRL_TC_DISABLE_BIT 0u
#define LFE_CTRL_TC_DISABLE     (1ull << LFE_CTRL_TC_DISABLE_BIT)
#define LFE_CTRL_PAIR_DISABLE_BIT 1u
#define LFE_CTRL_PAIR_DISABLE   (1ull << LFE_CTRL_PAIR_DISABLE_BIT)

/* HART_ID fields */
#define LFE_HART_ID_MASK 0xffffull

#endif
