/* Yola-SMT engine registers */

#ifndef YSMT_REGS_H
#define YSMT_REGS_H

#include <stdint.h>

/* Global registers */
#define YSMT_ID                     0x000u
#define YSMT_ID_VALUE               0x59534D54u
#define YSMT_CONFIG                 0x004u
#define YSMT_CONFIG_THREADS_MASK    0x0000000Fu
#define YSMT_CONFIG_CHECKPOINTS_SHIFT 8u
#define YSMT_CONFIG_CHECKPOINTS_MASK  0x0000FF00u
#define YSMT_CONFIG_ROB_SHIFT       16u
#define YSMT_CONFIG_ROB_MASK        0xFFFF0000u
#define YSMT_MODE                   0x008u
#define YSMT_MODE_STATIC            0x00000001u
#define YSMT_REPLAY_THRESHOLD       0x00Cu
#define YSMT_REPLAY_DECAY           0x010u
#define YSMT_VERSION                0x014u
#define YSMT_VERSION_VALUE          0x00000100u
#define YSMT_VERSION_MINOR_MASK     0x000000FFu
#define YSMT_VERSION_MAJOR_SHIFT    8u
#define YSMT_VERSION_MAJOR_MASK     0x0000FF00u
#define YSMT_RENAME_AGE             0x018u
#define YSMT_RENAME_AGE_MASK        0x000000FFu
#define YSMT_RENAME_AGE_RESET       16u

/* Per-thread registers */
#define YSMT_THREAD_BASE            0x100u
#define YSMT_THREAD_STRIDE          0x020u
#define YSMT_THREAD_REG(t, off)     (YSMT_THREAD_BASE + (uint32_t)(t) * YSMT_THREAD_STRIDE + (off))

#define YSMT_THREAD_CTRL(t)         YSMT_THREAD_REG(t, 0x00u)
#define YSMT_THREAD_CTRL_PARK       0x00000001u
#define YSMT_THREAD_CTRL_WAKE       0x00000002u
#define YSMT_THREAD_CTRL_KILL       0x00000004u
#define YSMT_THREAD_CTRL_START      0x00000008u

#define YSMT_THREAD_STATE(t)        YSMT_THREAD_REG(t, 0x04u)
#define YSMT_THREAD_STATE_RUNNING   0u
#define YSMT_THREAD_STATE_PARKED    1u
#define YSMT_THREAD_STATE_STOPPED   2u
#define YSMT_THREAD_STATE_MASK      0x00000003u
#define YSMT_THREAD_STATE_MISS_THROTTLED   0x00000004u
#define YSMT_THREAD_STATE_REPLAY_THROTTLED 0x00000008u

#define YSMT_THREAD_START_LO(t)     YSMT_THREAD_REG(t, 0x08u)
#define YSMT_THREAD_START_HI(t)     YSMT_THREAD_REG(t, 0x0Cu)
#define YSMT_THREAD_RETIRED(t)      YSMT_THREAD_REG(t, 0x10u)
#define YSMT_THREAD_ISSUED(t)       YSMT_THREAD_REG(t, 0x14u)
#define YSMT_THREAD_REPLAYED(t)     YSMT_THREAD_REG(t, 0x18u)

/* Share registers, one per thread and resource */
#define YSMT_SHARE_BASE             0x200u
#define YSMT_SHARE(t, r)            (YSMT_SHARE_BASE + (uint32_t)(t) * YSMT_THREAD_STRIDE + (uint32_t)(r) * 4u)
#define YSMT_SHARE_MIN_MASK         0x000001FFu
#define YSMT_SHARE_CAP_SHIFT        16u
#define YSMT_SHARE_CAP_MASK         0x01FF0000u
#define YSMT_SHARE_VALUE(min, cap)  (((uint32_t)(min) & YSMT_SHARE_MIN_MASK) | \
                                     (((uint32_t)(cap) << YSMT_SHARE_CAP_SHIFT) & YSMT_SHARE_CAP_MASK))

/* Resources of the share registers */
#define YSMT_RES_ROB                0u
#define YSMT_RES_IQ0                1u
#define YSMT_RES_IQ1                2u
#define YSMT_RES_MQ                 3u
#define YSMT_RES_FQ                 4u
#define YSMT_RES_INT_REGS           5u
#define YSMT_RES_FP_REGS            6u

#endif
