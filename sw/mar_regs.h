/* Marostica-NoC node registers */

#ifndef MAR_REGS_H
#define MAR_REGS_H

/* Register offsets */
#define MAR_REG_ID                           0x000u
#define MAR_REG_NODE                         0x004u
#define MAR_REG_CTRL                         0x008u
#define MAR_REG_STATUS                       0x00Cu
#define MAR_REG_THRESH                       0x010u
#define MAR_REG_TILE_BASE_LO                 0x020u
#define MAR_REG_TILE_BASE_HI                 0x024u
#define MAR_REG_TILE_SHIFT                   0x028u
#define MAR_REG_ILV_BASE_LO                  0x030u
#define MAR_REG_ILV_BASE_HI                  0x034u
#define MAR_REG_ILV_SHIFT                    0x038u
#define MAR_REG_ILV_TILES                    0x03Cu
#define MAR_REG_QOS_CTRL                     0x040u
#define MAR_REG_RD_REGULATOR                 0x044u
#define MAR_REG_WR_REGULATOR                 0x048u
#define MAR_REG_ERR_STATUS                   0x050u
#define MAR_REG_ERR_ADDR_LO                  0x054u
#define MAR_REG_ERR_ADDR_HI                  0x058u
#define MAR_REG_ERR_INFO                     0x05Cu
#define MAR_REG_IRQ_ENABLE                   0x060u
#define MAR_REG_CNT_CTRL                     0x07Cu
#define MAR_REG_INJ_FLITS_REQ                0x080u
#define MAR_REG_INJ_FLITS_RSP                0x084u
#define MAR_REG_EJ_FLITS_REQ                 0x088u
#define MAR_REG_EJ_FLITS_RSP                 0x08Cu
#define MAR_REG_INJ_PKTS_REQ                 0x090u
#define MAR_REG_INJ_PKTS_RSP                 0x094u
#define MAR_REG_EJ_PKTS_REQ                  0x098u
#define MAR_REG_EJ_PKTS_RSP                  0x09Cu
#define MAR_REG_LINK_CNT_NORTH               0x0A0u
#define MAR_REG_LINK_CNT_EAST                0x0A4u
#define MAR_REG_LINK_CNT_SOUTH               0x0A8u
#define MAR_REG_LINK_CNT_WEST                0x0ACu
#define MAR_REG_LINK_STATUS                  0x0B0u
#define MAR_REG_LINK_CTRL                    0x0B4u
#define MAR_REG_LINK_INJECT                  0x0B8u

/* Mesh geometry */
#define MAR_MESH_X                           6u
#define MAR_MESH_Y                           6u

/* ID */
#define MAR_ID_RESET                         0x4D410100u

/* NODE */
#define MAR_NODE_X_SHIFT                     0u
#define MAR_NODE_X_MASK                      0x00000007u
#define MAR_NODE_Y_SHIFT                     8u
#define MAR_NODE_Y_MASK                      0x00000700u

/* CTRL */
#define MAR_CTRL_MODE_SHIFT                  0u
#define MAR_CTRL_MODE_MASK                   0x00000003u
#define MAR_CTRL_TILE_WIN_EN_SHIFT           4u
#define MAR_CTRL_TILE_WIN_EN_MASK            0x00000010u
#define MAR_CTRL_ILV_EN_SHIFT                5u
#define MAR_CTRL_ILV_EN_MASK                 0x00000020u
#define MAR_CTRL_RESET                       0x00000032u

/* Routing modes */
#define MAR_MODE_XY                          0u
#define MAR_MODE_ODD_EVEN                    1u
#define MAR_MODE_DUAL_PATH                   2u

/* STATUS */
#define MAR_STATUS_CHANGE_PENDING_SHIFT      0u
#define MAR_STATUS_CHANGE_PENDING_MASK       0x00000001u
#define MAR_STATUS_IDLE_SHIFT                1u
#define MAR_STATUS_IDLE_MASK                 0x00000002u
#define MAR_STATUS_ISOLATED_SHIFT            2u
#define MAR_STATUS_ISOLATED_MASK             0x00000004u

/* THRESH */
#define MAR_THRESH_SHIFT                     0u
#define MAR_THRESH_MASK                      0x0000001Fu
#define MAR_THRESH_MAX                       16u
#define MAR_THRESH_RESET                     0x0000000Cu

/* Tile window */
#define MAR_TILE_BASE_LO_MASK                0xFFFFFFFFu
#define MAR_TILE_BASE_LO_RESET               0x00000000u
#define MAR_TILE_BASE_HI_MASK                0x000000FFu
#define MAR_TILE_BASE_HI_RESET               0x00000000u
#define MAR_TILE_SHIFT_MASK                  0x0000003Fu
#define MAR_TILE_SHIFT_MIN                   12u
#define MAR_TILE_SHIFT_MAX                   33u
#define MAR_TILE_SHIFT_RESET                 0x0000001Cu

/* Interleaved window */
#define MAR_ILV_BASE_LO_MASK                 0xFFFFFFFFu
#define MAR_ILV_BASE_LO_RESET                0x00000000u
#define MAR_ILV_BASE_HI_MASK                 0x000000FFu
#define MAR_ILV_BASE_HI_RESET                0x00000080u
#define MAR_ILV_SHIFT_MASK                   0x0000003Fu
#define MAR_ILV_SHIFT_MIN                    14u
#define MAR_ILV_SHIFT_MAX                    39u
#define MAR_ILV_SHIFT_RESET                  0x00000020u

/* ILV_TILES */
#define MAR_ILV_TILES_TILE0_SHIFT            0u
#define MAR_ILV_TILES_TILE0_MASK             0x0000003Fu
#define MAR_ILV_TILES_TILE1_SHIFT            8u
#define MAR_ILV_TILES_TILE1_MASK             0x00003F00u
#define MAR_ILV_TILES_TILE2_SHIFT            16u
#define MAR_ILV_TILES_TILE2_MASK             0x003F0000u
#define MAR_ILV_TILES_TILE3_SHIFT            24u
#define MAR_ILV_TILES_TILE3_MASK             0x3F000000u
#define MAR_ILV_TILES_COUNT_SHIFT            30u
#define MAR_ILV_TILES_COUNT_MASK             0xC0000000u
#define MAR_ILV_TILES_RESET                  0xA31E0500u

/* Interleave tile counts */
#define MAR_ILV_COUNT_ONE                    0u
#define MAR_ILV_COUNT_TWO                    1u
#define MAR_ILV_COUNT_FOUR                   2u

/* QOS_CTRL */
#define MAR_QOS_CTRL_LEVEL_SHIFT             0u
#define MAR_QOS_CTRL_LEVEL_MASK              0x0000000Fu
#define MAR_QOS_CTRL_RESET                   0x00000008u

/* RD_REGULATOR and WR_REGULATOR */
#define MAR_REGULATOR_EN_SHIFT               0u
#define MAR_REGULATOR_EN_MASK                0x00000001u
#define MAR_REGULATOR_RATE_SHIFT             8u
#define MAR_REGULATOR_RATE_MASK              0x0000FF00u
#define MAR_REGULATOR_DEPTH_SHIFT            16u
#define MAR_REGULATOR_DEPTH_MASK             0x0FFF0000u
#define MAR_REGULATOR_RESET                  0x00404000u

/* ERR_STATUS */
#define MAR_ERR_STATUS_VALID_SHIFT           0u
#define MAR_ERR_STATUS_VALID_MASK            0x00000001u
#define MAR_ERR_STATUS_RESP_SHIFT            1u
#define MAR_ERR_STATUS_RESP_MASK             0x00000006u
#define MAR_ERR_STATUS_WRITE_SHIFT           3u
#define MAR_ERR_STATUS_WRITE_MASK            0x00000008u
#define MAR_ERR_STATUS_TYPE_SHIFT            4u
#define MAR_ERR_STATUS_TYPE_MASK             0x00000030u
#define MAR_ERR_STATUS_LINK_FAIL_SHIFT       6u
#define MAR_ERR_STATUS_LINK_FAIL_MASK        0x00000040u
#define MAR_ERR_STATUS_COUNT_SHIFT           16u
#define MAR_ERR_STATUS_COUNT_MASK            0xFFFF0000u
#define MAR_ERR_STATUS_RESET                 0x00000000u

/* Error types in ERR_STATUS.TYPE */
#define MAR_ERR_TYPE_AXI                     0u
#define MAR_ERR_TYPE_FWD_WORD                1u
#define MAR_ERR_TYPE_LINK_FAIL               2u
#define MAR_ERR_TYPE_REV_WORD                3u

/* AXI responses in ERR_STATUS.RESP */
#define MAR_RESP_SLVERR                      2u
#define MAR_RESP_DECERR                      3u

/* Error address and info */
#define MAR_ERR_ADDR_LO_MASK                 0xFFFFFFFFu
#define MAR_ERR_ADDR_HI_MASK                 0x000000FFu
#define MAR_ERR_INFO_AXI_ID_SHIFT            0u
#define MAR_ERR_INFO_AXI_ID_MASK             0x000000FFu
#define MAR_ERR_INFO_TILE_SHIFT              8u
#define MAR_ERR_INFO_TILE_MASK               0x00003F00u
#define MAR_ERR_INFO_DIR_SHIFT               16u
#define MAR_ERR_INFO_DIR_MASK                0x00030000u
#define MAR_ERR_ADDR_LO_RESET                0x00000000u
#define MAR_ERR_ADDR_HI_RESET                0x00000000u
#define MAR_ERR_INFO_RESET                   0x00000000u

/* IRQ_ENABLE */
#define MAR_IRQ_ENABLE_ERR_SHIFT             0u
#define MAR_IRQ_ENABLE_ERR_MASK              0x00000001u
#define MAR_IRQ_ENABLE_LINK_SHIFT            1u
#define MAR_IRQ_ENABLE_LINK_MASK             0x00000002u
#define MAR_IRQ_ENABLE_RESET                 0x00000000u

/* CNT_CTRL */
#define MAR_CNT_CTRL_CLEAR_SHIFT             0u
#define MAR_CNT_CTRL_CLEAR_MASK              0x00000001u

/* Flit and packet counters */
#define MAR_COUNTERS                         8u
#define MAR_COUNTER_RESET                    0x00000000u

/* Mesh link directions in ERR_INFO.DIR, LINK_STATUS and LINK_INJECT.DIR */
#define MAR_DIR_NORTH                        0u
#define MAR_DIR_EAST                         1u
#define MAR_DIR_SOUTH                        2u
#define MAR_DIR_WEST                         3u

/* LINK_CNT_NORTH to LINK_CNT_WEST */
#define MAR_LINK_CNT_CORRECTED_SHIFT         0u
#define MAR_LINK_CNT_CORRECTED_MASK          0x0000FFFFu
#define MAR_LINK_CNT_REQUESTS_SHIFT          16u
#define MAR_LINK_CNT_REQUESTS_MASK           0xFFFF0000u
#define MAR_LINK_CNT_MAX                     0xFFFFu
#define MAR_LINK_CNT_RESET                   0x00000000u

/* LINK_STATUS, bit n for direction n */
#define MAR_LINK_STATUS_FAILED_SHIFT         0u
#define MAR_LINK_STATUS_FAILED_MASK          0x0000000Fu

/* LINK_CTRL */
#define MAR_LINK_CTRL_FAIL_THRESH_SHIFT      0u
#define MAR_LINK_CTRL_FAIL_THRESH_MASK       0x0000000Fu
#define MAR_LINK_CTRL_FAIL_THRESH_MIN        1u
#define MAR_LINK_CTRL_FAIL_THRESH_MAX        15u
#define MAR_LINK_CTRL_RESET                  0x00000008u

/* LINK_INJECT */
#define MAR_LINK_INJECT_ARM_SHIFT            0u
#define MAR_LINK_INJECT_ARM_MASK             0x00000001u
#define MAR_LINK_INJECT_EN_A_SHIFT           1u
#define MAR_LINK_INJECT_EN_A_MASK            0x00000002u
#define MAR_LINK_INJECT_EN_B_SHIFT           2u
#define MAR_LINK_INJECT_EN_B_MASK            0x00000004u
#define MAR_LINK_INJECT_DIR_SHIFT            4u
#define MAR_LINK_INJECT_DIR_MASK             0x00000030u
#define MAR_LINK_INJECT_BIT_A_SHIFT          8u
#define MAR_LINK_INJECT_BIT_A_MASK           0x0001FF00u
#define MAR_LINK_INJECT_BIT_B_SHIFT          20u
#define MAR_LINK_INJECT_BIT_B_MASK           0x1FF00000u
#define MAR_LINK_INJECT_RESET                0x00000000u

/* Forward word of a mesh link */
#define MAR_LINK_FWD_BITS                    314u
#define MAR_LINK_FWD_VALID_BIT               288u
#define MAR_LINK_FWD_VC_LSB                  289u
#define MAR_LINK_FWD_HEAD_BIT                291u
#define MAR_LINK_FWD_TAIL_BIT                292u
#define MAR_LINK_FWD_SEQ_LSB                 293u
#define MAR_LINK_FWD_CCHK_LSB                297u
#define MAR_LINK_FWD_DCHK_LSB                304u

#endif
