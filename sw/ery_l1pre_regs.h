/* Erinys-JET tower preprocessor register map */

#ifndef ERY_L1PRE_REGS_H
#define ERY_L1PRE_REGS_H

/* Identification */
#define ERY_PRE_IDENT_VALUE              0x45525950u
#define ERY_PRE_VERSION_VALUE            0x00010000u

/* Block registers */
#define ERY_PRE_REG_IDENT                0x0000u
#define ERY_PRE_REG_VERSION              0x0004u
#define ERY_PRE_REG_CTRL                 0x0008u
#define ERY_PRE_REG_STATUS               0x000Cu
#define ERY_PRE_REG_ORBIT_LENGTH         0x0014u
#define ERY_PRE_REG_ADC_DELAY            0x0018u
#define ERY_PRE_REG_SPY_BCID             0x001Cu

/* CTRL commands, write 1 to act */
#define ERY_PRE_CTRL_RESYNC              (1u << 0)
#define ERY_PRE_CTRL_SET_ARM             (1u << 2)
#define ERY_PRE_CTRL_COUNTER_CLEAR       (1u << 3)
#define ERY_PRE_CTRL_SPY_ARM             (1u << 4)

/* STATUS bits */
#define ERY_PRE_STATUS_PHASE_LOCKED      (1u << 0)
#define ERY_PRE_STATUS_BCID_LOCKED       (1u << 1)
#define ERY_PRE_STATUS_SET_ARMED         (1u << 2)
#define ERY_PRE_STATUS_SET_IN_FLIGHT     (1u << 3)
#define ERY_PRE_STATUS_CONFIGURED        (1u << 4)
#define ERY_PRE_STATUS_SPY_ARMED         (1u << 5)
#define ERY_PRE_STATUS_SPY_DONE          (1u << 6)

/* Block register fields and legal ranges */
#define ERY_PRE_ORBIT_LENGTH_MASK        0xFFFu
#define ERY_PRE_ORBIT_LENGTH_MIN         16u
#define ERY_PRE_ORBIT_LENGTH_MAX         4095u
#define ERY_PRE_ADC_DELAY_MASK           0xFu
#define ERY_PRE_ADC_DELAY_MAX            9u
#define ERY_PRE_SPY_BCID_MASK            0xFFFu

/* Block register reset values */
#define ERY_PRE_CTRL_RESET               0x00000000u
#define ERY_PRE_STATUS_RESET             0x00000000u
#define ERY_PRE_ORBIT_LENGTH_RESET       3564u
#define ERY_PRE_ADC_DELAY_RESET          0u
#define ERY_PRE_SPY_BCID_RESET           0u

/* Counters, 32 bits, saturating, reset 0 */
#define ERY_PRE_REG_MISSING_FRAMES       0x0040u
#define ERY_PRE_REG_BEAT_ERRORS          0x0044u
#define ERY_PRE_REG_SAT_PULSES           0x0048u
#define ERY_PRE_REG_ERROR_FRAMES         0x004Cu
#define ERY_PRE_REG_STROBE_ERRORS        0x0050u
#define ERY_PRE_REG_BC0_ERRORS           0x0054u
#define ERY_PRE_REG_RATE_BASE            0x2000u
#define ERY_PRE_REG_RATE(c)              (ERY_PRE_REG_RATE_BASE + 4u * (c))

/* Shadow settings, refused while a switch is armed or in flight */
#define ERY_PRE_REG_SAT_HIGH             0x0800u
#define ERY_PRE_REG_TIMING_LIMIT         0x0804u
#define ERY_PRE_REG_TIMING_MIN_ET        0x0808u
#define ERY_PRE_REG_LINK_CFG             0x080Cu
#define ERY_PRE_REG_CHANNEL_BASE         0x1000u
#define ERY_PRE_REG_CHANNEL_STRIDE       0x0010u
#define ERY_PRE_REG_COEF(c)              (ERY_PRE_REG_CHANNEL_BASE + ERY_PRE_REG_CHANNEL_STRIDE * (c))
#define ERY_PRE_REG_PEDESTAL(c)          (ERY_PRE_REG_CHANNEL_BASE + ERY_PRE_REG_CHANNEL_STRIDE * (c) + 0x4u)
#define ERY_PRE_REG_CHANNEL_CFG(c)       (ERY_PRE_REG_CHANNEL_BASE + ERY_PRE_REG_CHANNEL_STRIDE * (c) + 0x8u)
#define ERY_PRE_CHANNELS                 64u

/* Shadow settings fields */
#define ERY_PRE_SAT_HIGH_MASK            0x3FFu
#define ERY_PRE_TIMING_LIMIT_MASK        0xFFFu
#define ERY_PRE_TIMING_MIN_ET_MASK       0xFFu
#define ERY_PRE_LINK_CFG_CORE_ID_SHIFT   0u
#define ERY_PRE_LINK_CFG_CORE_ID_MASK    (0x1Fu << ERY_PRE_LINK_CFG_CORE_ID_SHIFT)
#define ERY_PRE_LINK_CFG_HALO_ID_SHIFT   8u
#define ERY_PRE_LINK_CFG_HALO_ID_MASK    (0x1Fu << ERY_PRE_LINK_CFG_HALO_ID_SHIFT)
#define ERY_PRE_LINK_CFG_HALO_ENABLE     (1u << 16)
#define ERY_PRE_COEF_TAPS                5u
#define ERY_PRE_COEF_SHIFT(i)            (6u * (i))
#define ERY_PRE_COEF_MASK(i)             (0x3Fu << ERY_PRE_COEF_SHIFT(i))
#define ERY_PRE_PEDESTAL_MASK            0x7FFFFu
#define ERY_PRE_CHANNEL_CFG_GAIN_SHIFT   0u
#define ERY_PRE_CHANNEL_CFG_GAIN_MASK    (0xFFFu << ERY_PRE_CHANNEL_CFG_GAIN_SHIFT)
#define ERY_PRE_CHANNEL_CFG_NOISE_SHIFT  16u
#define ERY_PRE_CHANNEL_CFG_NOISE_MASK   (0xFFu << ERY_PRE_CHANNEL_CFG_NOISE_SHIFT)
#define ERY_PRE_CHANNEL_CFG_MASK         (1u << 31)

/* Shadow settings reset values: every channel masked, the halo link off */
#define ERY_PRE_CHANNEL_CFG_RESET        0x80000000u
#define ERY_PRE_SETTINGS_OTHER_RESET     0x00000000u

/* Spy, three words per captured beat, parts 0 to 2 */
#define ERY_PRE_REG_SPY_BASE             0x4000u
#define ERY_PRE_REG_SPY_STRIDE           0x0010u
#define ERY_PRE_REG_SPY(w, q)            (ERY_PRE_REG_SPY_BASE + ERY_PRE_REG_SPY_STRIDE * (w) + 4u * (q))
#define ERY_PRE_SPY_WORDS                128u
#define ERY_PRE_SPY_PARTS                3u
#define ERY_PRE_SPY_FRAMES               16u
#define ERY_PRE_SPY_PART2_MASK           0x3FFFFu
#define ERY_PRE_SPY_PART2_ERROR          (1u << 16)
#define ERY_PRE_SPY_PART2_IN_ORDER       (1u << 17)

#endif
