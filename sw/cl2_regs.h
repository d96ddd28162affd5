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
#define CL2_REG_ERR_OVERFLOW       0x0A0u
#define CL2_REG_SCRUB_INTERVAL     0x0C0u
#define CL2_REG_SCRUB_PASSES       0x0C4u
#define CL2_REG_MNT_CMD            0x100u
#define CL2_REG_MNT_STATUS         0x104u
#define CL2_REG_MNT_ADDR_LO        0x108u
#define CL2_REG_MNT_ADDR_HI        0x10Cu
#define CL2_REG_MNT_ROW            0x110u
#define CL2_REG_FLUSH_CTRL         0x120u
#define CL2_REG_FLUSH_PROGRESS     0x124u
#define CL2_REG_PF_CTRL0           0x200u
#define CL2_REG_PF_THRESHOLD       0x220u
#define CL2_REG_PERF_CTRL          0x400u
#define CL2_REG_PERF_CORE_REQ0     0x480u
#define CL2_REG_PERF_AXI_RD0       0x4C0u
#define CL2_REG_PERF_AXI_WR0       0x4C8u
#define CL2_REG_PERF_BANK0         0x600u

#define CL2_REG_PART_MASK_STRIDE   4u
#define CL2_PART_MASK_CORES        8u
#define CL2_REG_PF_CTRL_STRIDE     4u

/* Performance counter offsets. Bits 31:0 at the offset, bits 47:32 at +4. */
#define CL2_REG_PERF_CORE_REQ(c)   (CL2_REG_PERF_CORE_REQ0 + 8u * (c))
#define CL2_REG_PERF_AXI_RD(p)     (CL2_REG_PERF_AXI_RD0 + 16u * (p))
#define CL2_REG_PERF_AXI_WR(p)     (CL2_REG_PERF_AXI_WR0 + 16u * (p))
#define CL2_REG_PERF_BANK(b, e)    (CL2_REG_PERF_BANK0 + 0x80u * (b) + 8u * (e))
#define CL2_REG_PERF_HIGH          4u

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
#define CL2_INT_MNT_DONE           0x00000020u
#define CL2_INT_FLUSH_DONE         0x00000040u
#define CL2_INT_ERRORS             0x0000001Fu
#define CL2_INT_ALL                0x0000007Fu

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

/* SCRUB_INTERVAL, 0 stops the scrubber */
#define CL2_SCRUB_INTERVAL_MASK    0x00FFFFFFu

/* MNT_CMD.OP */
#define CL2_MNT_OP_MASK            0x00000007u
#define CL2_MNT_OP_CLEAN_ADDR      0u
#define CL2_MNT_OP_CLEAN_INV_ADDR  1u
#define CL2_MNT_OP_CLEAN_WAY       2u
#define CL2_MNT_OP_CLEAN_INV_WAY   3u

/* MNT_STATUS */
#define CL2_MNT_STATUS_BUSY        0x00000001u
#define CL2_MNT_STATUS_FLUSH       0x00000002u
#define CL2_MNT_STATUS_OP_SHIFT    4u
#define CL2_MNT_STATUS_OP_MASK     0x00000030u
#define CL2_MNT_STATUS_FLUSH_ERR   0x00000040u

/* OP_STATUS values */
#define CL2_MNT_OKAY               0u
#define CL2_MNT_BUS_ERR            1u
#define CL2_MNT_ECC_ERR            2u

/* MNT_ADDR_LO holds PA[31:6], MNT_ADDR_HI holds PA[43:32] */
#define CL2_MNT_ADDR_LO_MASK       0xFFFFFFC0u
#define CL2_MNT_ADDR_HI_MASK       0x00000FFFu

/* MNT_ROW */
#define CL2_MNT_ROW_WAY_SHIFT      0u
#define CL2_MNT_ROW_WAY_MASK       0x0000000Fu
#define CL2_MNT_ROW_SET_SHIFT      4u
#define CL2_MNT_ROW_SET_MASK       0x000FFFF0u
#define CL2_MNT_ROW_BANK_SHIFT     24u
#define CL2_MNT_ROW_BANK_MASK      0x03000000u

/* FLUSH_CTRL */
#define CL2_FLUSH_CTRL_START       0x00000001u

/* PF_CTRL0..7 */
#define CL2_PF_ENABLE              0x00000001u
#define CL2_PF_DEGREE_SHIFT        4u
#define CL2_PF_DEGREE_MASK         0x00000070u
#define CL2_PF_DISTANCE_SHIFT      8u
#define CL2_PF_DISTANCE_MASK       0x00000F00u

/* PF_THRESHOLD, 0 to 32 */
#define CL2_PF_THRESHOLD_MASK      0x0000003Fu
#define CL2_PF_THRESHOLD_MAX       32u

/* PERF_CTRL */
#define CL2_PERF_CTRL_FREEZE       0x00000001u
#define CL2_PERF_CTRL_CLEAR        0x00000002u

/* Events of a bank, e in CL2_REG_PERF_BANK(b, e) */
#define CL2_PEV_HIT                0u
#define CL2_PEV_MISS               1u
#define CL2_PEV_EVICT              2u
#define CL2_PEV_DIRTY_WB           3u
#define CL2_PEV_SNOOP              4u
#define CL2_PEV_C2C                5u
#define CL2_PEV_WP_RIGHT           6u
#define CL2_PEV_WP_WRONG           7u
#define CL2_PEV_MSHR_FULL          8u
#define CL2_PEV_PF_ISSUE           9u
#define CL2_PEV_PF_USEFUL          10u
#define CL2_PEV_ECC_CORR           11u
#define CL2_PEV_ECC_UNCORR         12u
#define CL2_PEV_COUNT              13u

#endif
