/* ============================================================================
 * dacl_regs.h : Driffield-ACL register, command and completion layout
 * ============================================================================
 */

#ifndef DACL_REGS_H
#define DACL_REGS_H

/* ============================================================================
 * Register offsets (bytes)
 * ============================================================================
 */

#define DACL_REG_ID                     0x000u
#define DACL_REG_CONFIG                 0x004u
#define DACL_REG_VERSION                0x008u
#define DACL_REG_STATUS                 0x010u
#define DACL_REG_EPOCH                  0x014u
#define DACL_REG_QUEUE_LEVEL            0x018u
#define DACL_REG_HDR_SEQ                0x01Cu
#define DACL_REG_IRQ_STATUS             0x020u
#define DACL_REG_IRQ_MASK               0x024u
#define DACL_REG_IRQ_CLEAR              0x028u
#define DACL_REG_ERR_CORR_LOG           0x030u
#define DACL_REG_ERR_UNCORR_LOG         0x034u
#define DACL_REG_ERR_COUNTS             0x038u
#define DACL_REG_ERR_INJECT             0x040u
#define DACL_REG_STAT_TRUNC             0x050u
#define DACL_REG_STAT_NONIP             0x054u
#define DACL_REG_SCRUB_CONTROL          0x060u
#define DACL_REG_SCRUB_GUARD            0x064u
#define DACL_REG_SCRUB_PASSES           0x068u
#define DACL_REG_SCRUB_ERRORS           0x06Cu
#define DACL_REG_CMD_PUSH               0x080u
#define DACL_REG_CPL_POP                0x084u
#define DACL_REG_STAGING                0x100u
#define DACL_REG_COMPLETION             0x180u

#define DACL_STAGING_WORDS              32u
#define DACL_COMPLETION_WORDS           8u

/* ============================================================================
 * Register values and fields
 * ============================================================================
 */

#define DACL_ID_VALUE                   0x4441434Cu
#define DACL_STATUS_RESET               0x00000001u

/* CONFIG */
#define DACL_CONFIG_NUM_TILES_SHIFT     0u
#define DACL_CONFIG_NUM_TILES_MASK      0x000000FFu
#define DACL_CONFIG_TCAM_ENTRIES_SHIFT  8u
#define DACL_CONFIG_TCAM_ENTRIES_MASK   0x0000FF00u
#define DACL_CONFIG_LATENCY_SHIFT       16u
#define DACL_CONFIG_LATENCY_MASK        0x00FF0000u

/* VERSION */
#define DACL_VERSION_VALUE              0x00010000u
#define DACL_VERSION_MINOR_SHIFT        0u
#define DACL_VERSION_MINOR_MASK         0x0000FFFFu
#define DACL_VERSION_MAJOR_SHIFT        16u
#define DACL_VERSION_MAJOR_MASK         0xFFFF0000u

/* STATUS */
#define DACL_STATUS_INIT_BUSY_SHIFT     0u
#define DACL_STATUS_INIT_BUSY_MASK      0x00000001u
#define DACL_STATUS_ENGINE_BUSY_SHIFT   1u
#define DACL_STATUS_ENGINE_BUSY_MASK    0x00000002u
#define DACL_STATUS_EPOCH_BUSY_SHIFT    2u
#define DACL_STATUS_EPOCH_BUSY_MASK     0x00000004u
#define DACL_STATUS_OVERFLOW_SHIFT      3u
#define DACL_STATUS_OVERFLOW_MASK       0x00000008u

/* EPOCH */
#define DACL_EPOCH_ACTIVE_SHIFT         0u
#define DACL_EPOCH_ACTIVE_MASK          0x000000FFu

/* QUEUE_LEVEL */
#define DACL_QUEUE_LEVEL_CMD_SHIFT      0u
#define DACL_QUEUE_LEVEL_CMD_MASK       0x0000007Fu
#define DACL_QUEUE_LEVEL_CPL_SHIFT      16u
#define DACL_QUEUE_LEVEL_CPL_MASK       0x007F0000u

/* IRQ_MASK */
#define DACL_IRQ_MASK_ENABLE_SHIFT      0u
#define DACL_IRQ_MASK_ENABLE_MASK       0x0000001Fu

/* ERR_CORR_LOG and ERR_UNCORR_LOG */
#define DACL_ERR_LOG_ADDRESS_SHIFT      0u
#define DACL_ERR_LOG_ADDRESS_MASK       0x0000FFFFu
#define DACL_ERR_LOG_TABLE_SHIFT        16u
#define DACL_ERR_LOG_TABLE_MASK         0x000F0000u
#define DACL_ERR_LOG_VALID_SHIFT        31u
#define DACL_ERR_LOG_VALID_MASK         0x80000000u

/* ERR_COUNTS */
#define DACL_ERR_COUNTS_CORR_SHIFT      0u
#define DACL_ERR_COUNTS_CORR_MASK       0x0000FFFFu
#define DACL_ERR_COUNTS_UNCORR_SHIFT    16u
#define DACL_ERR_COUNTS_UNCORR_MASK     0xFFFF0000u

/* ERR_INJECT */
#define DACL_ERR_INJECT_ARMED_SHIFT     0u
#define DACL_ERR_INJECT_ARMED_MASK      0x00000001u
#define DACL_ERR_INJECT_DATA_SHIFT      1u
#define DACL_ERR_INJECT_DATA_MASK       0x00000002u
#define DACL_ERR_INJECT_BOTH_COPIES_SHIFT 2u
#define DACL_ERR_INJECT_BOTH_COPIES_MASK  0x00000004u
#define DACL_ERR_INJECT_TABLE_SHIFT     4u
#define DACL_ERR_INJECT_TABLE_MASK      0x000000F0u
#define DACL_ERR_INJECT_TILE_SHIFT      8u
#define DACL_ERR_INJECT_TILE_MASK       0x00000F00u
#define DACL_ERR_INJECT_FLIP_SHIFT      16u
#define DACL_ERR_INJECT_FLIP_MASK       0x00FF0000u

/* SCRUB_CONTROL */
#define DACL_SCRUB_CONTROL_ENABLE_SHIFT   0u
#define DACL_SCRUB_CONTROL_ENABLE_MASK    0x00000001u
#define DACL_SCRUB_CONTROL_INTERVAL_SHIFT 16u
#define DACL_SCRUB_CONTROL_INTERVAL_MASK  0xFFFF0000u

/* SCRUB_GUARD */
#define DACL_SCRUB_GUARD_INTERVAL_SHIFT   0u
#define DACL_SCRUB_GUARD_INTERVAL_MASK    0x0000FFFFu

/* SCRUB_ERRORS */
#define DACL_SCRUB_ERRORS_CORR_SHIFT      0u
#define DACL_SCRUB_ERRORS_CORR_MASK       0x0000FFFFu
#define DACL_SCRUB_ERRORS_UNCORR_SHIFT    16u
#define DACL_SCRUB_ERRORS_UNCORR_MASK     0xFFFF0000u

/* ============================================================================
 * Interrupt causes (IRQ_STATUS, IRQ_MASK, IRQ_CLEAR)
 * ============================================================================
 */

#define DACL_IRQ_UNCORRECTABLE_BIT      0u
#define DACL_IRQ_CORRECTABLE_BIT        1u
#define DACL_IRQ_CMD_OVERFLOW_BIT       2u
#define DACL_IRQ_COMPLETION_BIT         3u
#define DACL_IRQ_INIT_DONE_BIT          4u

#define DACL_IRQ_UNCORRECTABLE          (1u << DACL_IRQ_UNCORRECTABLE_BIT)
#define DACL_IRQ_CORRECTABLE            (1u << DACL_IRQ_CORRECTABLE_BIT)
#define DACL_IRQ_CMD_OVERFLOW           (1u << DACL_IRQ_CMD_OVERFLOW_BIT)
#define DACL_IRQ_COMPLETION             (1u << DACL_IRQ_COMPLETION_BIT)
#define DACL_IRQ_INIT_DONE              (1u << DACL_IRQ_INIT_DONE_BIT)

/* ============================================================================
 * Error tables (ERR_*_LOG and ERR_INJECT table field)
 * ============================================================================
 */

#define DACL_TBL_CHUNK_L                0u
#define DACL_TBL_CHUNK_E                1u
#define DACL_TBL_VECTOR                 2u
#define DACL_TBL_LANE_META              3u
#define DACL_TBL_SLOT_RECORD            4u
#define DACL_TBL_TCAM                   5u
#define DACL_TBL_BOUNDARY               6u
#define DACL_TBL_ACTION                 7u
#define DACL_TBL_COUNTER                8u
#define DACL_TBL_CMD_QUEUE              9u
#define DACL_TBL_CPL_QUEUE              10u
#define DACL_TBL_PROFILE                11u
#define DACL_TBL_SLOT_LOOKUP            12u
#define DACL_TBL_DEFAULT                13u

/* ============================================================================
 * Commands
 * ============================================================================
 */

/* Opcodes */
#define DACL_OP_INSERT                  1u
#define DACL_OP_DELETE                  2u
#define DACL_OP_MODIFY_ACTION           3u
#define DACL_OP_ADD_BOUNDARY            4u
#define DACL_OP_REMOVE_BOUNDARY         5u
#define DACL_OP_ASSIGN_PROFILE          6u
#define DACL_OP_COMMIT                  7u
#define DACL_OP_READ_COUNTERS           8u
#define DACL_OP_RESTORE_BOUNDARY        9u

/* Word indexes in STAGING */
#define DACL_CMD_WORD_HEAD              0u
#define DACL_CMD_WORD_ARG               1u
#define DACL_CMD_WORD_ACTION            2u
#define DACL_CMD_WORD_SRC_PORT          3u
#define DACL_CMD_WORD_DST_PORT          4u
#define DACL_CMD_WORD_PROTO             5u
#define DACL_CMD_WORD_META_MASK         6u
#define DACL_CMD_WORD_SRC_VALUE         8u
#define DACL_CMD_WORD_SRC_MASK          12u
#define DACL_CMD_WORD_DST_VALUE         16u
#define DACL_CMD_WORD_DST_MASK          20u
#define DACL_CMD_ADDR_WORDS             4u

/* Word 0 */
#define DACL_CMD_OPCODE_SHIFT           0u
#define DACL_CMD_OPCODE_MASK            0x0000000Fu
#define DACL_CMD_IPV6_SHIFT             4u
#define DACL_CMD_IPV6_MASK              0x00000010u
#define DACL_CMD_FIELD_DST_SHIFT        5u
#define DACL_CMD_FIELD_DST_MASK         0x00000020u
#define DACL_CMD_RULE_ID_SHIFT          16u
#define DACL_CMD_RULE_ID_MASK           0x0FFF0000u

/* Word 1 */
#define DACL_CMD_PRIO_SHIFT             0u
#define DACL_CMD_PRIO_MASK              0x00003FFFu
#define DACL_CMD_BOUNDARY_SHIFT         0u
#define DACL_CMD_BOUNDARY_MASK          0x0000FFFFu
#define DACL_CMD_POSITION_SHIFT         16u
#define DACL_CMD_POSITION_MASK          0x007F0000u
#define DACL_CMD_PROFILE_SHIFT          0u
#define DACL_CMD_PROFILE_MASK           0x00000003u
#define DACL_CMD_WHOLE_GANG_SHIFT       2u
#define DACL_CMD_WHOLE_GANG_MASK        0x00000004u

/* Words 3 and 4, tile rule */
#define DACL_CMD_PORT_LO_SHIFT          0u
#define DACL_CMD_PORT_LO_MASK           0x0000FFFFu
#define DACL_CMD_PORT_HI_SHIFT          16u
#define DACL_CMD_PORT_HI_MASK           0xFFFF0000u

/* Words 3 and 4, TCAM rule */
#define DACL_CMD_PORT_VALUE_SHIFT       0u
#define DACL_CMD_PORT_VALUE_MASK        0x0000FFFFu
#define DACL_CMD_PORT_MASK_SHIFT        16u
#define DACL_CMD_PORT_MASK_MASK         0xFFFF0000u

/* Word 5 */
#define DACL_CMD_PROTO_VALUE_SHIFT      0u
#define DACL_CMD_PROTO_VALUE_MASK       0x000000FFu
#define DACL_CMD_PROTO_MASK_SHIFT       8u
#define DACL_CMD_PROTO_MASK_MASK        0x0000FF00u
#define DACL_CMD_META_VALUE_SHIFT       16u
#define DACL_CMD_META_VALUE_MASK        0xFFFF0000u

/* Word 6 */
#define DACL_CMD_META_MASK_SHIFT        0u
#define DACL_CMD_META_MASK_MASK         0x0000FFFFu

/* Profile codes */
#define DACL_PROFILE_DISABLED           0u
#define DACL_PROFILE_IPV4               1u
#define DACL_PROFILE_IPV6               2u

/* Rule IDs */
#define DACL_TCAM_RULE_BASE             3072u
#define DACL_DEFAULT_RULE_ID            4095u

/* ============================================================================
 * Completions
 * ============================================================================
 */

/* Word indexes in COMPLETION */
#define DACL_CPL_WORD_HEAD              0u
#define DACL_CPL_WORD_SEQ               1u
#define DACL_CPL_WORD_INFO              2u
#define DACL_CPL_WORD_PKTS0             3u
#define DACL_CPL_WORD_BYTES0            4u
#define DACL_CPL_WORD_BYTES_HI          5u
#define DACL_CPL_WORD_PKTS1             6u
#define DACL_CPL_WORD_BYTES1            7u

/* Word 0 */
#define DACL_CPL_STATUS_SHIFT           0u
#define DACL_CPL_STATUS_MASK            0x0000001Fu
#define DACL_CPL_OPCODE_SHIFT           8u
#define DACL_CPL_OPCODE_MASK            0x00000F00u
#define DACL_CPL_RULE_ID_SHIFT          16u
#define DACL_CPL_RULE_ID_MASK           0x0FFF0000u
#define DACL_CPL_VALID_SHIFT            31u
#define DACL_CPL_VALID_MASK             0x80000000u

/* Word 2 */
#define DACL_CPL_EPOCH_SHIFT            0u
#define DACL_CPL_EPOCH_MASK             0x000000FFu
#define DACL_CPL_GEN_ACTIVE_SHIFT       8u
#define DACL_CPL_GEN_ACTIVE_MASK        0x00000100u
#define DACL_CPL_GEN_SHADOW_SHIFT       9u
#define DACL_CPL_GEN_SHADOW_MASK        0x00000200u

/* Word 5 */
#define DACL_CPL_BYTES0_HI_SHIFT        0u
#define DACL_CPL_BYTES0_HI_MASK         0x0000FFFFu
#define DACL_CPL_BYTES1_HI_SHIFT        16u
#define DACL_CPL_BYTES1_HI_MASK         0xFFFF0000u

/* Status codes */
#define DACL_ST_DONE                    0u
#define DACL_ST_DONE_STALE              1u
#define DACL_ST_SLOT_OCCUPIED           2u
#define DACL_ST_SLOT_EMPTY              3u
#define DACL_ST_NO_VECTOR_SPACE         4u
#define DACL_ST_RANGE_NOT_ON_BOUNDARIES 5u
#define DACL_ST_BOUNDARY_LIST_FULL      6u
#define DACL_ST_BOUNDARY_PRESENT        7u
#define DACL_ST_BOUNDARY_ABSENT         8u
#define DACL_ST_BOUNDARY_IN_USE         9u
#define DACL_ST_PROFILE_MISMATCH        10u
#define DACL_ST_GANG_NOT_ALIGNED        11u
#define DACL_ST_TCAM_ENTRY_BUSY         12u
#define DACL_ST_UNCORRECTABLE           13u
#define DACL_ST_MALFORMED               14u
#define DACL_ST_OUT_OF_ORDER            15u

#endif /* DACL_REGS_H */
