/* =============================================================================
 * fj_cpr_regs.h : Fornjot-CPR register map for software
 * =============================================================================
 */

#ifndef FJ_CPR_REGS_H
#define FJ_CPR_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets (bytes from the APB base)
 * -----------------------------------------------------------------------------
 */
#define FJ_CPR_REG_ID               0x000u
#define FJ_CPR_REG_BUILD            0x004u
#define FJ_CPR_REG_CTRL             0x008u
#define FJ_CPR_REG_CMD              0x00Cu
#define FJ_CPR_REG_STATUS           0x010u
#define FJ_CPR_REG_PROG_ERR         0x014u
#define FJ_CPR_REG_GIN              0x018u
#define FJ_CPR_REG_GEN              0x01Cu
#define FJ_CPR_REG_IRQ_STATUS       0x020u
#define FJ_CPR_REG_IRQ_ENABLE       0x024u
#define FJ_CPR_REG_UNDO_PERIOD      0x028u
#define FJ_CPR_REG_REDO_RATIO       0x02Cu
#define FJ_CPR_REG_QUIESCE_TIMEOUT  0x030u
#define FJ_CPR_REG_SCRUB_PERIOD     0x034u
#define FJ_CPR_REG_CONSOL_RATIO     0x03Cu
#define FJ_CPR_REG_POLICY0          0x040u
#define FJ_CPR_REG_ERR_MASK         0x050u
#define FJ_CPR_REG_ERRLOG_STATUS    0x060u
#define FJ_CPR_REG_ERRLOG_INDEX     0x064u
#define FJ_CPR_REG_ERRLOG_DATA0     0x068u
#define FJ_CPR_REG_ERRLOG_CLEAR     0x078u
#define FJ_CPR_REG_REGION0          0x080u
#define FJ_CPR_REG_RING_BASE_LO     0x0C0u
#define FJ_CPR_REG_RING_BASE_HI     0x0C4u
#define FJ_CPR_REG_RING_PAGES       0x0C8u
#define FJ_CPR_REG_META_BASE_LO     0x0D0u
#define FJ_CPR_REG_META_BASE_HI     0x0D4u
#define FJ_CPR_REG_META_SLOT_PAGES  0x0D8u
#define FJ_CPR_REG_META_INT_NODES   0x0DCu
#define FJ_CPR_REG_MRAM_BASE_IMAGE  0x0E0u
#define FJ_CPR_REG_MRAM_ARENA_BASE  0x0E4u
#define FJ_CPR_REG_MRAM_ARENA_PAGES 0x0E8u
#define FJ_CPR_REG_MRAM_RING_BASE   0x0ECu
#define FJ_CPR_REG_MRAM_RING_PAGES  0x0F0u
#define FJ_CPR_REG_MRAM_POOL_BASE   0x0F4u
#define FJ_CPR_REG_MRAM_POOL_LINES  0x0F8u
#define FJ_CPR_REG_MRAM_TAG_BASE    0x0FCu
#define FJ_CPR_REG_CNT0             0x100u
#define FJ_CPR_REG_REDO_STATUS      0x140u
#define FJ_CPR_REG_SB_SEQ_LO        0x144u
#define FJ_CPR_REG_SB_SEQ_HI        0x148u
#define FJ_CPR_REG_REDO_GEN         0x14Cu
#define FJ_CPR_REG_FREE_PLACES      0x150u
#define FJ_CPR_REG_RESTORE_STATUS   0x160u
#define FJ_CPR_REG_RESTORE_SEQ_LO   0x164u
#define FJ_CPR_REG_RESTORE_SEQ_HI   0x168u

#define FJ_CPR_REGION_STRIDE        16u
#define FJ_CPR_NUM_COUNTERS         16u

#define FJ_CPR_REG_POLICY(c)        (FJ_CPR_REG_POLICY0 + 4u * (c))
#define FJ_CPR_REG_ERRLOG_DATA(k)   (FJ_CPR_REG_ERRLOG_DATA0 + 4u * (k))
#define FJ_CPR_REG_REGION_BASE_LO(r) (FJ_CPR_REG_REGION0 + FJ_CPR_REGION_STRIDE * (r))
#define FJ_CPR_REG_REGION_BASE_HI(r) (FJ_CPR_REG_REGION_BASE_LO(r) + 0x4u)
#define FJ_CPR_REG_REGION_PAGES(r)  (FJ_CPR_REG_REGION_BASE_LO(r) + 0x8u)
#define FJ_CPR_REG_CNT(n)           (FJ_CPR_REG_CNT0 + 4u * (n))

/* -----------------------------------------------------------------------------
 * Constant registers
 * -----------------------------------------------------------------------------
 */
#define FJ_CPR_ID_VALUE             0x464A4350u
#define FJ_CPR_VERSION              1u

#define FJ_CPR_BUILD_REDO_EN_POS    0u
#define FJ_CPR_BUILD_CONS_EN_POS    1u
#define FJ_CPR_BUILD_VERSION_POS    8u
#define FJ_CPR_BUILD_VERSION_MSK    (0xFFu << FJ_CPR_BUILD_VERSION_POS)
#define FJ_CPR_BUILD_REGIONS_POS    16u
#define FJ_CPR_BUILD_REGIONS_MSK    (0xFu << FJ_CPR_BUILD_REGIONS_POS)
#define FJ_CPR_BUILD_RETAINED_POS   24u
#define FJ_CPR_BUILD_RETAINED_MSK   (0xFu << FJ_CPR_BUILD_RETAINED_POS)

/* -----------------------------------------------------------------------------
 * CTRL and CMD
 * -----------------------------------------------------------------------------
 */
#define FJ_CPR_CTRL_ENABLE_POS      0u
#define FJ_CPR_CTRL_ENABLE_MSK      (1u << FJ_CPR_CTRL_ENABLE_POS)

#define FJ_CPR_CMD_CHECKPOINT_POS   0u
#define FJ_CPR_CMD_ROLLBACK_POS     1u
#define FJ_CPR_CMD_RESTORE_POS      2u
#define FJ_CPR_CMD_UNFREEZE_POS     3u
#define FJ_CPR_CMD_DEPTH_POS        8u
#define FJ_CPR_CMD_DEPTH_MSK        (0xFu << FJ_CPR_CMD_DEPTH_POS)
#define FJ_CPR_CMD_POSITION_POS     12u
#define FJ_CPR_CMD_POSITION_MSK     (0xFu << FJ_CPR_CMD_POSITION_POS)

/* -----------------------------------------------------------------------------
 * CONSOL_RATIO, seconds per minute and minutes per hour, 1 to 255
 * -----------------------------------------------------------------------------
 */
#define FJ_CPR_CR_MINUTE_POS        0u
#define FJ_CPR_CR_MINUTE_MSK        (0xFFu << FJ_CPR_CR_MINUTE_POS)
#define FJ_CPR_CR_HOUR_POS          8u
#define FJ_CPR_CR_HOUR_MSK          (0xFFu << FJ_CPR_CR_HOUR_POS)

/* -----------------------------------------------------------------------------
 * STATUS
 * -----------------------------------------------------------------------------
 */
#define FJ_CPR_ST_ENABLED_POS       0u
#define FJ_CPR_ST_STARTING_POS      1u
#define FJ_CPR_ST_QUIESCING_POS     2u
#define FJ_CPR_ST_ROLLBACK_POS      3u
#define FJ_CPR_ST_FROZEN_POS        4u
#define FJ_CPR_ST_TRACKING_LOST_POS 5u
#define FJ_CPR_ST_ABORTED_POS       6u
#define FJ_CPR_ST_RESTORE_POS       7u
#define FJ_CPR_ST_RETAINED_POS      8u
#define FJ_CPR_ST_RETAINED_MSK      (0xFu << FJ_CPR_ST_RETAINED_POS)
#define FJ_CPR_ST_STAMP_POS         16u
#define FJ_CPR_ST_STAMP_MSK         (0x7Fu << FJ_CPR_ST_STAMP_POS)

/* -----------------------------------------------------------------------------
 * Interrupt bits (IRQ_STATUS, IRQ_ENABLE)
 * -----------------------------------------------------------------------------
 */
#define FJ_CPR_IRQ_ROLLBACK_DONE    0u
#define FJ_CPR_IRQ_ROLLBACK_FAILED  1u
#define FJ_CPR_IRQ_INTERVAL_ABORTED 2u
#define FJ_CPR_IRQ_CKPT_DROPPED     3u
#define FJ_CPR_IRQ_QUIESCE_TIMEOUT  4u
#define FJ_CPR_IRQ_ERR_EVENT        5u
#define FJ_CPR_IRQ_PROG_ERR         6u
#define FJ_CPR_IRQ_ECC_UNCORR       7u
#define FJ_CPR_IRQ_GUARD            8u
#define FJ_CPR_IRQ_TRACKING_LOST    9u
#define FJ_CPR_IRQ_FROZEN           10u
#define FJ_CPR_IRQ_START_DONE       11u
#define FJ_CPR_IRQ_REDO_COMMIT      12u
#define FJ_CPR_IRQ_REDO_ABORT       13u
#define FJ_CPR_IRQ_RESTORE_DONE     14u
#define FJ_CPR_IRQ_RESTORE_FAILED   15u
#define FJ_CPR_IRQ_LOG_OVERFLOW     16u
#define FJ_CPR_IRQ_POINT_LOST       17u
#define FJ_CPR_IRQ_W                18u

/* -----------------------------------------------------------------------------
 * POLICYc, error classes and actions
 * -----------------------------------------------------------------------------
 */
#define FJ_CPR_POLICY_ACTION_POS    0u
#define FJ_CPR_POLICY_ACTION_MSK    (0x7u << FJ_CPR_POLICY_ACTION_POS)
#define FJ_CPR_POLICY_DEPTH_POS     8u
#define FJ_CPR_POLICY_DEPTH_MSK     (0xFu << FJ_CPR_POLICY_DEPTH_POS)

#define FJ_CPR_ACT_LOG              0u
#define FJ_CPR_ACT_IRQ              1u
#define FJ_CPR_ACT_UNDO             2u
#define FJ_CPR_ACT_REDO             3u
#define FJ_CPR_ACT_FREEZE           4u

#define FJ_CPR_CLASS_LOCKSTEP       0u
#define FJ_CPR_CLASS_ECC            1u
#define FJ_CPR_CLASS_WATCHDOG       2u
#define FJ_CPR_CLASS_POWER          3u

/* -----------------------------------------------------------------------------
 * Error log
 * -----------------------------------------------------------------------------
 */
#define FJ_CPR_ERRLOG_COUNT_POS     0u
#define FJ_CPR_ERRLOG_COUNT_MSK     (0x7Fu << FJ_CPR_ERRLOG_COUNT_POS)
#define FJ_CPR_ERRLOG_NEXT_POS      8u
#define FJ_CPR_ERRLOG_NEXT_MSK      (0x3Fu << FJ_CPR_ERRLOG_NEXT_POS)
#define FJ_CPR_ERRLOG_OVERFLOW_POS  16u
#define FJ_CPR_ERRLOG_DEPTH         64u

#define FJ_CPR_LOG0_CODE_POS        0u
#define FJ_CPR_LOG0_CODE_MSK        (0xFFu << FJ_CPR_LOG0_CODE_POS)
#define FJ_CPR_LOG0_SOURCE_POS      8u
#define FJ_CPR_LOG0_SOURCE_MSK      (0xFu << FJ_CPR_LOG0_SOURCE_POS)
#define FJ_CPR_LOG0_CLASS_POS       12u
#define FJ_CPR_LOG0_CLASS_MSK       (0x3u << FJ_CPR_LOG0_CLASS_POS)
#define FJ_CPR_LOG0_DETAIL_POS      16u
#define FJ_CPR_LOG0_DETAIL_MSK      (0xFFFFu << FJ_CPR_LOG0_DETAIL_POS)
#define FJ_CPR_LOG3_ADDR_HI_MSK     0xFu
#define FJ_CPR_LOG3_SERIAL_POS      16u
#define FJ_CPR_LOG3_SERIAL_MSK      (0xFFFFu << FJ_CPR_LOG3_SERIAL_POS)

/* -----------------------------------------------------------------------------
 * Counters (CNTn)
 * -----------------------------------------------------------------------------
 */
#define FJ_CPR_CNT_WRITES           0u
#define FJ_CPR_CNT_FAST             1u
#define FJ_CPR_CNT_RECORDS          2u
#define FJ_CPR_CNT_TRIE_HITS        3u
#define FJ_CPR_CNT_HINTS            4u
#define FJ_CPR_CNT_ROLLBACKS        5u
#define FJ_CPR_CNT_RESTORED         6u
#define FJ_CPR_CNT_ECC_CORR         7u
#define FJ_CPR_CNT_ECC_UNCORR       8u
#define FJ_CPR_CNT_DROPPED          9u
#define FJ_CPR_CNT_ERR_EVENTS       10u
#define FJ_CPR_CNT_FORWARDED        11u
#define FJ_CPR_CNT_COPIED           12u
#define FJ_CPR_CNT_COMMITS          13u
#define FJ_CPR_CNT_REDO_ABORTS      14u
#define FJ_CPR_CNT_RING_BAD         15u

/* -----------------------------------------------------------------------------
 * REDO_STATUS
 * -----------------------------------------------------------------------------
 */
#define FJ_CPR_RST_CHAIN_POS        0u
#define FJ_CPR_RST_CHAIN_MSK        (0x7u << FJ_CPR_RST_CHAIN_POS)
#define FJ_CPR_RST_BASE_VALID_POS   3u
#define FJ_CPR_RST_BASE_AREA_POS    4u
#define FJ_CPR_RST_APPLY_MARK_POS   5u
#define FJ_CPR_RST_WINDOW_POS       6u
#define FJ_CPR_RST_COPYING_POS      7u
#define FJ_CPR_RST_COMMITTING_POS   8u
#define FJ_CPR_RST_APPLYING_POS     9u
#define FJ_CPR_RST_FOLDING_POS      10u
#define FJ_CPR_RST_CAPTURE_POS      11u
#define FJ_CPR_RST_SB_SLOT_POS      12u

/* -----------------------------------------------------------------------------
 * RESTORE_STATUS
 * -----------------------------------------------------------------------------
 */
#define FJ_CPR_RS_STATE_POS         0u
#define FJ_CPR_RS_STATE_MSK         (0x3u << FJ_CPR_RS_STATE_POS)
#define FJ_CPR_RS_SLOT_POS          2u
#define FJ_CPR_RS_PREFIX_POS        3u
#define FJ_CPR_RS_PREFIX_MSK        (0x7u << FJ_CPR_RS_PREFIX_POS)
#define FJ_CPR_RS_CHAIN_POS         6u
#define FJ_CPR_RS_CHAIN_MSK         (0x7u << FJ_CPR_RS_CHAIN_POS)
#define FJ_CPR_RS_VALID_POS         9u
#define FJ_CPR_RS_VALID_MSK         (0x7u << FJ_CPR_RS_VALID_POS)
#define FJ_CPR_RS_OTHER_POS         12u
#define FJ_CPR_RS_OTHER_LEN_POS     13u
#define FJ_CPR_RS_OTHER_LEN_MSK     (0x7u << FJ_CPR_RS_OTHER_LEN_POS)
#define FJ_CPR_RS_DETAIL_POS        16u
#define FJ_CPR_RS_DETAIL_MSK        (0x7u << FJ_CPR_RS_DETAIL_POS)
#define FJ_CPR_RS_POSITION_POS      20u
#define FJ_CPR_RS_POSITION_MSK      (0xFu << FJ_CPR_RS_POSITION_POS)

#define FJ_CPR_RSTATE_NONE          0u
#define FJ_CPR_RSTATE_RUNNING       1u
#define FJ_CPR_RSTATE_DONE          2u
#define FJ_CPR_RSTATE_FAILED        3u

/* -----------------------------------------------------------------------------
 * Programming error codes (PROG_ERR)
 * -----------------------------------------------------------------------------
 */
#define FJ_CPR_PERR_NONE            0u
#define FJ_CPR_PERR_OVERLAP         1u
#define FJ_CPR_PERR_UNALIGNED       2u
#define FJ_CPR_PERR_META_TOO_SMALL  3u
#define FJ_CPR_PERR_RING_TOO_SMALL  4u
#define FJ_CPR_PERR_PERIOD_RANGE    5u
#define FJ_CPR_PERR_RATIO_RANGE     6u
#define FJ_CPR_PERR_DEPTH_RANGE     7u
#define FJ_CPR_PERR_START_QUIESCING 8u
#define FJ_CPR_PERR_CHANGE_ENABLED  9u
#define FJ_CPR_PERR_MRAM_TOO_SMALL  10u
#define FJ_CPR_PERR_NO_REGION       11u
#define FJ_CPR_PERR_BUSY            12u
#define FJ_CPR_PERR_NOT_ENABLED     13u
#define FJ_CPR_PERR_NOT_BUILT       14u
#define FJ_CPR_PERR_MRAM_LAYOUT     15u

/* -----------------------------------------------------------------------------
 * Error log event codes
 * -----------------------------------------------------------------------------
 */
#define FJ_CPR_EV_NONE              0x00u
#define FJ_CPR_EV_ERR_INTAKE        0x01u
#define FJ_CPR_EV_UNDO_AXI_ERR      0x02u
#define FJ_CPR_EV_RING_OVERFLOW     0x03u
#define FJ_CPR_EV_CKPT_DROPPED      0x04u
#define FJ_CPR_EV_QUIESCE_TIMEOUT   0x05u
#define FJ_CPR_EV_RECORD_BAD        0x06u
#define FJ_CPR_EV_ROLLBACK_DONE     0x07u
#define FJ_CPR_EV_ROLLBACK_REFUSED  0x08u
#define FJ_CPR_EV_ROLLBACK_ESCALATE 0x09u
#define FJ_CPR_EV_GUARD_BLOCK       0x0Au
#define FJ_CPR_EV_ECC_UNCORR        0x0Bu
#define FJ_CPR_EV_TRIE_LOST         0x0Cu
#define FJ_CPR_EV_FREEZE            0x0Du
#define FJ_CPR_EV_PROG_ERR          0x0Eu
#define FJ_CPR_EV_ROLLBACK_ABANDON  0x0Fu
#define FJ_CPR_EV_REDO_ABORT        0x10u
#define FJ_CPR_EV_REDO_COMMIT       0x11u
#define FJ_CPR_EV_RESTORE_DONE      0x12u
#define FJ_CPR_EV_RESTORE_FAILED    0x13u
#define FJ_CPR_EV_RING_LINE_BAD     0x14u
#define FJ_CPR_EV_POINT_LOST        0x15u
#define FJ_CPR_EV_BASE_APPLIED      0x16u
#define FJ_CPR_EV_RESTORE_OTHER     0x17u

/* Detail values of EV_REDO_ABORT */
#define FJ_CPR_RABORT_MRAM          1u
#define FJ_CPR_RABORT_EXHAUST       2u
#define FJ_CPR_RABORT_CHECK         3u
#define FJ_CPR_RABORT_OVERRUN       4u
#define FJ_CPR_RABORT_ROLLBACK      5u
#define FJ_CPR_RABORT_LOST          6u
#define FJ_CPR_RABORT_SB_ERR        7u

/* Detail bits of EV_RECORD_BAD */
#define FJ_CPR_RBAD_CRC             0u
#define FJ_CPR_RBAD_SEQ             1u
#define FJ_CPR_RBAD_INTERVAL        2u
#define FJ_CPR_RBAD_ADDR            3u
#define FJ_CPR_RBAD_AXI             4u

/* Detail values of EV_ROLLBACK_REFUSED */
#define FJ_CPR_REFUSE_DEPTH         1u
#define FJ_CPR_REFUSE_BAD_RECORD    2u
#define FJ_CPR_REFUSE_NOT_BUILT     4u

#endif /* FJ_CPR_REGS_H */
