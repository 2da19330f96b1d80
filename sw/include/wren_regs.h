/* Wrentham-TLB registers */

#ifndef WREN_REGS_H
#define WREN_REGS_H

/* Identification */
#define WREN_ID                             0x000u
#define WREN_ID_MINOR_SHIFT                 0u
#define WREN_ID_MINOR_MASK                  0x000000ffu
#define WREN_ID_MAJOR_SHIFT                 8u
#define WREN_ID_MAJOR_MASK                  0x0000ff00u
#define WREN_ID_IDENT_SHIFT                 16u
#define WREN_ID_IDENT_MASK                  0xffff0000u
#define WREN_ID_VALUE                       0x57520100u

#define WREN_CONFIG0                        0x004u
#define WREN_CONFIG0_TILE_ID_SHIFT          0u
#define WREN_CONFIG0_TILE_ID_MASK           0x00000007u
#define WREN_CONFIG0_NUM_TILES_SHIFT        4u
#define WREN_CONFIG0_NUM_TILES_MASK         0x000000f0u
#define WREN_CONFIG0_L1I_ENTRIES_SHIFT      8u
#define WREN_CONFIG0_L1I_ENTRIES_MASK       0x0000ff00u
#define WREN_CONFIG0_L1D_ENTRIES_SHIFT      16u
#define WREN_CONFIG0_L1D_ENTRIES_MASK       0x00ff0000u
#define WREN_CONFIG0_MTQ_ENTRIES_SHIFT      24u
#define WREN_CONFIG0_MTQ_ENTRIES_MASK       0xff000000u

#define WREN_CONFIG1                        0x008u
#define WREN_CONFIG1_L2_SETS_SHIFT          0u
#define WREN_CONFIG1_L2_SETS_MASK           0x0000ffffu
#define WREN_CONFIG1_L2_WAYS_SHIFT          16u
#define WREN_CONFIG1_L2_WAYS_MASK           0x00ff0000u
#define WREN_CONFIG1_WALKERS_SHIFT          24u
#define WREN_CONFIG1_WALKERS_MASK           0xff000000u

#define WREN_CONFIG2                        0x00cu
#define WREN_CONFIG2_PWC_S_ENTRIES_SHIFT    0u
#define WREN_CONFIG2_PWC_S_ENTRIES_MASK     0x000000ffu
#define WREN_CONFIG2_PWC_G_ENTRIES_SHIFT    8u
#define WREN_CONFIG2_PWC_G_ENTRIES_MASK     0x0000ff00u
#define WREN_CONFIG2_L1I_MISS_ENTRIES_SHIFT 16u
#define WREN_CONFIG2_L1I_MISS_ENTRIES_MASK  0x00ff0000u
#define WREN_CONFIG2_L1D_MISS_ENTRIES_SHIFT 24u
#define WREN_CONFIG2_L1D_MISS_ENTRIES_MASK  0xff000000u

/* Control */
#define WREN_MISS_CTRL                      0x040u
#define WREN_MISS_CTRL_TIMEOUT_SHIFT        0u
#define WREN_MISS_CTRL_TIMEOUT_MASK         0x0000ffffu
#define WREN_MISS_CTRL_RETRIES_SHIFT        16u
#define WREN_MISS_CTRL_RETRIES_MASK         0x000f0000u

#define WREN_SDN_CTRL                       0x044u
#define WREN_SDN_CTRL_TIMEOUT_SHIFT         0u
#define WREN_SDN_CTRL_TIMEOUT_MASK          0x0000ffffu
#define WREN_SDN_CTRL_RETRIES_SHIFT         16u
#define WREN_SDN_CTRL_RETRIES_MASK          0x000f0000u

#define WREN_WALK_CTRL                      0x048u
#define WREN_WALK_CTRL_RESTART_LIMIT_SHIFT  0u
#define WREN_WALK_CTRL_RESTART_LIMIT_MASK   0x0000000fu

#define WREN_ENABLE                         0x04cu
#define WREN_ENABLE_PWC_SHIFT               0u
#define WREN_ENABLE_PWC_MASK                0x00000001u
#define WREN_ENABLE_L2_SHIFT                1u
#define WREN_ENABLE_L2_MASK                 0x00000002u

#define WREN_FABRIC_CTRL                    0x050u
#define WREN_FABRIC_CTRL_TIMEOUT_SHIFT      0u
#define WREN_FABRIC_CTRL_TIMEOUT_MASK       0x00ffffffu

/* Errors and injection */
#define WREN_RAS_STATUS                     0x080u
#define WREN_RAS_STATUS_VALID_SHIFT         0u
#define WREN_RAS_STATUS_VALID_MASK          0x00003fffu
#define WREN_RAS_STATUS_IRQ_SHIFT           16u
#define WREN_RAS_STATUS_IRQ_MASK            0x00010000u

#define WREN_RAS_IRQ_ENABLE                 0x084u
#define WREN_RAS_IRQ_ENABLE_SEVERITY_SHIFT  0u
#define WREN_RAS_IRQ_ENABLE_SEVERITY_MASK   0x0000000fu

#define WREN_RAS_INJECT                     0x088u
#define WREN_RAS_INJECT_RING_INV_SHIFT      0u
#define WREN_RAS_INJECT_RING_INV_MASK       0x00000001u
#define WREN_RAS_INJECT_RING_RSP_SHIFT      1u
#define WREN_RAS_INJECT_RING_RSP_MASK       0x00000002u
#define WREN_RAS_INJECT_RING_REQ_SHIFT      2u
#define WREN_RAS_INJECT_RING_REQ_MASK       0x00000004u
#define WREN_RAS_INJECT_PWC_SHIFT           3u
#define WREN_RAS_INJECT_PWC_MASK            0x00000008u
#define WREN_RAS_INJECT_L2_DOUBLE_SHIFT     4u
#define WREN_RAS_INJECT_L2_DOUBLE_MASK      0x00000010u
#define WREN_RAS_INJECT_L2_SINGLE_SHIFT     5u
#define WREN_RAS_INJECT_L2_SINGLE_MASK      0x00000020u
#define WREN_RAS_INJECT_L1D_SHIFT           6u
#define WREN_RAS_INJECT_L1D_MASK            0x00000040u
#define WREN_RAS_INJECT_L1I_SHIFT           7u
#define WREN_RAS_INJECT_L1I_MASK            0x00000080u

/* Severity codes */
#define WREN_SEV_CORRECTED                  0u
#define WREN_SEV_RECOVERED                  1u
#define WREN_SEV_UNCORRECTED                2u
#define WREN_SEV_FATAL                      3u

/* Error records, one status and one info word per source */
#define WREN_REC_BASE                       0x100u
#define WREN_REC_STRIDE                     0x8u
#define WREN_REC_STATUS                     0x0u
#define WREN_REC_STATUS_VALID_SHIFT         0u
#define WREN_REC_STATUS_VALID_MASK          0x00000001u
#define WREN_REC_STATUS_SEVERITY_SHIFT      1u
#define WREN_REC_STATUS_SEVERITY_MASK       0x00000006u
#define WREN_REC_STATUS_OVERFLOW_SHIFT      3u
#define WREN_REC_STATUS_OVERFLOW_MASK       0x00000008u
#define WREN_REC_STATUS_COUNT_SHIFT         16u
#define WREN_REC_STATUS_COUNT_MASK          0xffff0000u
#define WREN_REC_INFO                       0x4u

/* Error sources, in record order */
#define WREN_NUM_ERR_SOURCES                14u
#define WREN_ERR_L1I_PARITY                 0u
#define WREN_ERR_L1D_PARITY                 1u
#define WREN_ERR_PWC_PARITY                 2u
#define WREN_ERR_L2_SINGLE                  3u
#define WREN_ERR_L2_DOUBLE                  4u
#define WREN_ERR_AXI                        5u
#define WREN_ERR_RING_REQ                   6u
#define WREN_ERR_RING_RSP                   7u
#define WREN_ERR_RING_INV                   8u
#define WREN_ERR_INV_RETRY                  9u
#define WREN_ERR_SDN_FATAL                  10u
#define WREN_ERR_MISS_RETRY_I               11u
#define WREN_ERR_MISS_RETRY_D               12u
#define WREN_ERR_UNEXPECTED                 13u

/* Event counters, a low and a high word each */
#define WREN_CNT_BASE                       0x200u
#define WREN_CNT_STRIDE                     0x8u
#define WREN_CNT_LO                         0x0u
#define WREN_CNT_HI                         0x4u

#define WREN_NUM_COUNTERS                   17u
#define WREN_CNT_LOOKUP_I                   0u
#define WREN_CNT_LOOKUP_D0                  1u
#define WREN_CNT_LOOKUP_D1                  2u
#define WREN_CNT_MISS_I                     3u
#define WREN_CNT_MISS_D0                    4u
#define WREN_CNT_MISS_D1                    5u
#define WREN_CNT_L2_HIT                     6u
#define WREN_CNT_L2_MISS                    7u
#define WREN_CNT_WALK                       8u
#define WREN_CNT_WALK_CYCLES                9u
#define WREN_CNT_PWC_HIT_S                  10u
#define WREN_CNT_PWC_HIT_G                  11u
#define WREN_CNT_MERGE                      12u
#define WREN_CNT_AD_UPDATE                  13u
#define WREN_CNT_EXCL_FAIL                  14u
#define WREN_CNT_SHOOTDOWN                  15u
#define WREN_CNT_RETRANSMIT                 16u

#endif /* WREN_REGS_H */
