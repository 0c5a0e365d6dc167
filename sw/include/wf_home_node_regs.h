#ifndef WF_HOME_NODE_REGS_H
#define WF_HOME_NODE_REGS_H

/* ERROR CLASSES (bit index in ERR_STATUS, ERR_IRQ_EN, ERR_OVERFLOW and CNT_CLEAR) */
#define WF_HN_ERR_SF_CE                 0u
#define WF_HN_ERR_SF_UE                 1u
#define WF_HN_ERR_REQ                   2u
#define WF_HN_ERR_RSP_DROP              3u
#define WF_HN_ERR_TIMEOUT               4u
#define WF_HN_ERR_AXI_RD                5u
#define WF_HN_ERR_AXI_WR                6u
#define WF_HN_ERR_DAT_DROP              7u
#define WF_HN_ERR_DAT_POISON            8u
#define WF_HN_NUM_ERR_CLASSES           9u
#define WF_HN_ERR_ALL_MASK              0x000001FFu

/* ID */
#define WF_HN_ID                        0x000u
#define WF_HN_ID_VALUE                  0x57460100u
#define WF_HN_ID_MINOR_SHIFT            0u
#define WF_HN_ID_MINOR_MASK             0x000000FFu
#define WF_HN_ID_MAJOR_SHIFT            8u
#define WF_HN_ID_MAJOR_MASK             0x0000FF00u
#define WF_HN_ID_DESIGN_SHIFT           16u
#define WF_HN_ID_DESIGN_MASK            0xFFFF0000u

/* HWCFG */
#define WF_HN_HWCFG                     0x004u
#define WF_HN_HWCFG_AGENTS_SHIFT        0u
#define WF_HN_HWCFG_AGENTS_MASK         0x000000FFu
#define WF_HN_HWCFG_TRACKERS_SHIFT      8u
#define WF_HN_HWCFG_TRACKERS_MASK       0x0000FF00u
#define WF_HN_HWCFG_WAYS_SHIFT          16u
#define WF_HN_HWCFG_WAYS_MASK           0x00FF0000u
#define WF_HN_HWCFG_SET_BITS_SHIFT      24u
#define WF_HN_HWCFG_SET_BITS_MASK       0x0F000000u
#define WF_HN_HWCFG_LARGE_SHIFT         31u
#define WF_HN_HWCFG_LARGE_MASK          0x80000000u

/* SNP_TIMEOUT */
#define WF_HN_SNP_TIMEOUT               0x010u
#define WF_HN_SNP_TIMEOUT_RESET         0x00000400u
#define WF_HN_SNP_TIMEOUT_CYCLES_SHIFT  0u
#define WF_HN_SNP_TIMEOUT_CYCLES_MASK   0x0000FFFFu

/* SCRUB_INTERVAL */
#define WF_HN_SCRUB_INTERVAL              0x014u
#define WF_HN_SCRUB_INTERVAL_CYCLES_SHIFT 0u
#define WF_HN_SCRUB_INTERVAL_CYCLES_MASK  0xFFFFFFFFu

/* SCRUB_STATUS */
#define WF_HN_SCRUB_STATUS                0x018u
#define WF_HN_SCRUB_STATUS_NEXT_SET_SHIFT 0u
#define WF_HN_SCRUB_STATUS_NEXT_SET_MASK  0x000007FFu

/* SCRUB_PASSES */
#define WF_HN_SCRUB_PASSES              0x01Cu

/* ERR_STATUS, ERR_IRQ_EN, ERR_OVERFLOW: bit WF_HN_ERR_<class> */
#define WF_HN_ERR_STATUS                0x020u
#define WF_HN_ERR_IRQ_EN                0x024u
#define WF_HN_ERR_OVERFLOW              0x028u

/* CNT_CLEAR */
#define WF_HN_CNT_CLEAR                     0x02Cu
#define WF_HN_CNT_CLEAR_CLASS_SHIFT         0u
#define WF_HN_CNT_CLEAR_CLASS_MASK          0x000001FFu
#define WF_HN_CNT_CLEAR_INJ_COUNT_SHIFT     16u
#define WF_HN_CNT_CLEAR_INJ_COUNT_MASK      0x00010000u
#define WF_HN_CNT_CLEAR_SCRUB_PASSES_SHIFT  17u
#define WF_HN_CNT_CLEAR_SCRUB_PASSES_MASK   0x00020000u
#define WF_HN_CNT_CLEAR_RCV_COUNT_SHIFT     18u
#define WF_HN_CNT_CLEAR_RCV_COUNT_MASK      0x00040000u
#define WF_HN_CNT_CLEAR_EVT_LOST_SHIFT      19u
#define WF_HN_CNT_CLEAR_EVT_LOST_MASK       0x00080000u

/* FAILED_LO (agents 0 to 31), FAILED_HI (agents 32 to 63), read-only, cleared by reset */
#define WF_HN_FAILED_LO                 0x030u
#define WF_HN_FAILED_HI                 0x034u

/* DBG_CTRL */
#define WF_HN_DBG_CTRL                  0x040u
#define WF_HN_DBG_CTRL_SET_SHIFT        0u
#define WF_HN_DBG_CTRL_SET_MASK         0x000007FFu
#define WF_HN_DBG_CTRL_WAY_SHIFT        16u
#define WF_HN_DBG_CTRL_WAY_MASK         0x000F0000u
#define WF_HN_DBG_CTRL_BUSY_SHIFT       29u
#define WF_HN_DBG_CTRL_BUSY_MASK        0x20000000u
#define WF_HN_DBG_CTRL_DONE_SHIFT       30u
#define WF_HN_DBG_CTRL_DONE_MASK        0x40000000u
#define WF_HN_DBG_CTRL_START_SHIFT      31u
#define WF_HN_DBG_CTRL_START_MASK       0x80000000u

/* DBG_TAG */
#define WF_HN_DBG_TAG                   0x044u
#define WF_HN_DBG_TAG_TAG_SHIFT         0u
#define WF_HN_DBG_TAG_TAG_MASK          0x07FFFFFFu
#define WF_HN_DBG_TAG_VALID_SHIFT       28u
#define WF_HN_DBG_TAG_VALID_MASK        0x10000000u
#define WF_HN_DBG_TAG_LOST_SHIFT        29u
#define WF_HN_DBG_TAG_LOST_MASK         0x20000000u
#define WF_HN_DBG_TAG_UNCORR_SHIFT      30u
#define WF_HN_DBG_TAG_UNCORR_MASK       0x40000000u

/* DBG_STATE */
#define WF_HN_DBG_STATE                 0x048u
#define WF_HN_DBG_STATE_STATE_SHIFT     0u
#define WF_HN_DBG_STATE_STATE_MASK      0x00000003u
#define WF_HN_DBG_STATE_OWNER_SHIFT     8u
#define WF_HN_DBG_STATE_OWNER_MASK      0x00003F00u
#define WF_HN_DBG_STATE_LOST_COUNT_SHIFT 16u
#define WF_HN_DBG_STATE_LOST_COUNT_MASK  0x000F0000u
#define WF_HN_SF_STATE_S                0u
#define WF_HN_SF_STATE_EM               1u
#define WF_HN_SF_STATE_O                2u
#define WF_HN_SF_STATE_UNKNOWN          3u

/* DBG_SHARERS */
#define WF_HN_DBG_SHARERS               0x04Cu
#define WF_HN_DBG_SHARERS_SHARERS_SHIFT 0u
#define WF_HN_DBG_SHARERS_SHARERS_MASK  0x1FFFFFFFu
/* Large build: coarse vector when COARSE is set, else four pointers of {valid, agent} */
#define WF_HN_DBG_SHARERS_COARSE_SHIFT  28u
#define WF_HN_DBG_SHARERS_COARSE_MASK   0x10000000u
#define WF_HN_DBG_SHARERS_GROUPS_SHIFT  0u
#define WF_HN_DBG_SHARERS_GROUPS_MASK   0x0000FFFFu
#define WF_HN_DBG_SHARERS_PTR_SHIFT(k)  (7u * (k))
#define WF_HN_DBG_SHARERS_PTR_AGENT_MASK(k) (0x3Fu << WF_HN_DBG_SHARERS_PTR_SHIFT(k))
#define WF_HN_DBG_SHARERS_PTR_VALID_MASK(k) (0x40u << WF_HN_DBG_SHARERS_PTR_SHIFT(k))

/* INJ_CTRL */
#define WF_HN_INJ_CTRL                  0x050u
#define WF_HN_INJ_CTRL_WORD_SHIFT       0u
#define WF_HN_INJ_CTRL_WORD_MASK        0x00000003u
#define WF_HN_INJ_CTRL_DOUBLE_SHIFT     2u
#define WF_HN_INJ_CTRL_DOUBLE_MASK      0x00000004u
#define WF_HN_INJ_CTRL_REPEAT_SHIFT     3u
#define WF_HN_INJ_CTRL_REPEAT_MASK      0x00000008u
#define WF_HN_INJ_CTRL_ARM_SHIFT        4u
#define WF_HN_INJ_CTRL_ARM_MASK         0x00000010u
#define WF_HN_INJ_CTRL_ACTIVE_SHIFT     5u
#define WF_HN_INJ_CTRL_ACTIVE_MASK      0x00000020u
#define WF_HN_INJ_CTRL_PERIOD_SHIFT     16u
#define WF_HN_INJ_CTRL_PERIOD_MASK      0xFFFF0000u
#define WF_HN_INJ_WORD_TAG              0u
#define WF_HN_INJ_WORD_STATE            1u
#define WF_HN_INJ_WORD_PARITY           2u
#define WF_HN_INJ_WORD_PAIR             3u

/* INJ_COUNT */
#define WF_HN_INJ_COUNT                 0x054u

/* RCV_COUNT */
#define WF_HN_RCV_COUNT                 0x058u

/* EVT_LOST */
#define WF_HN_EVT_LOST                  0x05Cu

/* ERR_COUNT, one per class */
#define WF_HN_ERR_COUNT_BASE            0x080u
#define WF_HN_ERR_COUNT_STRIDE          0x004u
#define WF_HN_ERR_COUNT(cls)            (WF_HN_ERR_COUNT_BASE + WF_HN_ERR_COUNT_STRIDE * (cls))

/* First-error capture, four words per class */
#define WF_HN_CAP_BASE                  0x100u
#define WF_HN_CAP_STRIDE                0x010u
#define WF_HN_CAP_LOC(cls)              (WF_HN_CAP_BASE + WF_HN_CAP_STRIDE * (cls) + 0x0u)
#define WF_HN_CAP_SRC(cls)              (WF_HN_CAP_BASE + WF_HN_CAP_STRIDE * (cls) + 0x4u)
#define WF_HN_CAP_ADDR_LO(cls)          (WF_HN_CAP_BASE + WF_HN_CAP_STRIDE * (cls) + 0x8u)
#define WF_HN_CAP_ADDR_HI(cls)          (WF_HN_CAP_BASE + WF_HN_CAP_STRIDE * (cls) + 0xCu)

#define WF_HN_CAP_LOC_SET_SHIFT         0u
#define WF_HN_CAP_LOC_SET_MASK          0x000007FFu
#define WF_HN_CAP_LOC_WAY_SHIFT         12u
#define WF_HN_CAP_LOC_WAY_MASK          0x0000F000u
#define WF_HN_CAP_LOC_WORD_SHIFT        16u
#define WF_HN_CAP_LOC_WORD_MASK         0x00030000u
#define WF_HN_CAP_LOC_SYNDROME_SHIFT    24u
#define WF_HN_CAP_LOC_SYNDROME_MASK     0xFF000000u

#define WF_HN_CAP_SRC_AGENT_SHIFT       0u
#define WF_HN_CAP_SRC_AGENT_MASK        0x0000003Fu
#define WF_HN_CAP_SRC_IDX_SHIFT         8u
#define WF_HN_CAP_SRC_IDX_MASK          0x00007F00u

#define WF_HN_CAP_ADDR_HI_ADDR_SHIFT    0u
#define WF_HN_CAP_ADDR_HI_ADDR_MASK     0x000003FFu

#endif
