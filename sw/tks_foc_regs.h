/* ==========================================================================
 * tks_foc_regs.h : current controller register map for software
 * ========================================================================== */

#ifndef TKS_FOC_REGS_H
#define TKS_FOC_REGS_H

/* ==========================================================================
 * Offsets
 * ========================================================================== */

#define TKS_FOC_ID                        0x000u
#define TKS_FOC_HWCFG                     0x004u
#define TKS_FOC_CTRL                      0x008u
#define TKS_FOC_LOCK                      0x00Cu
#define TKS_FOC_STATUS                    0x010u
#define TKS_FOC_TRIP                      0x014u
#define TKS_FOC_TRIP_CLEAR                0x018u
#define TKS_FOC_EVENTS                    0x01Cu
#define TKS_FOC_PERIOD                    0x020u
#define TKS_FOC_DEADTIME                  0x024u
#define TKS_FOC_MIN_PULSE                 0x028u
#define TKS_FOC_TRIG_DELAY                0x02Cu
#define TKS_FOC_SAMPLE_TIMEOUT            0x030u
#define TKS_FOC_TRIP_FILTER               0x034u
#define TKS_FOC_OFFSET_A                  0x040u
#define TKS_FOC_OFFSET_B                  0x044u
#define TKS_FOC_OFFSET_C                  0x048u
#define TKS_FOC_OC_LIMIT                  0x050u
#define TKS_FOC_SUM_LIMIT                 0x054u
#define TKS_FOC_VDC_MIN                   0x058u
#define TKS_FOC_VDC_MAX                   0x05Cu
#define TKS_FOC_KP_D                      0x060u
#define TKS_FOC_KI_D                      0x064u
#define TKS_FOC_KP_Q                      0x068u
#define TKS_FOC_KI_Q                      0x06Cu
#define TKS_FOC_IREF                      0x070u
#define TKS_FOC_VREF                      0x074u
#define TKS_FOC_DUTY_A                    0x078u
#define TKS_FOC_DUTY_B                    0x07Cu
#define TKS_FOC_DUTY_C                    0x080u
#define TKS_FOC_LD                        0x084u
#define TKS_FOC_LQ                        0x088u
#define TKS_FOC_PSI                       0x08Cu
#define TKS_FOC_ADVANCE                   0x090u
#define TKS_FOC_MOD_LIMIT                 0x094u
#define TKS_FOC_ID_MEAS                   0x0A0u
#define TKS_FOC_IQ_MEAS                   0x0A4u
#define TKS_FOC_VD_CMD                    0x0A8u
#define TKS_FOC_VQ_CMD                    0x0ACu
#define TKS_FOC_VDC                       0x0B0u
#define TKS_FOC_THETA                     0x0B4u
#define TKS_FOC_CMP_A                     0x0B8u
#define TKS_FOC_CMP_B                     0x0BCu
#define TKS_FOC_CMP_C                     0x0C0u
#define TKS_FOC_CMP_PERIOD                0x0C4u
#define TKS_FOC_CMP_TRIG_DELAY            0x0C8u
#define TKS_FOC_COUNT_UPDATES             0x0D0u
#define TKS_FOC_COUNT_LATE                0x0D4u
#define TKS_FOC_COUNT_DROPPED             0x0D8u

/* ==========================================================================
 * Values
 * ========================================================================== */

#define TKS_FOC_ID_VALUE                  0x464F4301u
#define TKS_FOC_CLEAR_KEY                 0x5AFEC1EAu
#define TKS_FOC_SOFTWARE_TRIP_KEY         0xA5A50FF0u

#define TKS_FOC_CTRL_RESET                0x00000000u
#define TKS_FOC_PERIOD_RESET              16650u
#define TKS_FOC_DEADTIME_RESET            100u
#define TKS_FOC_MIN_PULSE_RESET           200u
#define TKS_FOC_TRIG_DELAY_RESET          0u
#define TKS_FOC_SAMPLE_TIMEOUT_RESET      1000u
#define TKS_FOC_TRIP_FILTER_RESET         4u
#define TKS_FOC_OC_LIMIT_RESET            0xFFFFu
#define TKS_FOC_SUM_LIMIT_RESET           0xFFFFu
#define TKS_FOC_VDC_MIN_RESET             0x0000u
#define TKS_FOC_VDC_MAX_RESET             0xFFFFu
#define TKS_FOC_ADVANCE_RESET             0x1800u
#define TKS_FOC_MOD_LIMIT_RESET           37837u

/* Ranges of the checked registers, a write outside them is refused */
#define TKS_FOC_PERIOD_MIN                256u
#define TKS_FOC_DEADTIME_MIN              1u
#define TKS_FOC_SAMPLE_TIMEOUT_MIN        1u
#define TKS_FOC_TRIP_FILTER_MIN           1u

/* ==========================================================================
 * Fields
 * ========================================================================== */

#define TKS_FOC_HWCFG_ADC_W(v)            (((v) >> 0) & 0x1Fu)

#define TKS_FOC_CTRL_ENABLE               (1u << 0)
#define TKS_FOC_CTRL_MODE_SHIFT           1u
#define TKS_FOC_CTRL_MODE_MASK            (0x3u << 1)
#define TKS_FOC_CTRL_DOUBLE               (1u << 3)
#define TKS_FOC_CTRL_THREE_PHASE          (1u << 4)
#define TKS_FOC_CTRL_DECOUPLE             (1u << 5)
#define TKS_FOC_CTRL_SAFE_STATE_SHIFT     6u
#define TKS_FOC_CTRL_SAFE_STATE_MASK      (0x3u << 6)
#define TKS_FOC_CTRL_IE_TRIP              (1u << 8)
#define TKS_FOC_CTRL_IE_EVENTS_SHIFT      9u
#define TKS_FOC_CTRL_IE_EVENTS_MASK       (0xFu << 9)

#define TKS_FOC_LOCK_LOCK                 (1u << 0)

#define TKS_FOC_STATUS_STATE_MASK         0x3u
#define TKS_FOC_STATUS_MODE_SHIFT         2u
#define TKS_FOC_STATUS_MODE_MASK          (0x3u << 2)
#define TKS_FOC_STATUS_BUSY               (1u << 4)
#define TKS_FOC_STATUS_TRIP_N             (1u << 5)
#define TKS_FOC_STATUS_ACTIVE             (1u << 6)
#define TKS_FOC_STATUS_PENDING            (1u << 7)

#define TKS_FOC_TRIP_CAUSE(c)             (1u << (c))
#define TKS_FOC_TRIP_CAUSES_MASK          0xFFu
#define TKS_FOC_TRIP_FIRST_SHIFT          8u
#define TKS_FOC_TRIP_FIRST_MASK           (0x7u << 8)

#define TKS_FOC_EVENTS_STRAY              (1u << 0)
#define TKS_FOC_EVENTS_OVERRUN            (1u << 1)
#define TKS_FOC_EVENTS_LATE               (1u << 2)
#define TKS_FOC_EVENTS_UPDATE             (1u << 3)
#define TKS_FOC_EVENTS_MASK               0xFu

#define TKS_FOC_PERIOD_MASK               0xFFFFu
#define TKS_FOC_TIME_MASK                 0x0FFFu
#define TKS_FOC_REF_D_MASK                0x0000FFFFu
#define TKS_FOC_REF_Q_SHIFT               16u
#define TKS_FOC_REF_Q_MASK                0xFFFF0000u

#define TKS_FOC_VALUE_MASK                0x3FFFFu
#define TKS_FOC_THETA_MASK                0xFFFFFu
#define TKS_FOC_CMP_PERIOD_MASK           0xFFFFu
#define TKS_FOC_CMP_PERIOD_DOUBLE         (1u << 16)
#define TKS_FOC_CMP_TRIG_DELAY_MASK       0xFFFFu

/* ==========================================================================
 * Codes
 * ========================================================================== */

#define TKS_FOC_STATE_STOPPED             0u
#define TKS_FOC_STATE_RUNNING             1u
#define TKS_FOC_STATE_TRIPPED             2u

#define TKS_FOC_MODE_CURRENT              0u
#define TKS_FOC_MODE_VOLTAGE              1u
#define TKS_FOC_MODE_DUTY                 2u

#define TKS_FOC_SAFE_OFF                  0u
#define TKS_FOC_SAFE_ASC_LOW              1u
#define TKS_FOC_SAFE_ASC_HIGH             2u

#define TKS_FOC_CAUSE_HARDWARE            0u
#define TKS_FOC_CAUSE_OVERCURRENT         1u
#define TKS_FOC_CAUSE_PHASE_SUM           2u
#define TKS_FOC_CAUSE_VDC_HIGH            3u
#define TKS_FOC_CAUSE_VDC_LOW             4u
#define TKS_FOC_CAUSE_SAMPLE_TIMEOUT      5u
#define TKS_FOC_CAUSE_POSITION            6u
#define TKS_FOC_CAUSE_SOFTWARE            7u

#endif
