/* ==========================================================================
 * tks_lockstep_regs.h : lockstep checker register map for software
 * ========================================================================== */

#ifndef TKS_LOCKSTEP_REGS_H
#define TKS_LOCKSTEP_REGS_H

/* ==========================================================================
 * Offsets
 * ========================================================================== */

#define TKS_LS_ID                  0x000u
#define TKS_LS_HWCFG0              0x004u
#define TKS_LS_HWCFG1              0x008u
#define TKS_LS_HWCFG2              0x00Cu
#define TKS_LS_CTRL                0x010u
#define TKS_LS_LOCK                0x014u
#define TKS_LS_STATUS              0x018u
#define TKS_LS_CAUSE               0x01Cu
#define TKS_LS_RETRY               0x020u
#define TKS_LS_BUS_TIMEOUT         0x024u
#define TKS_LS_SELFTEST            0x028u
#define TKS_LS_INJECT              0x02Cu
#define TKS_LS_CHECKPOINT_PC       0x030u
#define TKS_LS_MISMATCH_PC         0x034u
#define TKS_LS_MISMATCH_GROUP      0x038u
#define TKS_LS_BUS_ERR_ADDR        0x03Cu
#define TKS_LS_COUNT_ROLLBACK      0x040u
#define TKS_LS_COUNT_MISMATCH      0x044u
#define TKS_LS_COUNT_CORRECTED     0x048u
#define TKS_LS_COUNT_INSTR         0x04Cu
#define TKS_LS_MEM_BASE(n)         (0x100u + 0x8u * (n))
#define TKS_LS_MEM_MASK(n)         (0x104u + 0x8u * (n))

/* ==========================================================================
 * Values
 * ========================================================================== */

#define TKS_LS_ID_VALUE            0x544B4C53u
#define TKS_LS_CTRL_RESET          0x00000001u
#define TKS_LS_RETRY_RESET         0x01000003u
#define TKS_LS_BUS_TIMEOUT_RESET   0x00001000u

/* ==========================================================================
 * Fields
 * ========================================================================== */

#define TKS_LS_HWCFG0_SKEW(v)             (((v) >> 0) & 0xFFu)
#define TKS_LS_HWCFG0_NSTATE(v)           (((v) >> 8) & 0xFFu)
#define TKS_LS_HWCFG0_QUEUE_DEPTH(v)      (((v) >> 16) & 0xFFu)
#define TKS_LS_HWCFG0_MAX_BEATS(v)        (((v) >> 24) & 0xFFu)
#define TKS_LS_HWCFG1_MEM_WINDOWS(v)      (((v) >> 0) & 0xFFu)
#define TKS_LS_HWCFG1_MAX_OUTSTANDING(v)  (((v) >> 8) & 0xFFu)
#define TKS_LS_HWCFG1_IRQ_W(v)            (((v) >> 16) & 0xFFu)
#define TKS_LS_HWCFG1_AUX_IN_W(v)         (((v) >> 24) & 0xFFu)
#define TKS_LS_HWCFG2_AUX_OUT_W(v)        (((v) >> 0) & 0xFFu)

#define TKS_LS_CTRL_ROLLBACK_EN           (1u << 0)
#define TKS_LS_CTRL_IRQ_EN_SHIFT          8u
#define TKS_LS_CTRL_IRQ_EN_MASK           (0x7Fu << 8)

#define TKS_LS_LOCK_LOCK                  (1u << 0)

#define TKS_LS_STATUS_STEP_MASK           0x7u
#define TKS_LS_STATUS_SELFTEST_SHIFT      4u
#define TKS_LS_STATUS_SELFTEST_MASK       (0x3u << 4)
#define TKS_LS_STATUS_LOCK                (1u << 8)
#define TKS_LS_STATUS_INJECT              (1u << 9)

#define TKS_LS_CAUSE_MISMATCH(g)          (1u << (g))
#define TKS_LS_CAUSE_MISMATCH_MASK        0xFu
#define TKS_LS_CAUSE_ROLLBACK             (1u << 4)
#define TKS_LS_CAUSE_CORRECTED            (1u << 5)
#define TKS_LS_CAUSE_PARITY               (1u << 6)
#define TKS_LS_CAUSE_BUS_ERROR            (1u << 7)
#define TKS_LS_CAUSE_FETCH_STRAY          (1u << 9)
#define TKS_LS_CAUSE_DATA_STRAY           (1u << 10)
#define TKS_LS_CAUSE_W1C_MASK             0x6FFu
#define TKS_LS_CAUSE_FATAL                (1u << 8)
#define TKS_LS_CAUSE_FATAL_CAUSE_SHIFT    12u
#define TKS_LS_CAUSE_FATAL_CAUSE_MASK     (0xFu << 12)

#define TKS_LS_RETRY_LIMIT_MASK           0xFFu
#define TKS_LS_RETRY_WINDOW_SHIFT         16u
#define TKS_LS_RETRY_WINDOW_MASK          (0xFFFFu << 16)

#define TKS_LS_BUS_TIMEOUT_MASK           0x00FFFFFFu

#define TKS_LS_SELFTEST_START             (1u << 0)
#define TKS_LS_SELFTEST_STATE_SHIFT       1u
#define TKS_LS_SELFTEST_STATE_MASK        (0x3u << 1)

#define TKS_LS_INJECT_ARM                 (1u << 0)
#define TKS_LS_INJECT_CORE_TRAIL          (1u << 1)
#define TKS_LS_INJECT_GROUP_SHIFT         2u
#define TKS_LS_INJECT_GROUP_MASK          (0x3u << 2)
#define TKS_LS_INJECT_BIT_SHIFT           8u
#define TKS_LS_INJECT_BIT_MASK            (0x7Fu << 8)

#define TKS_LS_MEM_BASE_ENABLE            (1u << 0)
#define TKS_LS_MEM_WORD_MASK              0xFFFFFFFCu

/* ==========================================================================
 * Codes
 * ========================================================================== */

#define TKS_LS_GROUP_FETCH                0u
#define TKS_LS_GROUP_DATA                 1u
#define TKS_LS_GROUP_RETIRE               2u
#define TKS_LS_GROUP_AUX                  3u

/* Payload bits of each group, the valid bit not counted */
#define TKS_LS_FETCH_BITS                 32u
#define TKS_LS_DATA_BITS                  69u
#define TKS_LS_RETIRE_BITS                73u

#define TKS_LS_STEP_START                 0u
#define TKS_LS_STEP_RUN                   1u
#define TKS_LS_STEP_FLUSH                 2u
#define TKS_LS_STEP_DRAIN                 3u
#define TKS_LS_STEP_RESTORE               4u
#define TKS_LS_STEP_RESTART               5u
#define TKS_LS_STEP_FATAL                 6u

#define TKS_LS_SELFTEST_IDLE              0u
#define TKS_LS_SELFTEST_RUNNING           1u
#define TKS_LS_SELFTEST_PASS              2u
#define TKS_LS_SELFTEST_FAIL              3u

#define TKS_LS_FATAL_NONE                 0u
#define TKS_LS_FATAL_COMPARE              1u
#define TKS_LS_FATAL_SELFTEST             2u
#define TKS_LS_FATAL_QUEUE                3u
#define TKS_LS_FATAL_DEVICE_READ          4u
#define TKS_LS_FATAL_CHECKPOINT           5u
#define TKS_LS_FATAL_PERMANENT            6u
#define TKS_LS_FATAL_TIMEOUT              7u
#define TKS_LS_FATAL_MISMATCH             8u

#endif
