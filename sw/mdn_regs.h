/* Medan-FTL register map */

#ifndef MDN_REGS_H
#define MDN_REGS_H

/* Register offsets from the APB base of the block */
#define MDN_ID_OFFSET               0x000u
#define MDN_GEOMETRY_OFFSET         0x004u
#define MDN_GEOMETRY2_OFFSET        0x008u
#define MDN_CTRL_OFFSET             0x010u
#define MDN_STATUS_OFFSET           0x014u
#define MDN_COMMAND_OFFSET          0x018u
#define MDN_CAPACITY_OFFSET         0x020u
#define MDN_L2P_BASE_LO_OFFSET      0x028u
#define MDN_L2P_BASE_HI_OFFSET      0x02Cu
#define MDN_RECORD_BASE_LO_OFFSET   0x030u
#define MDN_RECORD_BASE_HI_OFFSET   0x034u
#define MDN_STAGING_BASE_LO_OFFSET  0x038u
#define MDN_STAGING_BASE_HI_OFFSET  0x03Cu
#define MDN_TABLE_BASE_LO_OFFSET    0x040u
#define MDN_TABLE_BASE_HI_OFFSET    0x044u
#define MDN_BUFFER_BASE_LO_OFFSET   0x048u
#define MDN_BUFFER_BASE_HI_OFFSET   0x04Cu
#define MDN_PARITY_HANDLE_OFFSET    0x050u
#define MDN_PAD_HANDLE_OFFSET       0x054u
#define MDN_SUMMARY_HANDLE_OFFSET   0x058u
#define MDN_GC_HANDLE_OFFSET        0x05Cu
#define MDN_GC_HANDLE_COUNT_OFFSET  0x060u
#define MDN_RECON_HANDLE_OFFSET     0x064u
#define MDN_PAD_IDLE_OFFSET         0x068u
#define MDN_READ_BURST_OFFSET       0x06Cu
#define MDN_FAIL_THRESHOLD_OFFSET   0x070u
#define MDN_GC_THRESHOLD_OFFSET     0x074u
#define MDN_WL_THRESHOLD_OFFSET     0x078u
#define MDN_GC_START_OFFSET         0x07Cu
#define MDN_FREE_COUNT_OFFSET       0x080u
#define MDN_INT_STATUS_OFFSET       0x084u
#define MDN_INT_ENABLE_OFFSET       0x088u
#define MDN_WL_RATIO_OFFSET         0x08Cu
#define MDN_ERR_LOG_HEAD_OFFSET     0x090u
#define MDN_ERR_LOG_INFO_OFFSET     0x094u
#define MDN_ERR_LOG_POP_OFFSET      0x098u
#define MDN_ERR_LOG_COUNT_OFFSET    0x09Cu
#define MDN_DIE_SELECT_OFFSET       0x0A0u
#define MDN_DIE_STATUS_OFFSET       0x0A4u
#define MDN_DIE_COMMAND_OFFSET      0x0A8u
#define MDN_REBUILD_STATUS_OFFSET   0x0B0u
#define MDN_REBUILD_CHECKPOINT_OFFSET 0x0B4u
#define MDN_REBUILD_PROGRESS_OFFSET 0x0B8u
#define MDN_HOST_COMMANDS_OFFSET    0x0C0u
#define MDN_MAP_LOOKUPS_OFFSET      0x0C4u
#define MDN_MAP_MISSES_OFFSET       0x0C8u
#define MDN_NAND_READS_OFFSET       0x0CCu
#define MDN_NAND_PROGRAMS_OFFSET    0x0D0u
#define MDN_NAND_ERASES_OFFSET      0x0D4u
#define MDN_STRIPES_CLOSED_OFFSET   0x0D8u
#define MDN_PAD_PAGES_OFFSET        0x0DCu

/* ID */
#define MDN_ID_VALUE                0x4D444E46u

/* GEOMETRY */
#define MDN_GEOMETRY_CHANNELS_MASK      0x000000FFu
#define MDN_GEOMETRY_CHANNELS_SHIFT     0u
#define MDN_GEOMETRY_WAYS_MASK          0x0000FF00u
#define MDN_GEOMETRY_WAYS_SHIFT         8u
#define MDN_GEOMETRY_GROUP_WIDTH_MASK   0x00FF0000u
#define MDN_GEOMETRY_GROUP_WIDTH_SHIFT  16u
#define MDN_GEOMETRY_LOG2_LINES_MASK    0xFF000000u
#define MDN_GEOMETRY_LOG2_LINES_SHIFT   24u

/* GEOMETRY2 */
#define MDN_GEOMETRY2_BLOCKS_MASK       0x0000FFFFu
#define MDN_GEOMETRY2_BLOCKS_SHIFT      0u
#define MDN_GEOMETRY2_PAGES_MASK        0xFFFF0000u
#define MDN_GEOMETRY2_PAGES_SHIFT       16u

/* CTRL */
#define MDN_CTRL_ENABLE                 0x00000001u
#define MDN_CTRL_QUIESCE                0x00000002u

/* STATUS */
#define MDN_STATUS_ENABLED              0x00000001u
#define MDN_STATUS_TABLE_READY          0x00000002u
#define MDN_STATUS_TABLE_BUSY           0x00000004u
#define MDN_STATUS_CLEAN_BUSY           0x00000008u
#define MDN_STATUS_IDLE                 0x00000010u
#define MDN_STATUS_PAD_READY            0x00000020u
#define MDN_STATUS_CREDIT_WAIT          0x00000040u
#define MDN_STATUS_SB_WAIT              0x00000080u
#define MDN_STATUS_CREDIT_HELD          0x00000100u
#define MDN_STATUS_SB_HELD              0x00000200u
#define MDN_STATUS_GC_NO_SPACE          0x00000400u

/* COMMAND */
#define MDN_COMMAND_TABLE_INIT          0x00000001u
#define MDN_COMMAND_TABLE_LOAD          0x00000002u
#define MDN_COMMAND_TABLE_SAVE          0x00000004u
#define MDN_COMMAND_MAP_CLEAN           0x00000008u

/* Field widths of the configuration registers */
#define MDN_BASE_HI_MASK                0x000000FFu
#define MDN_HANDLE_MASK                 0x000FFFFFu
#define MDN_PAD_IDLE_MASK               0x0000FFFFu
#define MDN_READ_BURST_MASK             0x000000FFu
#define MDN_FAIL_THRESHOLD_MASK         0x000000FFu
#define MDN_GC_THRESHOLD_MASK           0x00001FFFu
#define MDN_WL_THRESHOLD_MASK           0x00003FFFu
#define MDN_GC_START_MASK               0x00001FFFu
#define MDN_WL_RATIO_MASK               0x000000FFu
#define MDN_FREE_COUNT_MASK             0x00001FFFu

/* Reset values */
#define MDN_PAD_IDLE_RESET              1024u
#define MDN_READ_BURST_RESET            8u
#define MDN_FAIL_THRESHOLD_RESET        4u
#define MDN_GC_THRESHOLD_RESET          4u
#define MDN_WL_THRESHOLD_RESET          1000u
#define MDN_GC_START_RESET              8u
#define MDN_WL_RATIO_RESET              4u

/* INT_STATUS and INT_ENABLE */
#define MDN_INT_ERROR_LOGGED            0x00000001u
#define MDN_INT_DIE_FAILED              0x00000002u
#define MDN_INT_TABLE_DONE              0x00000004u
#define MDN_INT_CLEAN_DONE              0x00000008u
#define MDN_INT_LOG_OVERFLOW            0x00000010u
#define MDN_INT_REBUILD_DONE            0x00000020u
#define MDN_INT_SECOND_FAILURE          0x00000040u
#define MDN_INT_GC_NO_SPACE             0x00000080u
#define MDN_INT_ALL                     0x000000FFu

/* ERR_LOG_HEAD */
#define MDN_ERR_LOG_HEAD_VALID          0x80000000u
#define MDN_ERR_LOG_HEAD_SOURCE_MASK    0x00000F00u
#define MDN_ERR_LOG_HEAD_SOURCE_SHIFT   8u
#define MDN_ERR_LOG_HEAD_CODE_MASK      0x0000001Fu
#define MDN_ERR_LOG_HEAD_CODE_SHIFT     0u

/* ERR_LOG_COUNT */
#define MDN_ERR_LOG_COUNT_ENTRIES_MASK   0x000000FFu
#define MDN_ERR_LOG_COUNT_ENTRIES_SHIFT  0u
#define MDN_ERR_LOG_COUNT_OVERFLOW_MASK  0xFFFF0000u
#define MDN_ERR_LOG_COUNT_OVERFLOW_SHIFT 16u
#define MDN_ERR_LOG_DEPTH                16u

/* Error sources in ERR_LOG_HEAD */
#define MDN_ERR_SRC_FRONT               0u
#define MDN_ERR_SRC_MAPC                1u
#define MDN_ERR_SRC_ALLOC               2u
#define MDN_ERR_SRC_PARITY              3u
#define MDN_ERR_SRC_SCHED               4u
#define MDN_ERR_SRC_META                5u
#define MDN_ERR_SRC_GC                  6u
#define MDN_ERR_SRC_RECON               7u
#define MDN_ERR_SRC_REBUILD             8u

/* Error codes in ERR_LOG_HEAD */
#define MDN_ERR_HOST_RANGE              0u
#define MDN_ERR_HOST_COUNT              1u
#define MDN_ERR_HOST_TAG                2u
#define MDN_ERR_HOST_OP                 3u
#define MDN_ERR_AXI                     4u
#define MDN_ERR_PROG_FAIL               5u
#define MDN_ERR_ERASE_FAIL              6u
#define MDN_ERR_UNCORR                  7u
#define MDN_ERR_DIE_FAILED              8u
#define MDN_ERR_UNPROTECTED             9u
#define MDN_ERR_LOST                    10u
#define MDN_ERR_PARITY_FAIL             11u
#define MDN_ERR_SPURIOUS_CPL            12u
#define MDN_ERR_REWRITE_FULL            13u
#define MDN_ERR_GC_PINNED               14u
#define MDN_ERR_NOT_EMPTY               15u
#define MDN_ERR_HOST_NO_SPACE           16u

/* ERR_LOG_INFO of MDN_ERR_GC_PINNED: set for a handle index kept out for good */
#define MDN_ERR_INFO_GC_PINNED_KEPT     0x80000000u

/* DIE_STATUS */
#define MDN_DIE_STATUS_FAILED           0x00000001u
#define MDN_DIE_STATUS_EXCLUDED         0x00000002u
#define MDN_DIE_STATUS_FAIL_COUNT_MASK  0x0000FF00u
#define MDN_DIE_STATUS_FAIL_COUNT_SHIFT 8u

/* DIE_COMMAND */
#define MDN_DIE_COMMAND_DECLARE_FAILED  0x00000001u
#define MDN_DIE_COMMAND_CLEAR_EXCLUSION 0x00000002u

/* REBUILD_STATUS */
#define MDN_REBUILD_STATUS_BUSY             0x00000001u
#define MDN_REBUILD_STATUS_DIE_MASK         0x0000FF00u
#define MDN_REBUILD_STATUS_DIE_SHIFT        8u
#define MDN_REBUILD_STATUS_QUEUED_MASK      0x00070000u
#define MDN_REBUILD_STATUS_QUEUED_SHIFT     16u
#define MDN_REBUILD_STATUS_DONE_COUNT_MASK  0xFF000000u
#define MDN_REBUILD_STATUS_DONE_COUNT_SHIFT 24u

/* REBUILD_CHECKPOINT and REBUILD_PROGRESS */
#define MDN_REBUILD_SB_MASK                 0x00001FFFu

#endif /* MDN_REGS_H */
