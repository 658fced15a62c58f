#ifndef RWZ_REGS_H
#define RWZ_REGS_H

/* OFFSETS */
#define RWZ_ID                   0x000u
#define RWZ_BUILD                0x004u
#define RWZ_MODE                 0x008u
#define RWZ_STATUS               0x00Cu
#define RWZ_IRQ_STATUS           0x010u
#define RWZ_IRQ_ENABLE           0x014u
#define RWZ_RCFG_CMD             0x020u
#define RWZ_MAINT_BASE           0x024u
#define RWZ_MAINT_LIMIT          0x028u
#define RWZ_ERR_INFO             0x040u
#define RWZ_ERR_ADDR_LO          0x044u
#define RWZ_ERR_ADDR_HI          0x048u
#define RWZ_CNT_ECC_CORR         0x050u
#define RWZ_CNT_ECC_UNCORR       0x054u
#define RWZ_CNT_DOMAIN           0x058u
#define RWZ_CNT_PROTOCOL         0x05Cu
#define RWZ_CNT_MEM_RD           0x060u
#define RWZ_CNT_MEM_WR           0x064u
#define RWZ_CNT_BYP_DECERR       0x068u
#define RWZ_CNT_CMD_REFUSED      0x06Cu
#define RWZ_ECC_INJ_CTRL         0x070u
#define RWZ_ECC_INJ_MASK_LO      0x074u
#define RWZ_ECC_INJ_MASK_HI      0x078u
#define RWZ_LLC_CTRL             0x080u
#define RWZ_LLC_ERR_INFO         0x084u
#define RWZ_LLC_ERR_ADDR_LO      0x088u
#define RWZ_LLC_ERR_ADDR_HI      0x08Cu
#define RWZ_CNT_LLC_TAG_CORR     0x090u
#define RWZ_CNT_LLC_TAG_UNCORR   0x094u
#define RWZ_CNT_LLC_DATA_CORR    0x098u
#define RWZ_CNT_LLC_DATA_UNCORR  0x09Cu
#define RWZ_LLC_INJ_CTRL         0x0C0u
#define RWZ_LLC_INJ_MASK_LO      0x0C4u
#define RWZ_LLC_INJ_MASK_MID     0x0C8u
#define RWZ_LLC_INJ_MASK_HI      0x0CCu

/* classes 8 to 11 follow the LLC registers' block at 0x090 */
#define RWZ_NUM_ERR_CLASSES      12u
#define RWZ_CNT(cls)             (0x050u + 4u * (cls) + 0x20u * ((cls) >> 3))

#define RWZ_NUM_BANKS            2u
#define RWZ_LLC_HIT(b)           (0x0A0u + 4u * (b))
#define RWZ_LLC_MISS(b)          (0x0A8u + 4u * (b))
#define RWZ_LLC_DIRTY_EVICT(b)   (0x0B0u + 4u * (b))

#define RWZ_NUM_DOMAINS          8u
#define RWZ_NUM_WINDOWS          8u

#define RWZ_DMASK(d)             (0x100u + 4u * (d))
#define RWZ_SHADOW_DMASK(d)      (0x120u + 4u * (d))

#define RWZ_WIN_BASE(w)          (0x200u + 16u * (w))
#define RWZ_WIN_LIMIT(w)         (0x204u + 16u * (w))
#define RWZ_WIN_CTRL(w)          (0x208u + 16u * (w))
#define RWZ_SHADOW_WIN_BASE(w)   (0x300u + 16u * (w))
#define RWZ_SHADOW_WIN_LIMIT(w)  (0x304u + 16u * (w))
#define RWZ_SHADOW_WIN_CTRL(w)   (0x308u + 16u * (w))

/* RWZ_ID */
#define RWZ_ID_VALUE             0x525A0101u
#define RWZ_ID_ID_MASK           0xFFFF0000u
#define RWZ_ID_ID_SHIFT          16u
#define RWZ_ID_MAJOR_MASK        0x0000FF00u
#define RWZ_ID_MAJOR_SHIFT       8u
#define RWZ_ID_MINOR_MASK        0x000000FFu
#define RWZ_ID_MINOR_SHIFT       0u

/* RWZ_BUILD */
#define RWZ_BUILD_CORES_MASK        0x000000FFu
#define RWZ_BUILD_CORES_SHIFT       0u
#define RWZ_BUILD_SET_BITS_MASK     0x0000FF00u
#define RWZ_BUILD_SET_BITS_SHIFT    8u
#define RWZ_BUILD_TRK_ENTRIES_MASK  0x00FF0000u
#define RWZ_BUILD_TRK_ENTRIES_SHIFT 16u
#define RWZ_BUILD_LLC_WAYS_MASK     0xFF000000u
#define RWZ_BUILD_LLC_WAYS_SHIFT    24u

/* RWZ_MODE */
#define RWZ_MODE_STRICT          0x00000001u

/* RWZ_STATUS */
#define RWZ_STATUS_BUSY          0x00000001u
#define RWZ_STATUS_INIT          0x00000002u
#define RWZ_STATUS_OP_MASK       0x00000030u
#define RWZ_STATUS_OP_SHIFT      4u
#define RWZ_STATUS_EPOCH_MASK    0xFFFF0000u
#define RWZ_STATUS_EPOCH_SHIFT   16u

/* ERROR CLASSES */
#define RWZ_ERR_ECC_CORRECTED    0u
#define RWZ_ERR_ECC_UNCORRECTED  1u
#define RWZ_ERR_DOMAIN           2u
#define RWZ_ERR_PROTOCOL         3u
#define RWZ_ERR_MEM_READ         4u
#define RWZ_ERR_MEM_WRITE        5u
#define RWZ_ERR_BYPASS_DECODE    6u
#define RWZ_ERR_COMMAND          7u
#define RWZ_ERR_LLC_TAG_CORRECTED    8u
#define RWZ_ERR_LLC_TAG_UNCORRECTED  9u
#define RWZ_ERR_LLC_DATA_CORRECTED   10u
#define RWZ_ERR_LLC_DATA_UNCORRECTED 11u

/* RWZ_CNT and the LLC counters, saturating, any write clears */
#define RWZ_CNT_MAX              0xFFFFFFFFu

/* RWZ_IRQ_STATUS AND RWZ_IRQ_ENABLE */
/* class c sets bit c up to class 7, and bit c + 1 from class 8 on */
#define RWZ_IRQ_ERR(cls)         (1u << ((cls) + ((cls) >> 3)))
#define RWZ_IRQ_ERR_MASK         0x000000FFu
#define RWZ_IRQ_CMD_DONE         0x00000100u
#define RWZ_IRQ_LLC_ERR_MASK     0x00001E00u
#define RWZ_IRQ_LLC_ERR_SHIFT    9u
#define RWZ_IRQ_ENABLE_RESET     0x00001502u
#define RWZ_IRQ_CMD_REFUSED      RWZ_IRQ_ERR(RWZ_ERR_COMMAND)

/* RWZ_RCFG_CMD */
#define RWZ_RCFG_OP_MASK         0x00000003u
#define RWZ_RCFG_OP_SHIFT        0u
#define RWZ_RCFG_OP_NONE         0u
#define RWZ_RCFG_OP_MOVE         1u
#define RWZ_RCFG_OP_WINDOW       2u
#define RWZ_RCFG_OP_MAINT        3u
#define RWZ_RCFG_WINDOW_MASK     0x00000070u
#define RWZ_RCFG_WINDOW_SHIFT    4u
#define RWZ_RCFG_MAINT_OP_MASK   0x00000100u
#define RWZ_RCFG_MAINT_OP_SHIFT  8u
#define RWZ_RCFG_MAINT_CLEAN     0u
#define RWZ_RCFG_MAINT_CLEAN_INV 1u
#define RWZ_RCFG_SCOPE_MASK      0x00000600u
#define RWZ_RCFG_SCOPE_SHIFT     9u
#define RWZ_RCFG_SCOPE_RANGE     0u
#define RWZ_RCFG_SCOPE_CORE      1u
#define RWZ_RCFG_SCOPE_DOMAIN    2u
#define RWZ_RCFG_TARGET_MASK     0x00000800u
#define RWZ_RCFG_TARGET_SHIFT    11u
#define RWZ_RCFG_TARGET_FILTER   0u
#define RWZ_RCFG_TARGET_LLC      1u
#define RWZ_RCFG_ARG_MASK        0x000F0000u
#define RWZ_RCFG_ARG_SHIFT       16u

/* PAGE FIELDS OF THE WINDOW AND MAINTENANCE REGISTERS, PA[39:12] */
#define RWZ_PAGE_MASK            0x0FFFFFFFu
#define RWZ_PAGE_ADDR_SHIFT      12u  /* address to page number */

/* RWZ_WIN_CTRL AND RWZ_SHADOW_WIN_CTRL */
#define RWZ_WIN_CTRL_NC          0x00000001u

/* RWZ_DMASK AND RWZ_SHADOW_DMASK */
#define RWZ_DMASK_CORES_MASK     0x0000FFFFu

/* RWZ_ERR_INFO */
#define RWZ_ERR_INFO_VALID          0x00000001u
#define RWZ_ERR_INFO_OVERFLOW       0x00000002u
#define RWZ_ERR_INFO_CLASS_MASK     0x00000070u
#define RWZ_ERR_INFO_CLASS_SHIFT    4u
#define RWZ_ERR_INFO_BANK           0x00000080u
#define RWZ_ERR_INFO_CORE_MASK      0x00000F00u
#define RWZ_ERR_INFO_CORE_SHIFT     8u
#define RWZ_ERR_INFO_WAY_MASK       0x0000F000u
#define RWZ_ERR_INFO_WAY_SHIFT      12u
#define RWZ_ERR_INFO_SYNDROME_MASK  0x007F0000u
#define RWZ_ERR_INFO_SYNDROME_SHIFT 16u

/* RWZ_ERR_ADDR_HI */
#define RWZ_ERR_ADDR_HI_MASK     0x000000FFu

/* RWZ_ECC_INJ_CTRL */
#define RWZ_ECC_INJ_ARM          0x00000001u
#define RWZ_ECC_INJ_BANK         0x00000002u
#define RWZ_ECC_INJ_BANK_SHIFT   1u

/* RWZ_LLC_CTRL */
#define RWZ_LLC_CTRL_ALLOC_DIS   0x00000001u

/* RWZ_LLC_ERR_INFO */
#define RWZ_LLC_ERR_INFO_VALID          0x00000001u
#define RWZ_LLC_ERR_INFO_OVERFLOW       0x00000002u
#define RWZ_LLC_ERR_INFO_CLASS_MASK     0x000000F0u
#define RWZ_LLC_ERR_INFO_CLASS_SHIFT    4u
#define RWZ_LLC_ERR_INFO_BANK           0x00000100u
#define RWZ_LLC_ERR_INFO_WAY_MASK       0x00007000u
#define RWZ_LLC_ERR_INFO_WAY_SHIFT      12u
#define RWZ_LLC_ERR_INFO_WORD_MASK      0x00070000u
#define RWZ_LLC_ERR_INFO_WORD_SHIFT     16u
#define RWZ_LLC_ERR_INFO_SYNDROME_MASK  0xFF000000u
#define RWZ_LLC_ERR_INFO_SYNDROME_SHIFT 24u

/* RWZ_LLC_ERR_ADDR_HI */
#define RWZ_LLC_ERR_ADDR_HI_MASK 0x000000FFu

/* RWZ_LLC_INJ_CTRL */
#define RWZ_LLC_INJ_ARM          0x00000001u
#define RWZ_LLC_INJ_BANK         0x00000002u
#define RWZ_LLC_INJ_BANK_SHIFT   1u
#define RWZ_LLC_INJ_ARRAY        0x00000004u
#define RWZ_LLC_INJ_ARRAY_TAG    0u
#define RWZ_LLC_INJ_ARRAY_DATA   1u
#define RWZ_LLC_INJ_ARRAY_SHIFT  2u
#define RWZ_LLC_INJ_WORD_MASK    0x00000070u
#define RWZ_LLC_INJ_WORD_SHIFT   4u

/* RWZ_LLC_INJ_MASK_HI, check bits of the data codeword */
#define RWZ_LLC_INJ_MASK_HI_MASK 0x000000FFu

#endif
