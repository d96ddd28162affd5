#ifndef CL2_REGS_H
#define CL2_REGS_H

/* Offsets */
#define CL2_REG_ID                 0x000u
#define CL2_REG_VERSION            0x004u
#define CL2_REG_BUILD              0x008u
#define CL2_REG_STATUS             0x00Cu
#define CL2_REG_INT_STATUS         0x010u
#define CL2_REG_INT_ENABLE         0x014u
#define CL2_REG_PART_MASK_CORE0    0x020u
#define CL2_REG_PART_MASK_IO       0x040u
#define CL2_REG_ERR_INFO           0x080u
#define CL2_REG_ERR_ADDR_LO        0x084u
#define CL2_REG_ERR_ADDR_HI        0x088u
#define CL2_REG_ERR_CLEAR          0x08Cu
#define CL2_REG_CNT_ECC_CORR       0x090u
#define CL2_REG_CNT_ECC_UNCORR     0x094u
#define CL2_REG_CNT_BUS_ERR        0x098u
#define CL2_REG_CNT_PROTO_ERR      0x09Cu

#define CL2_REG_PART_MASK_STRIDE   4u
#define CL2_PART_MASK_CORES        8u

/* ID and VERSION */
#define CL2_ID_VALUE               0x434C3200u
#define CL2_VERSION_VALUE          0x00010000u

/* BUILD */
#define CL2_BUILD_BANKS_SHIFT      0u
#define CL2_BUILD_BANKS_MASK       0x00000007u
#define CL2_BUILD_SETS_LOG2_SHIFT  4u
#define CL2_BUILD_SETS_LOG2_MASK   0x000000F0u
#define CL2_BUILD_PREFETCH         0x00000100u
#define CL2_BUILD_ATOMICS          0x00000200u
#define CL2_BUILD_IO               0x00000400u
#define CL2_BUILD_ECC              0x00000800u
#define CL2_BUILD_COUNTERS         0x00001000u

/* STATUS */
#define CL2_STATUS_INIT_DONE       0x00000001u

/* INT_STATUS and INT_ENABLE */
#define CL2_INT_ECC_CORR           0x00000001u
#define CL2_INT_ECC_UNCORR         0x00000002u
#define CL2_INT_FILL_BUS           0x00000004u
#define CL2_INT_WB_BUS             0x00000008u
#define CL2_INT_PROTOCOL           0x00000010u
#define CL2_INT_ALL                0x0000001Fu

/* PART_MASK_CORE0..7 and PART_MASK_IO, 0 means every way */
#define CL2_PART_MASK_WAYS_MASK    0x0000FFFFu

/* ERR_INFO */
#define CL2_ERR_INFO_VALID         0x00000001u
#define CL2_ERR_INFO_TYPE_SHIFT    1u
#define CL2_ERR_INFO_TYPE_MASK     0x0000000Eu
#define CL2_ERR_INFO_SYNDROME_SHIFT 8u
#define CL2_ERR_INFO_SYNDROME_MASK 0x0000FF00u
#define CL2_ERR_INFO_BANK_SHIFT    16u
#define CL2_ERR_INFO_BANK_MASK     0x00030000u

/* ERR_INFO.TYPE values */
#define CL2_ERR_TYPE_ECC_CORR      1u
#define CL2_ERR_TYPE_ECC_UNCORR    2u
#define CL2_ERR_TYPE_FILL_BUS      3u
#define CL2_ERR_TYPE_WB_BUS        4u
#define CL2_ERR_TYPE_PROTOCOL      5u

/* ERR_ADDR_LO holds PA[31:0], ERR_ADDR_HI holds PA[43:32] */
#define CL2_ERR_ADDR_LO_MASK       0xFFFFFFC0u
#define CL2_ERR_ADDR_HI_MASK       0x00000FFFu

/* ERR_CLEAR */
#define CL2_ERR_CLEAR_VALID        0x00000001u

#endif
