#ifndef WF_L2_REGS_H
#define WF_L2_REGS_H

/* ERROR CLASSES (bit index in ERR_STATUS, ERR_IRQ_EN, ERR_OVERFLOW, CNT_CLEAR and FATAL) */
#define WF_L2_ERR_TAG_CE                0u
#define WF_L2_ERR_TAG_UE                1u
#define WF_L2_ERR_DATA_CE               2u
#define WF_L2_ERR_DATA_UE               3u
#define WF_L2_ERR_POISON_IN             4u
#define WF_L2_ERR_DAT_ERR               5u
#define WF_L2_ERR_WB_ERR                6u
#define WF_L2_ERR_PROTOCOL              7u
#define WF_L2_NUM_ERR_CLASSES           8u
#define WF_L2_ERR_ALL_MASK              0x000000FFu

/* ID */
#define WF_L2_ID                        0x000u
#define WF_L2_ID_VALUE                  0x574C0100u
#define WF_L2_ID_MINOR_SHIFT            0u
#define WF_L2_ID_MINOR_MASK             0x000000FFu
#define WF_L2_ID_MAJOR_SHIFT            8u
#define WF_L2_ID_MAJOR_MASK             0x0000FF00u
#define WF_L2_ID_DESIGN_SHIFT           16u
#define WF_L2_ID_DESIGN_MASK            0xFFFF0000u

/* HWCFG */
#define WF_L2_HWCFG                     0x004u
#define WF_L2_HWCFG_MSHRS_SHIFT         0u
#define WF_L2_HWCFG_MSHRS_MASK          0x000000FFu
#define WF_L2_HWCFG_WB_SHIFT            8u
#define WF_L2_HWCFG_WB_MASK             0x0000FF00u
#define WF_L2_HWCFG_WAYS_SHIFT          16u
#define WF_L2_HWCFG_WAYS_MASK           0x00FF0000u
#define WF_L2_HWCFG_SET_BITS_SHIFT      24u
#define WF_L2_HWCFG_SET_BITS_MASK       0x0F000000u
#define WF_L2_HWCFG_LARGE_SHIFT         31u
#define WF_L2_HWCFG_LARGE_MASK          0x80000000u

/* FATAL, read-only, cleared by reset */
#define WF_L2_FATAL                     0x010u
#define WF_L2_FATAL_TAG_UE_SHIFT        1u
#define WF_L2_FATAL_TAG_UE_MASK         0x00000002u
#define WF_L2_FATAL_WB_ERR_SHIFT        6u
#define WF_L2_FATAL_WB_ERR_MASK         0x00000040u
#define WF_L2_FATAL_STOPPED_SHIFT       31u
#define WF_L2_FATAL_STOPPED_MASK        0x80000000u

/* RELEASE */
#define WF_L2_RELEASE                   0x014u
#define WF_L2_RELEASE_HELD_SHIFT        0u
#define WF_L2_RELEASE_HELD_MASK         0x00000001u

/* ERR_STATUS, ERR_IRQ_EN, ERR_OVERFLOW: bit WF_L2_ERR_<class> */
#define WF_L2_ERR_STATUS                0x020u
#define WF_L2_ERR_IRQ_EN                0x024u
#define WF_L2_ERR_OVERFLOW              0x028u

/* CNT_CLEAR */
#define WF_L2_CNT_CLEAR                 0x02Cu
#define WF_L2_CNT_CLEAR_CLASS_SHIFT     0u
#define WF_L2_CNT_CLEAR_CLASS_MASK      0x000000FFu

/* INJ_TAG, INJ_DATA */
#define WF_L2_INJ_TAG                   0x040u
#define WF_L2_INJ_DATA                  0x044u
#define WF_L2_INJ_BIT_SHIFT             0u
#define WF_L2_INJ_BIT_MASK              0x000001FFu
#define WF_L2_INJ_TWO_SHIFT             16u
#define WF_L2_INJ_TWO_MASK              0x00010000u
#define WF_L2_INJ_ARM_SHIFT             31u
#define WF_L2_INJ_ARM_MASK              0x80000000u
#define WF_L2_INJ_TAG_CODE_BITS         43u
#define WF_L2_INJ_DATA_CODE_BITS        288u

/* ERR_COUNT, one per class */
#define WF_L2_ERR_COUNT_BASE            0x080u
#define WF_L2_ERR_COUNT_STRIDE          0x004u
#define WF_L2_ERR_COUNT(cls)            (WF_L2_ERR_COUNT_BASE + WF_L2_ERR_COUNT_STRIDE * (cls))

/* First-error capture, four words per class */
#define WF_L2_CAP_BASE                  0x100u
#define WF_L2_CAP_STRIDE                0x010u
#define WF_L2_CAP_LOC(cls)              (WF_L2_CAP_BASE + WF_L2_CAP_STRIDE * (cls) + 0x0u)
#define WF_L2_CAP_TXN(cls)              (WF_L2_CAP_BASE + WF_L2_CAP_STRIDE * (cls) + 0x4u)
#define WF_L2_CAP_ADDR_LO(cls)          (WF_L2_CAP_BASE + WF_L2_CAP_STRIDE * (cls) + 0x8u)
#define WF_L2_CAP_ADDR_HI(cls)          (WF_L2_CAP_BASE + WF_L2_CAP_STRIDE * (cls) + 0xCu)

#define WF_L2_CAP_LOC_SET_SHIFT         0u
#define WF_L2_CAP_LOC_SET_MASK          0x000003FFu
#define WF_L2_CAP_LOC_WAY_SHIFT         12u
#define WF_L2_CAP_LOC_WAY_MASK          0x0000F000u
#define WF_L2_CAP_LOC_WORD_SHIFT        16u
#define WF_L2_CAP_LOC_WORD_MASK         0x00070000u
#define WF_L2_CAP_LOC_ARRAY_SHIFT       20u
#define WF_L2_CAP_LOC_ARRAY_MASK        0x00300000u
#define WF_L2_CAP_LOC_SYNDROME_SHIFT    24u
#define WF_L2_CAP_LOC_SYNDROME_MASK     0xFF000000u
#define WF_L2_ARRAY_TAG                 0u
#define WF_L2_ARRAY_DATA                1u
#define WF_L2_ARRAY_NONE                2u

#define WF_L2_CAP_TXN_TXN_SHIFT         0u
#define WF_L2_CAP_TXN_TXN_MASK          0x000000FFu

#define WF_L2_CAP_ADDR_HI_ADDR_SHIFT    0u
#define WF_L2_CAP_ADDR_HI_ADDR_MASK     0x000003FFu

#endif
