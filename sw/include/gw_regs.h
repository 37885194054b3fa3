#ifndef GW_REGS_H
#define GW_REGS_H

#include <stdint.h>

/* configuration */
#define GW_CTRL              0x000u
#define GW_LEVEL_LOW         0x004u
#define GW_LEVEL_HIGH        0x008u
#define GW_LEVEL_STEP        0x00Cu
#define GW_LEVEL_INIT        0x010u
#define GW_EPOCH             0x014u
#define GW_THRESHOLD         0x018u
#define GW_GRACE             0x01Cu
#define GW_MISS_LEVEL        0x020u
#define GW_MISS_HOLD         0x024u
#define GW_MISS_DELAY        0x028u
#define GW_STARVE_LIMIT      0x02Cu
#define GW_RATIO0            0x030u
#define GW_RATIO1            0x034u
#define GW_SETTLE            0x038u
#define GW_GUARD             0x03Cu
#define GW_FIXED_LEVEL(t)    (0x040u + 4u * (uint32_t)(t))
#define GW_TRIAL             0x050u
#define GW_ID                0x0FCu

/* per-thread status and counters */
#define GW_THREAD_BASE(t)    (0x100u + 0x40u * (uint32_t)(t))
#define GW_LEVEL(t)          (GW_THREAD_BASE(t) + 0x00u)
#define GW_OCC_INT(t)        (GW_THREAD_BASE(t) + 0x04u)
#define GW_OCC_FP(t)         (GW_THREAD_BASE(t) + 0x08u)
#define GW_OCC_ROB(t)        (GW_THREAD_BASE(t) + 0x0Cu)
#define GW_OCC_SCHED(t)      (GW_THREAD_BASE(t) + 0x10u)
#define GW_OCC_LQ(t)         (GW_THREAD_BASE(t) + 0x14u)
#define GW_OCC_SQ(t)         (GW_THREAD_BASE(t) + 0x18u)
#define GW_OCC_CKPT(t)       (GW_THREAD_BASE(t) + 0x1Cu)
#define GW_COMMITTED(t)      (GW_THREAD_BASE(t) + 0x20u)
#define GW_STALL_CAP(t)      (GW_THREAD_BASE(t) + 0x24u)
#define GW_STALL_POOL(t)     (GW_THREAD_BASE(t) + 0x28u)
#define GW_STALL_CKPT(t)     (GW_THREAD_BASE(t) + 0x2Cu)
#define GW_STALL_SLOT(t)     (GW_THREAD_BASE(t) + 0x30u)

/* CTRL fields */
#define GW_CTRL_MODE_MASK    0x3u
#define GW_CTRL_MODE_FIXED   0x0u
#define GW_CTRL_MODE_GLOBAL  0x1u
#define GW_CTRL_MODE_THREAD  0x2u
#define GW_CTRL_GATE_MISS_EN (1u << 4)
#define GW_CTRL_MISS_HOLD_EN (1u << 5)

/* RATIO0 and RATIO1 fields, in eighths */
#define GW_RATIO0_INT_SHIFT   0u
#define GW_RATIO0_FP_SHIFT    8u
#define GW_RATIO0_ROB_SHIFT   16u
#define GW_RATIO0_SCHED_SHIFT 24u
#define GW_RATIO1_LQ_SHIFT    0u
#define GW_RATIO1_SQ_SHIFT    8u
#define GW_RATIO1_CKPT_SHIFT  16u
#define GW_RATIO_MASK         0xFFu

#define GW_LEVEL_MASK        0x1FFu

/* GUARD fields */
#define GW_GUARD_SHIFT_SHIFT 0u
#define GW_GUARD_SHIFT_MASK  0x1Fu
#define GW_GUARD_SLACK_SHIFT 16u
#define GW_GUARD_SLACK_MASK  0xFFFFu

/* TRIAL fields */
#define GW_TRIAL_PAIRS_SHIFT     0u
#define GW_TRIAL_PAIRS_MASK      0xFu
#define GW_TRIAL_BAR_SHIFT_SHIFT 8u
#define GW_TRIAL_BAR_SHIFT_MASK  0x1Fu

#define GW_ID_VALUE          0x47570100u

/* reset values */
#define GW_CTRL_RESET        0x00000032u
#define GW_LEVEL_LOW_RESET   8u
#define GW_LEVEL_HIGH_RESET  128u
#define GW_LEVEL_STEP_RESET  8u
#define GW_LEVEL_INIT_RESET  40u
#define GW_EPOCH_RESET       4096u
#define GW_THRESHOLD_RESET   300u
#define GW_GRACE_RESET       5u
#define GW_SETTLE_RESET      1024u
#define GW_GUARD_RESET       0x01800003u
#define GW_TRIAL_RESET       0x00000602u
#define GW_MISS_LEVEL_RESET  8u
#define GW_MISS_HOLD_RESET   64u
#define GW_MISS_DELAY_RESET  48u
#define GW_STARVE_LIMIT_RESET 16u
#define GW_RATIO0_RESET      0x040C0408u
#define GW_RATIO1_RESET      0x00010304u
#define GW_FIXED_LEVEL_RESET 40u

#endif
