#ifndef KV_REGS_H
#define KV_REGS_H

/* Control registers */
#define KV_ID                       0x000u
#define KV_CONFIG                   0x004u
#define KV_MODE                     0x008u
#define KV_POLICY                   0x00Cu
#define KV_STATUS                   0x010u
#define KV_COUNTER_CTRL             0x014u
#define KV_CAP_INT_REG              0x020u
#define KV_CAP_FP_REG               0x024u
#define KV_CAP_IQ_A                 0x028u
#define KV_CAP_IQ_B                 0x02Cu
#define KV_CAP_IQ_MEM               0x030u
#define KV_CAP_IQ_FP                0x034u
#define KV_CAP_CKPT                 0x038u

/* Engine counters */
#define KV_CYCLES_LO                0x100u
#define KV_CYCLES_HI                0x104u
#define KV_ISSUE_USED               0x108u
#define KV_HORIZONTAL_WASTE         0x10Cu
#define KV_VERTICAL_WASTE           0x110u

/* Thread counters */
#define KV_THREAD_BASE(t)           (0x200u + 0x80u * (unsigned)(t))
#define KV_RENAMED(t)               (KV_THREAD_BASE(t) + 0x00u)
#define KV_ISSUED(t)                (KV_THREAD_BASE(t) + 0x04u)
#define KV_COMMITTED(t)             (KV_THREAD_BASE(t) + 0x08u)
#define KV_REPLAY_MISS(t)           (KV_THREAD_BASE(t) + 0x0Cu)
#define KV_REPLAY_BANK(t)           (KV_THREAD_BASE(t) + 0x10u)
#define KV_STALL(t, c)              (KV_THREAD_BASE(t) + 0x20u + 4u * (unsigned)(c))

/* Stall causes */
#define KV_STALL_RECOVERY           0u
#define KV_STALL_DRAIN              1u
#define KV_STALL_ROB                2u
#define KV_STALL_LQ                 3u
#define KV_STALL_SQ                 4u
#define KV_STALL_IQ                 5u
#define KV_STALL_INT_REG            6u
#define KV_STALL_FP_REG             7u
#define KV_STALL_CKPT               8u
#define KV_STALL_GATED              9u
#define KV_STALL_ARB                10u
#define KV_STALL_CAUSES             11u

/* CONFIG fields */
#define KV_CONFIG_NUM_THREADS_MASK  0x0000000Fu
#define KV_CONFIG_NUM_THREADS_SHIFT 0u
#define KV_CONFIG_WIDTH_MASK        0x000000F0u
#define KV_CONFIG_WIDTH_SHIFT       4u
#define KV_CONFIG_CHECKPOINTS_MASK  0x0000FF00u
#define KV_CONFIG_CHECKPOINTS_SHIFT 8u
#define KV_CONFIG_ROB_ENTRIES_MASK  0xFFFF0000u
#define KV_CONFIG_ROB_ENTRIES_SHIFT 16u

/* MODE and POLICY fields */
#define KV_MODE_MASK                0x3u
#define KV_MODE_SMT1                0u
#define KV_MODE_SMT2                1u
#define KV_MODE_SMT4                2u
#define KV_POLICY_MASK              0x3u
#define KV_POLICY_RR                0u
#define KV_POLICY_ICOUNT            1u
#define KV_POLICY_ICOUNT_GATE       2u

/* STATUS fields */
#define KV_STATUS_BUSY              0x00000001u
#define KV_STATUS_MODE_MASK         0x00000006u
#define KV_STATUS_MODE_SHIFT        1u
#define KV_STATUS_ACTIVE_MASK       0x000000F0u
#define KV_STATUS_ACTIVE_SHIFT      4u
#define KV_STATUS_IDLE              0x00000100u

/* COUNTER_CTRL and cap fields */
#define KV_COUNTER_CTRL_CLEAR       0x1u
#define KV_CAP_REG_MASK             0x3FFu
#define KV_CAP_IQ_MASK              0x3Fu
#define KV_CAP_CKPT_MASK            0x3Fu

/* Reset values */
#define KV_ID_RESET                 0x4B560100u
#define KV_MODE_RESET               KV_MODE_SMT1
#define KV_POLICY_RESET             KV_POLICY_RR
#define KV_COUNTER_RESET            0u

#ifdef KV_CFG_PNR
#define KV_CONFIG_RESET             0x00801062u
#define KV_CAP_INT_REG_RESET        96u
#define KV_CAP_FP_REG_RESET         64u
#define KV_CAP_IQ_A_RESET           16u
#define KV_CAP_IQ_B_RESET           16u
#define KV_CAP_IQ_MEM_RESET         20u
#define KV_CAP_IQ_FP_RESET          16u
#define KV_CAP_CKPT_RESET           16u
#else
#define KV_CONFIG_RESET             0x01002064u
#define KV_CAP_INT_REG_RESET        192u
#define KV_CAP_FP_REG_RESET         128u
#define KV_CAP_IQ_A_RESET           32u
#define KV_CAP_IQ_B_RESET           32u
#define KV_CAP_IQ_MEM_RESET         40u
#define KV_CAP_IQ_FP_RESET          32u
#define KV_CAP_CKPT_RESET           32u
#endif

#endif
