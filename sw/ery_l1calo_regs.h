/* Erinys-JET register map */

#ifndef ERY_L1CALO_REGS_H
#define ERY_L1CALO_REGS_H

/* Identification */
#define ERY_IDENT_VALUE                 0x45525931u
#define ERY_VERSION_VALUE               0x00020400u

/* Block registers */
#define ERY_REG_IDENT                   0x0000u
#define ERY_REG_VERSION                 0x0004u
#define ERY_REG_CTRL                    0x0008u
#define ERY_REG_STATUS                  0x000Cu
#define ERY_REG_INSTANCE                0x0010u
#define ERY_REG_ORBIT_LENGTH            0x0014u
#define ERY_REG_ALIGN_DELAY             0x0018u
#define ERY_REG_LINK_ENABLE             0x001Cu
#define ERY_REG_LINK_LOCKED             0x0020u
#define ERY_REG_L1_LATENCY              0x0024u
#define ERY_REG_BUSY_THRESHOLD          0x0028u
#define ERY_REG_SPY_BCID                0x002Cu
#define ERY_REG_ACTIVE_MENU_ID          0x0030u

/* CTRL commands, write 1 to act */
#define ERY_CTRL_RESYNC                 (1u << 0)
#define ERY_CTRL_REALIGN                (1u << 1)
#define ERY_CTRL_MENU_ARM               (1u << 2)
#define ERY_CTRL_COUNTER_CLEAR          (1u << 3)
#define ERY_CTRL_SPY_ARM                (1u << 4)

/* STATUS bits */
#define ERY_STATUS_PHASE_LOCKED         (1u << 0)
#define ERY_STATUS_BCID_LOCKED          (1u << 1)
#define ERY_STATUS_MENU_ARMED           (1u << 2)
#define ERY_STATUS_MENU_IN_FLIGHT       (1u << 3)
#define ERY_STATUS_SPY_ARMED            (1u << 4)
#define ERY_STATUS_SPY_DONE             (1u << 5)
#define ERY_STATUS_BUSY                 (1u << 6)

/* Block register fields and legal ranges */
#define ERY_INSTANCE_MASK               0x7u
#define ERY_ORBIT_LENGTH_MASK           0xFFFu
#define ERY_ORBIT_LENGTH_MIN            16u
#define ERY_ORBIT_LENGTH_MAX            4095u
#define ERY_ALIGN_DELAY_MASK            0x3Fu
#define ERY_ALIGN_DELAY_MIN             11u
#define ERY_ALIGN_DELAY_MAX             63u
#define ERY_LINK_MASK                   0xFFFFFFu
#define ERY_L1_LATENCY_MASK             0x7Fu
#define ERY_L1_LATENCY_MIN              20u
#define ERY_L1_LATENCY_MAX              120u
#define ERY_BUSY_THRESHOLD_MASK         0xFu
#define ERY_BUSY_THRESHOLD_MAX          8u
#define ERY_SPY_BCID_MASK               0xFFFu
#define ERY_ACTIVE_MENU_ID_MASK         0xFFFFu

/* Block register reset values */
#define ERY_CTRL_RESET                  0x00000000u
#define ERY_STATUS_RESET                0x00000040u
#define ERY_ORBIT_LENGTH_RESET          3564u
#define ERY_ALIGN_DELAY_RESET           40u
#define ERY_LINK_ENABLE_RESET           0x00FFFFFFu
#define ERY_LINK_LOCKED_RESET           0x00000000u
#define ERY_L1_LATENCY_RESET            100u
#define ERY_BUSY_THRESHOLD_RESET        2u
#define ERY_SPY_BCID_RESET              0u
#define ERY_ACTIVE_MENU_ID_RESET        0u

/* Block counters, 32 bits, saturating, reset 0 */
#define ERY_REG_L1A_COUNT               0x0040u
#define ERY_REG_EVENT_COUNT             0x0044u
#define ERY_REG_BUSY_CYCLES             0x0048u
#define ERY_REG_L1A_DROPPED             0x004Cu
#define ERY_REG_STROBE_ERRORS           0x0050u
#define ERY_REG_BC0_ERRORS              0x0054u
#define ERY_REG_OOT_REJECTED            0x0058u
#define ERY_REG_MERGE_LOW_ABSENT        0x005Cu
#define ERY_REG_MERGE_HIGH_ABSENT       0x0060u
#define ERY_REG_ANOMALY_COUNT           0x0064u

/* Link error counters, 16 bits, saturating, reset 0 */
#define ERY_REG_LINK_ERR_BASE           0x0100u
#define ERY_REG_LINK_ERR_KIND_STRIDE    0x0080u
#define ERY_REG_LINK_ERR(kind, link)    (ERY_REG_LINK_ERR_BASE + ERY_REG_LINK_ERR_KIND_STRIDE * (kind) + 4u * (link))
#define ERY_LINK_ERR_MASK               0xFFFFu
#define ERY_NUM_LINKS                   24u
#define ERY_LINK_ERR_KINDS              7u
#define ERY_LINK_ERR_CRC                0u
#define ERY_LINK_ERR_BCID               1u
#define ERY_LINK_ERR_LINK_ID            2u
#define ERY_LINK_ERR_SOURCE             3u
#define ERY_LINK_ERR_FRAMING            4u
#define ERY_LINK_ERR_MISSING            5u
#define ERY_LINK_ERR_OVERFLOW           6u

/* Shadow menu */
#define ERY_REG_MENU_ID                 0x0800u
#define ERY_REG_JET_CFG                 0x0804u
#define ERY_REG_JET_SEED_THR            0x0808u
#define ERY_REG_JET_THR                 0x080Cu
#define ERY_REG_PU_THR                  0x0810u
#define ERY_REG_EG_SEED_THR             0x0814u
#define ERY_REG_EG_THR                  0x0818u
#define ERY_REG_EG_CUTS                 0x081Cu
#define ERY_REG_OLR_CFG                 0x0820u
#define ERY_REG_OLR_CUT                 0x0824u
#define ERY_REG_OLR_EG_MIN_ET           0x0828u
#define ERY_REG_OBJ_COUNTS              0x082Cu
#define ERY_REG_SUM_TOWER_THR           0x0830u
#define ERY_REG_HT_THR                  0x0834u
#define ERY_REG_DPHI_BASE               0x0840u
#define ERY_REG_DPHI2(w)                (ERY_REG_DPHI_BASE + 4u * (w))
#define ERY_REG_TAU_CFG                 0x0880u
#define ERY_REG_TAU_SEED_THR            0x0884u
#define ERY_REG_TAU_THR                 0x0888u
#define ERY_REG_TAU_ISO                 0x088Cu
#define ERY_REG_LRJ_SUBJET_THR          0x0890u
#define ERY_REG_LRJ_SEED_THR            0x0894u
#define ERY_REG_LRJ_THR                 0x0898u
#define ERY_REG_LRJ_CUT                 0x089Cu
#define ERY_REG_LRJ_DETA_BASE           0x08A0u
#define ERY_REG_LRJ_DETA2(w)            (ERY_REG_LRJ_DETA_BASE + 4u * (w))
#define ERY_LRJ_DETA_WORDS              8u
#define ERY_REG_OOT_CFG                 0x08C0u
#define ERY_REG_OOT_THR                 0x08C4u
#define ERY_REG_LRJ_MERGE               0x08C8u
#define ERY_REG_ANOMALY_CFG             0x08CCu
#define ERY_REG_ANOMALY_THR             0x08D0u
#define ERY_REG_ANOMALY_OFFSET          0x08D4u
#define ERY_REG_CAL_BASE                0x0900u
#define ERY_REG_CAL_EM(row)             (ERY_REG_CAL_BASE + 8u * (row))
#define ERY_REG_CAL_HAD(row)            (ERY_REG_CAL_BASE + 8u * (row) + 4u)
#define ERY_REG_HOT_MASK_BASE           0x0A00u
#define ERY_REG_HOT_MASK(col)           (ERY_REG_HOT_MASK_BASE + 4u * (col))
#define ERY_REG_ANOMALY_BIAS_BASE       0x0A60u
#define ERY_REG_ANOMALY_BIAS(unit)      (ERY_REG_ANOMALY_BIAS_BASE + 4u * (unit))
#define ERY_REG_ANOMALY_OUT_BASE        0x0AA0u
#define ERY_REG_ANOMALY_OUT(w)          (ERY_REG_ANOMALY_OUT_BASE + 4u * (w))
#define ERY_ANOMALY_HIDDEN              16u
#define ERY_ANOMALY_OUT_WORDS           4u
#define ERY_MENU_FIRST                  0x0800u
#define ERY_MENU_LAST                   0x0AFFu

/* Shadow menu fields */
#define ERY_MENU_ID_MASK                0xFFFFu
#define ERY_JET_CFG_SIZE_SHIFT          0u
#define ERY_JET_CFG_SIZE_MASK           (0x3u << ERY_JET_CFG_SIZE_SHIFT)
#define ERY_JET_CFG_PU_ENABLE           (1u << 8)
#define ERY_JET_SEED_THR_MASK           0x3FFFu
#define ERY_JET_THR_MASK                0x1FFFFFu
#define ERY_PU_THR_MASK                 0x3FFFu
#define ERY_EG_SEED_THR_MASK            0x1FFFu
#define ERY_EG_THR_MASK                 0x3FFFu
#define ERY_EG_CUTS_HOE_SHIFT           0u
#define ERY_EG_CUTS_HOE_MASK            (0xFFu << ERY_EG_CUTS_HOE_SHIFT)
#define ERY_EG_CUTS_ISO_SHIFT           8u
#define ERY_EG_CUTS_ISO_MASK            (0xFFu << ERY_EG_CUTS_ISO_SHIFT)
#define ERY_OLR_CFG_ENABLE              (1u << 0)
#define ERY_OLR_CFG_JET_PRIORITY        (1u << 1)
#define ERY_OLR_CFG_QUAL_ET             (1u << 2)
#define ERY_OLR_CFG_QUAL_ISO            (1u << 3)
#define ERY_OLR_CFG_QUAL_HOE            (1u << 4)
#define ERY_OLR_CFG_BANK                (1u << 8)
#define ERY_OLR_CUT_MASK                0x1FFu
#define ERY_OLR_EG_MIN_ET_MASK          0x3FFFu
#define ERY_OBJ_COUNTS_JETS_SHIFT       0u
#define ERY_OBJ_COUNTS_JETS_MASK        (0xFu << ERY_OBJ_COUNTS_JETS_SHIFT)
#define ERY_OBJ_COUNTS_JETS_MAX         12u
#define ERY_OBJ_COUNTS_EGS_SHIFT        4u
#define ERY_OBJ_COUNTS_EGS_MASK         (0xFu << ERY_OBJ_COUNTS_EGS_SHIFT)
#define ERY_OBJ_COUNTS_EGS_MAX          8u
#define ERY_OBJ_COUNTS_TAUS_SHIFT       8u
#define ERY_OBJ_COUNTS_TAUS_MASK        (0xFu << ERY_OBJ_COUNTS_TAUS_SHIFT)
#define ERY_OBJ_COUNTS_TAUS_MAX         4u
#define ERY_OBJ_COUNTS_LRJETS_SHIFT     12u
#define ERY_OBJ_COUNTS_LRJETS_MASK      (0xFu << ERY_OBJ_COUNTS_LRJETS_SHIFT)
#define ERY_OBJ_COUNTS_LRJETS_MAX       4u
#define ERY_SUM_TOWER_THR_MASK          0x3FFFu
#define ERY_HT_THR_MASK                 0x1FFFFFu
#define ERY_TAU_CFG_CONE_SHIFT          0u
#define ERY_TAU_CFG_CONE_MASK           (0x3u << ERY_TAU_CFG_CONE_SHIFT)
#define ERY_TAU_CFG_CONE_MIN            1u
#define ERY_TAU_CFG_CONE_MAX            3u
#define ERY_TAU_CFG_PU_ENABLE           (1u << 8)
#define ERY_TAU_CFG_ISO_ONLY            (1u << 9)
#define ERY_TAU_SEED_THR_MASK           0x3FFFu
#define ERY_TAU_THR_MASK                0x3FFFFu
#define ERY_TAU_ISO_CUT_SHIFT           0u
#define ERY_TAU_ISO_CUT_MASK            (0xFFu << ERY_TAU_ISO_CUT_SHIFT)
#define ERY_TAU_ISO_SHIFT_SHIFT         8u
#define ERY_TAU_ISO_SHIFT_MASK          (0x7u << ERY_TAU_ISO_SHIFT_SHIFT)
#define ERY_LRJ_SUBJET_THR_MASK         0x1FFFFFu
#define ERY_LRJ_SEED_THR_MASK           0x1FFFFFu
#define ERY_LRJ_THR_MASK                0x1FFFFFu
#define ERY_LRJ_CUT_MASK                0x1FFu
#define ERY_OOT_CFG_MODE_SHIFT          0u
#define ERY_OOT_CFG_MODE_MASK           (0x3u << ERY_OOT_CFG_MODE_SHIFT)
#define ERY_OOT_CFG_MODE_MAX            2u
#define ERY_OOT_MODE_OFF                0u
#define ERY_OOT_MODE_BELOW              1u
#define ERY_OOT_MODE_ALL                2u
#define ERY_OOT_THR_MASK                0x3FFFu
#define ERY_LRJ_MERGE_ENABLE            (1u << 0)
#define ERY_ANOMALY_CFG_ENABLE          (1u << 0)
#define ERY_ANOMALY_CFG_BANK            (1u << 4)
#define ERY_ANOMALY_CFG_SHIFT1_SHIFT    8u
#define ERY_ANOMALY_CFG_SHIFT1_MASK     (0xFu << ERY_ANOMALY_CFG_SHIFT1_SHIFT)
#define ERY_ANOMALY_CFG_SHIFT2_SHIFT    12u
#define ERY_ANOMALY_CFG_SHIFT2_MASK     (0xFu << ERY_ANOMALY_CFG_SHIFT2_SHIFT)
#define ERY_ANOMALY_THR_MASK            0xFFFFu
#define ERY_ANOMALY_SIGNED_MASK         0xFFFFFu
#define ERY_CAL_GAIN_SHIFT              0u
#define ERY_CAL_GAIN_MASK               (0x7FFu << ERY_CAL_GAIN_SHIFT)
#define ERY_CAL_OFFSET_SHIFT            16u
#define ERY_CAL_OFFSET_MASK             (0x3FFFu << ERY_CAL_OFFSET_SHIFT)

/* Shadow menu reset values */
#define ERY_MENU_ID_RESET               0x00000000u
#define ERY_OBJ_COUNTS_RESET            0x0000448Cu
#define ERY_TAU_CFG_RESET               0x00000001u
#define ERY_CAL_RESET                   0x00000200u
#define ERY_MENU_OTHER_RESET            0x00000000u

/* Delta-eta table, not reset, byte strobes apply */
#define ERY_REG_DETA_BASE               0x1000u
#define ERY_REG_DETA_BANK_STRIDE        0x0400u
#define ERY_REG_DETA2(bank, row, w)     (ERY_REG_DETA_BASE + ERY_REG_DETA_BANK_STRIDE * (bank) + 0x20u * (row) + 4u * (w))

/* Tower spy, read only */
#define ERY_REG_SPY_BASE                0x2000u
#define ERY_SPY_TOWER_WORDS             384u
#define ERY_SPY_TIMING_WORDS            24u
#define ERY_SPY_WORDS                   408u
#define ERY_REG_SPY(row, w)             (ERY_REG_SPY_BASE + 4u * (12u * (row) + (w)))
#define ERY_SPY_LOW_SHIFT               0u
#define ERY_SPY_HIGH_SHIFT              16u
#define ERY_REG_SPY_TIMING_BASE         0x2600u
#define ERY_REG_SPY_TIMING(col)         (ERY_REG_SPY_TIMING_BASE + 4u * (col))

/* Anomaly weight RAM, not reset, byte strobes apply. Byte k of word w of region row g is the
   weight of hidden unit 4 (w % 4) + k and region 4 g + w / 4. */
#define ERY_REG_ANOMALY_W_BASE          0x3000u
#define ERY_REG_ANOMALY_W_BANK_STRIDE   0x0200u
#define ERY_ANOMALY_W_ROWS              8u
#define ERY_ANOMALY_W_WORDS             16u
#define ERY_REG_ANOMALY_W(bank, row, w) (ERY_REG_ANOMALY_W_BASE + ERY_REG_ANOMALY_W_BANK_STRIDE * (bank) + 0x40u * (row) + 4u * (w))

#endif
