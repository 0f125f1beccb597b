/* Pecos-TIADC register map */
#ifndef TIC_REGS_H
#define TIC_REGS_H

#define TIC_ID_VALUE 0x54494310u /* "TIC", release 1.0 */

/* Register offsets */
#define TIC_REG_ID              0x000u
#define TIC_REG_MODE_REQ        0x004u
#define TIC_REG_STATUS          0x008u
#define TIC_REG_CMD             0x00Cu
#define TIC_REG_IRQ_STATUS      0x010u
#define TIC_REG_IRQ_ENABLE      0x014u
#define TIC_REG_SNAP_CRC        0x018u
#define TIC_REG_RESTORE_CRC     0x01Cu
#define TIC_REG_UPDATE_CFG      0x020u
#define TIC_REG_OFFSET_STEP     0x024u
#define TIC_REG_GAIN_STEP       0x028u
#define TIC_REG_SKEW_STEP       0x02Cu
#define TIC_REG_OFFSET_STEP_MAX 0x030u
#define TIC_REG_GAIN_STEP_MAX   0x034u
#define TIC_REG_SKEW_STEP_MAX   0x038u
#define TIC_REG_QUAL_LEVEL      0x040u
#define TIC_REG_POWER_FLOOR     0x044u
#define TIC_REG_CLIP_CFG        0x048u
#define TIC_REG_FREEZE_CFG      0x04Cu
#define TIC_REG_HOLDOFF         0x050u
#define TIC_REG_STARVE_LIMIT    0x054u
#define TIC_REG_CONV_CFG        0x058u
#define TIC_REG_DIV_CFG         0x05Cu
#define TIC_REG_HEALTH_OFFSET   0x060u
#define TIC_REG_HEALTH_GAIN     0x064u
#define TIC_REG_HEALTH_SKEW     0x068u
#define TIC_REG_UPDATE_COUNT    0x070u
#define TIC_REG_WINDOW_COUNT    0x074u
#define TIC_REG_GEAR            0x078u

/* Coefficient windows */
#define TIC_REG_SHADOW_OFFSET(k) (0x100u + 4u * (k))
#define TIC_REG_SHADOW_GAIN(k)   (0x140u + 4u * (k))
#define TIC_REG_SHADOW_SKEW(k)   (0x180u + 4u * (k))
#define TIC_REG_ACTIVE_OFFSET(k) (0x200u + 4u * (k))
#define TIC_REG_ACTIVE_GAIN(k)   (0x240u + 4u * (k))
#define TIC_REG_ACTIVE_SKEW(k)   (0x280u + 4u * (k))

#define TIC_OFFSET_BITS 13
#define TIC_GAIN_BITS   12
#define TIC_SKEW_BITS   12

/* Statistics window, read-only */
#define TIC_REG_STAT_P_LOW(k)      (0x400u + 16u * (k))
#define TIC_REG_STAT_P_HIGH(k)     (0x404u + 16u * (k))
#define TIC_REG_STAT_R_LOW(k)      (0x408u + 16u * (k))
#define TIC_REG_STAT_R_HIGH(k)     (0x40Cu + 16u * (k))
#define TIC_REG_STAT_M(k)          (0x500u + 4u * (k))
#define TIC_REG_STAT_COUNT         0x540u
#define TIC_REG_STAT_CLIP          0x544u
#define TIC_REG_STAT_CONC_BLOCKS   0x548u
#define TIC_REG_STAT_CONC_SUM      0x54Cu
#define TIC_REG_STAT_CONC_SQ_LOW   0x550u
#define TIC_REG_STAT_CONC_SQ_HIGH  0x554u
#define TIC_REG_STAT_FIRST         TIC_REG_STAT_P_LOW(0)
#define TIC_REG_STAT_LAST          TIC_REG_STAT_CONC_SQ_HIGH

/* Modes */
#define TIC_MODE_FREEZE     0u
#define TIC_MODE_TRACK      1u
#define TIC_MODE_BYPASS     2u
#define TIC_MODE_FOREGROUND 3u

/* STATUS */
#define TIC_STATUS_MODE_MASK     0x3u
#define TIC_STATUS_COMMIT_BUSY   (1u << 2)
#define TIC_STATUS_UPDATE_BUSY   (1u << 3)
#define TIC_STATUS_SNAP_LOCK     (1u << 4)
#define TIC_STATUS_SNAP_VALID    (1u << 5)
#define TIC_STATUS_RESTORE_BUSY  (1u << 6)
#define TIC_STATUS_MODE_PENDING  (1u << 7)

/* CMD */
#define TIC_CMD_COMMIT     (1u << 0)
#define TIC_CMD_SOFT_RESET (1u << 1)
#define TIC_CMD_SNAPSHOT   (1u << 2)
#define TIC_CMD_RELEASE    (1u << 3)
#define TIC_CMD_RESTORE    (1u << 4)

/* IRQ_STATUS and IRQ_ENABLE */
#define TIC_IRQ_CONVERGED(loop) (1u << (loop))
#define TIC_IRQ_DIVERGED(loop)  (1u << (4 + (loop)))
#define TIC_IRQ_RESTORE_ERROR   (1u << 8)
#define TIC_IRQ_STARVED         (1u << 9)
#define TIC_IRQ_UPDATE_DONE     (1u << 10)
#define TIC_IRQ_MASK            0x777u

/* Loops */
#define TIC_LOOP_OFFSET 0
#define TIC_LOOP_GAIN   1
#define TIC_LOOP_SKEW   2

/* UPDATE_CFG */
#define TIC_UPDATE_CFG_LOG_WINDOWS_MASK 0x1Fu
#define TIC_UPDATE_CFG_LOOP_ENABLE_LSB  8
#define TIC_UPDATE_CFG_LOOP_ENABLE_MASK (0x7u << 8)

/* OFFSET_STEP, GAIN_STEP, SKEW_STEP */
#define TIC_STEP_SHIFT_START_LSB  0
#define TIC_STEP_SHIFT_FINAL_LSB  8
#define TIC_STEP_GEAR_UPDATES_LSB 16
#define TIC_STEP_LEAK_SHIFT_LSB   24

/* FREEZE_CFG */
#define TIC_FREEZE_SPREAD_SHIFT_LSB  0
#define TIC_FREEZE_NYQUIST_SHIFT_LSB 8
#define TIC_FREEZE_DC_SHIFT_LSB      16
#define TIC_FREEZE_CONC_SHIFT_LSB    24

/* HOLDOFF */
#define TIC_HOLDOFF_AGC_LSB 0
#define TIC_HOLDOFF_RX_LSB  16

/* CONV_CFG, DIV_CFG */
#define TIC_MONITOR_THRESHOLD_LSB 0
#define TIC_MONITOR_COUNT_LSB     16

/* HEALTH_* */
#define TIC_HEALTH_LEARNED       (1u << 0)
#define TIC_HEALTH_REASON_LSB    1
#define TIC_HEALTH_REASON_MASK   (0xFu << 1)
#define TIC_HEALTH_CONVERGED     (1u << 5)
#define TIC_HEALTH_DIVERGED      (1u << 6)
#define TIC_HEALTH_CLAMPED       (1u << 7)
#define TIC_HEALTH_UPDATES_LSB   8
#define TIC_HEALTH_LAST_STEP_LSB 16

/* STAT_* fields; P, R, M and BS are sums, BQ a sum of squares */
#define TIC_STAT_P_HIGH_MASK         0xFFu      /* P[39:32] */
#define TIC_STAT_P_BITS              40
#define TIC_STAT_R_HIGH_BITS         9          /* R[40:32], sign-extended */
#define TIC_STAT_R_BITS              41
#define TIC_STAT_M_BITS              31         /* sign-extended */
#define TIC_STAT_COUNT_MASK          0x7FFFFu
#define TIC_STAT_CLIP_MASK           0x1FFFFu
#define TIC_STAT_CONC_BLOCKS_MASK    0x7FFu
#define TIC_STAT_CONC_SUM_BITS       23         /* sign-extended */
#define TIC_STAT_CONC_SQ_HIGH_MASK   0xFu       /* BQ[35:32] */
#define TIC_STAT_CONC_SQ_BITS        36

/* Reset values of the read-write registers */
#define TIC_RESET_UPDATE_CFG   0x0000070Cu
#define TIC_RESET_OFFSET_STEP  0x00040601u
#define TIC_RESET_GAIN_STEP    0x00040701u
#define TIC_RESET_SKEW_STEP    0x00040701u
#define TIC_RESET_STEP_MAX     0x00000400u
#define TIC_RESET_QUAL_LEVEL   0x00000780u
#define TIC_RESET_POWER_FLOOR  0x00001000u
#define TIC_RESET_CLIP_CFG     0x00000002u
#define TIC_RESET_FREEZE_CFG   0x02080603u
#define TIC_RESET_HOLDOFF      0x01000100u
#define TIC_RESET_STARVE_LIMIT 0x00002000u
#define TIC_RESET_CONV_CFG     0x00040040u
#define TIC_RESET_DIV_CFG      0x00080400u

/* CRC over the coefficient bank */
#define TIC_CRC_POLY 0x04C11DB7u
#define TIC_CRC_INIT 0xFFFFFFFFu

#endif /* TIC_REGS_H */
