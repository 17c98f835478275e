/* Erinys-JET global stage register map */

#ifndef ERY_L1GLOBAL_REGS_H
#define ERY_L1GLOBAL_REGS_H

/* Identification */
#define ERY_GL_IDENT_VALUE              0x45525947u
#define ERY_GL_VERSION_VALUE            0x00010200u

/* Block registers */
#define ERY_GL_REG_IDENT                0x0000u
#define ERY_GL_REG_VERSION              0x0004u
#define ERY_GL_REG_CTRL                 0x0008u
#define ERY_GL_REG_STATUS               0x000Cu
#define ERY_GL_REG_ORBIT_LENGTH         0x0014u
#define ERY_GL_REG_FRAME_DELAY          0x0018u
#define ERY_GL_REG_ACTIVE_MENU_ID       0x0030u

/* CTRL commands, write 1 to act */
#define ERY_GL_CTRL_RESYNC              (1u << 0)
#define ERY_GL_CTRL_MENU_ARM            (1u << 2)
#define ERY_GL_CTRL_COUNTER_CLEAR       (1u << 3)

/* STATUS bits */
#define ERY_GL_STATUS_PHASE_LOCKED      (1u << 0)
#define ERY_GL_STATUS_BCID_LOCKED       (1u << 1)
#define ERY_GL_STATUS_MENU_ARMED        (1u << 2)
#define ERY_GL_STATUS_MENU_IN_FLIGHT    (1u << 3)

/* Block register fields and legal ranges */
#define ERY_GL_ORBIT_LENGTH_MASK        0xFFFu
#define ERY_GL_ORBIT_LENGTH_MIN         16u
#define ERY_GL_ORBIT_LENGTH_MAX         4095u
#define ERY_GL_FRAME_DELAY_MASK         0xFFu
#define ERY_GL_FRAME_DELAY_MIN          10u
#define ERY_GL_FRAME_DELAY_MAX          159u
#define ERY_GL_ACTIVE_MENU_ID_MASK      0xFFFFu

/* Block register reset values */
#define ERY_GL_CTRL_RESET               0x00000000u
#define ERY_GL_STATUS_RESET             0x00000000u
#define ERY_GL_ORBIT_LENGTH_RESET       3564u
#define ERY_GL_FRAME_DELAY_RESET        109u
#define ERY_GL_ACTIVE_MENU_ID_RESET     0u

/* Counters, 32 bits, saturating, reset 0 */
#define ERY_GL_REG_REQUEST_COUNT        0x0040u
#define ERY_GL_REG_FRAMES_SKIPPED       0x0044u
#define ERY_GL_REG_STROBE_ERRORS        0x0050u
#define ERY_GL_REG_BC0_ERRORS           0x0054u
#define ERY_GL_REG_INPUT_MISSED_BASE    0x0080u
#define ERY_GL_REG_INPUT_MISSED(i)      (ERY_GL_REG_INPUT_MISSED_BASE + 4u * (i))
#define ERY_GL_REG_COND_PASSED_BASE     0x0100u
#define ERY_GL_REG_COND_PASSED(k)       (ERY_GL_REG_COND_PASSED_BASE + 4u * (k))
#define ERY_GL_REG_COND_ACCEPTED_BASE   0x0180u
#define ERY_GL_REG_COND_ACCEPTED(k)     (ERY_GL_REG_COND_ACCEPTED_BASE + 4u * (k))
#define ERY_GL_INPUTS                   6u
#define ERY_GL_CONDS                    32u

/* Shadow menu, refused while a switch is armed or in flight */
#define ERY_GL_REG_MENU_ID              0x0800u
#define ERY_GL_REG_INST_MENU_ID         0x0804u
#define ERY_GL_REG_MHT_JET_THR          0x0808u
#define ERY_GL_REG_COSH_BASE            0x0900u
#define ERY_GL_REG_COSH(row)            (ERY_GL_REG_COSH_BASE + 4u * (row))
#define ERY_GL_REG_SINH_BASE            0x0980u
#define ERY_GL_REG_SINH(row)            (ERY_GL_REG_SINH_BASE + 4u * (row))
#define ERY_GL_COSH_ROWS                32u
#define ERY_GL_REG_COND_BASE            0x0C00u
#define ERY_GL_REG_COND_STRIDE          0x0010u
#define ERY_GL_REG_COND_CFG(k)          (ERY_GL_REG_COND_BASE + ERY_GL_REG_COND_STRIDE * (k))
#define ERY_GL_REG_COND_THR(k)          (ERY_GL_REG_COND_BASE + ERY_GL_REG_COND_STRIDE * (k) + 0x4u)
#define ERY_GL_REG_COND_MASS(k)         (ERY_GL_REG_COND_BASE + ERY_GL_REG_COND_STRIDE * (k) + 0x8u)
#define ERY_GL_REG_PRESCALE(k)          (ERY_GL_REG_COND_BASE + ERY_GL_REG_COND_STRIDE * (k) + 0xCu)
#define ERY_GL_MENU_FIRST               0x0800u
#define ERY_GL_MENU_LAST                0x0DFFu

/* Shadow menu fields */
#define ERY_GL_MENU_ID_MASK             0xFFFFu
#define ERY_GL_INST_MENU_ID_MASK        0xFFFFu
#define ERY_GL_MHT_JET_THR_MASK         0x1FFFFFu
#define ERY_GL_COSH_MASK                0xFFFFFu
#define ERY_GL_SINH_MASK                0xFFFFFu
#define ERY_GL_COSH_FRAC                12u
#define ERY_GL_COND_CFG_TYPE_SHIFT      0u
#define ERY_GL_COND_CFG_TYPE_MASK       (0xFu << ERY_GL_COND_CFG_TYPE_SHIFT)
#define ERY_GL_COND_CFG_TYPE_MAX        9u
#define ERY_GL_COND_CFG_COUNT_SHIFT     4u
#define ERY_GL_COND_CFG_COUNT_MASK      (0x3u << ERY_GL_COND_CFG_COUNT_SHIFT)
#define ERY_GL_COND_CFG_ISO             (1u << 6)
#define ERY_GL_COND_CFG_HOE             (1u << 7)
#define ERY_GL_COND_CFG_SCORE           (1u << 8)
#define ERY_GL_COND_CFG_ETA_LOW_SHIFT   10u
#define ERY_GL_COND_CFG_ETA_LOW_MASK    (0x1Fu << ERY_GL_COND_CFG_ETA_LOW_SHIFT)
#define ERY_GL_COND_CFG_ETA_HIGH_SHIFT  15u
#define ERY_GL_COND_CFG_ETA_HIGH_MASK   (0x1Fu << ERY_GL_COND_CFG_ETA_HIGH_SHIFT)
#define ERY_GL_COND_CFG_MIN_DETA_SHIFT  20u
#define ERY_GL_COND_CFG_MIN_DETA_MASK   (0x1Fu << ERY_GL_COND_CFG_MIN_DETA_SHIFT)
#define ERY_GL_COND_CFG_ENABLE          (1u << 31)
#define ERY_GL_COND_THR_MASK            0xFFFFFFFFu
#define ERY_GL_COND_MASS_MASK           0xFFFFFFFFu
#define ERY_GL_PRESCALE_MASK            0xFFFFFFu

/* Condition types, the TYPE field of COND_CFG */
#define ERY_GL_COND_JET                 0u
#define ERY_GL_COND_EG                  1u
#define ERY_GL_COND_TAU                 2u
#define ERY_GL_COND_LRJ                 3u
#define ERY_GL_COND_ET                  4u
#define ERY_GL_COND_HT                  5u
#define ERY_GL_COND_MET                 6u
#define ERY_GL_COND_MHT                 7u
#define ERY_GL_COND_ANOMALY             8u
#define ERY_GL_COND_MASS                9u

/* Shadow menu reset values */
#define ERY_GL_COSH_RESET               0x00001000u
#define ERY_GL_MENU_OTHER_RESET         0x00000000u

#endif
