/* Gable-ECMP registers, commands and completions as software sees them */
#ifndef GBL_REGS_H
#define GBL_REGS_H

/* Register offsets */
#define GBL_REG_ID               0x000u
#define GBL_REG_VERSION          0x004u
#define GBL_REG_VRFS             0x008u
#define GBL_REG_PORTS            0x00Cu
#define GBL_REG_NEXTHOPS         0x010u
#define GBL_REG_UGROUPS          0x014u
#define GBL_REG_OGROUPS          0x018u
#define GBL_REG_CTRL             0x020u
#define GBL_REG_STATUS           0x024u
#define GBL_REG_SCRUB_INTERVAL   0x028u
#define GBL_REG_TIME_TICK        0x02Cu
#define GBL_REG_TIME             0x030u
#define GBL_REG_IDLE_PERIOD      0x034u
#define GBL_REG_AGING_INTERVAL   0x038u
#define GBL_REG_INT_STATUS       0x040u
#define GBL_REG_INT_ENABLE       0x044u
#define GBL_REG_PERR_COUNT       0x050u
#define GBL_REG_PERR_LOG         0x054u
#define GBL_REG_PERR_ADDR        0x058u
#define GBL_REG_LOOKUP_COUNT     0x060u
#define GBL_REG_FWD_COUNT        0x064u
#define GBL_REG_DROP_COUNT       0x068u
#define GBL_REG_TRAP_COUNT       0x06Cu
#define GBL_REG_BACKUP_COUNT     0x070u
#define GBL_REG_REASON_COUNT(r)  (0x080u + 4u * (unsigned)(r))
#define GBL_REG_CMD_COUNT        0x0A0u
#define GBL_REG_CMD_ERR_COUNT    0x0A4u
#define GBL_REG_DROP_BEAT_COUNT  0x0A8u
#define GBL_REG_AGING_UNBALANCED 0x0B0u
#define GBL_REG_ROUTE_LEAK       0x0B4u
#define GBL_REG_POOL_ALLOC(p)    (0x100u + 16u * (unsigned)(p))
#define GBL_REG_POOL_FREE(p)     (0x104u + 16u * (unsigned)(p))
#define GBL_REG_POOL_LEAK(p)     (0x108u + 16u * (unsigned)(p))

/* Reset values; VRFS to OGROUPS depend on the build */
#define GBL_ID_RESET              0x47424C45u
#define GBL_VERSION_RESET         0x00010000u
#define GBL_CTRL_RESET            0x00000000u
#define GBL_STATUS_RESET          0x00000000u
#define GBL_SCRUB_INTERVAL_RESET  0x00000000u
#define GBL_TIME_TICK_RESET       0x0000014Du
#define GBL_TIME_RESET            0x00000000u
#define GBL_IDLE_PERIOD_RESET     0x00000100u
#define GBL_AGING_INTERVAL_RESET  0x00000000u
#define GBL_INT_STATUS_RESET      0x00000000u
#define GBL_INT_ENABLE_RESET      0x00000000u
#define GBL_PERR_COUNT_RESET      0x00000000u
#define GBL_PERR_LOG_RESET        0x00000000u
#define GBL_PERR_ADDR_RESET       0x00000000u
#define GBL_COUNT_RESET           0x00000000u
#define GBL_AGING_UNBALANCED_RESET 0x00000000u
#define GBL_ROUTE_LEAK_RESET      0x00000000u
#define GBL_POOL_STAT_RESET       0x00000000u

/* CTRL */
#define GBL_CTRL_MISS_TRAP_SHIFT  0
#define GBL_CTRL_MISS_TRAP_MASK   0x00000001u
#define GBL_CTRL_MISS_CODE_SHIFT  8
#define GBL_CTRL_MISS_CODE_MASK   0x0000FF00u
#define GBL_CTRL_CLEAR_SHIFT      31
#define GBL_CTRL_CLEAR_MASK       0x80000000u

/* STATUS */
#define GBL_STATUS_INIT_DONE_SHIFT  0
#define GBL_STATUS_INIT_DONE_MASK   0x00000001u

/* Interval, period and time fields */
#define GBL_SCRUB_INTERVAL_MASK   0xFFFFFFFFu
#define GBL_TIME_TICK_MASK        0xFFFFFFFFu
#define GBL_TIME_MASK             0x00007FFFu
#define GBL_IDLE_PERIOD_MASK      0xFFFFFFFFu
#define GBL_AGING_INTERVAL_MASK   0xFFFFFFFFu

/* INT_STATUS and INT_ENABLE */
#define GBL_INT_TRAP_SHIFT        0
#define GBL_INT_TRAP_MASK         0x00000001u
#define GBL_INT_CMD_ERROR_SHIFT   1
#define GBL_INT_CMD_ERROR_MASK    0x00000002u
#define GBL_INT_PARITY_SHIFT      2
#define GBL_INT_PARITY_MASK       0x00000004u
#define GBL_INT_ALL_MASK          0x00000007u

/* PERR_LOG and PERR_ADDR */
#define GBL_PERR_LOG_TABLE_SHIFT  0
#define GBL_PERR_LOG_TABLE_MASK   0x0000001Fu
#define GBL_PERR_LOG_VALID_SHIFT  31
#define GBL_PERR_LOG_VALID_MASK   0x80000000u
#define GBL_PERR_ADDR_ROW_SHIFT   0
#define GBL_PERR_ADDR_ROW_MASK    0x000FFFFFu

/* Result actions and reasons, the latter indexing REASON_COUNT */
#define GBL_ACTION_FORWARD        0u
#define GBL_ACTION_DROP           1u
#define GBL_ACTION_TRAP           2u

#define GBL_REASON_NONE           0u
#define GBL_REASON_NO_ROUTE       1u
#define GBL_REASON_ROUTE          2u
#define GBL_REASON_PARITY         3u
#define GBL_REASON_GROUP_INVALID  4u
#define GBL_REASON_NO_MEMBER      5u
#define GBL_REASON_BAD_VRF        6u
#define GBL_REASON_BAD_INDEX      7u
#define GBL_REASONS               8u

/* Table ids */
#define GBL_TABLE_SEED               0u
#define GBL_TABLE_NODE(level)        (1u + (unsigned)(level))
#define GBL_TABLE_RESULT             12u
#define GBL_TABLE_OVERLAY_GROUP      13u
#define GBL_TABLE_OVERLAY_BUCKET     14u
#define GBL_TABLE_OVERLAY_ACTIVITY   15u
#define GBL_TABLE_UNDERLAY_GROUP     16u
#define GBL_TABLE_UNDERLAY_BUCKET    17u
#define GBL_TABLE_UNDERLAY_ACTIVITY  18u
#define GBL_TABLE_NEXT_HOP_A         19u
#define GBL_TABLE_NEXT_HOP_B         20u
#define GBL_TABLE_HOST(bank, way)    (21u + 4u * (unsigned)(bank) + (unsigned)(way))
#define GBL_TABLE_OVERLAY_MEMBER     29u
#define GBL_TABLE_UNDERLAY_MEMBER    30u
#define GBL_TABLE_TERNARY            31u

/* Command header */
#define GBL_CMD_OPCODE_SHIFT      56
#define GBL_CMD_OPCODE_MASK       0xFF00000000000000ull
#define GBL_CMD_TAG_SHIFT         48
#define GBL_CMD_TAG_MASK          0x00FF000000000000ull
#define GBL_CMD_FENCE_SHIFT       47
#define GBL_CMD_FENCE_MASK        0x0000800000000000ull
#define GBL_CMD_ARG_SHIFT         0
#define GBL_CMD_ARG_MASK          0x000000FFFFFFFFFFull

/* Header argument fields, in header bit positions */
#define GBL_ARG_TABLE_SHIFT       32
#define GBL_ARG_TABLE_MASK        0x0000001F00000000ull
#define GBL_ARG_PARITY_MODE_SHIFT 24
#define GBL_ARG_PARITY_MODE_MASK  0x0000000003000000ull
#define GBL_ARG_ROW_SHIFT         0
#define GBL_ARG_ROW_MASK          0x00000000000FFFFFull
#define GBL_ARG_NEXTHOP_SHIFT     0
#define GBL_ARG_NEXTHOP_MASK      0x000000000000FFFFull
#define GBL_ARG_VRF_SHIFT         0
#define GBL_ARG_VRF_MASK          0x00000000000003FFull
#define GBL_ARG_FAMILY_SHIFT      16
#define GBL_ARG_FAMILY_MASK       0x0000000000010000ull
#define GBL_ARG_LENGTH_SHIFT      24
#define GBL_ARG_LENGTH_MASK       0x00000000FF000000ull
#define GBL_ARG_GROUP_SHIFT       0
#define GBL_ARG_GROUP_MASK        0x0000000000000FFFull
#define GBL_ARG_LEVEL_SHIFT       16
#define GBL_ARG_LEVEL_MASK        0x0000000000010000ull
#define GBL_ARG_DOWN_SHIFT        16
#define GBL_ARG_DOWN_MASK         0x0000000000010000ull

/* Raw write parity modes */
#define GBL_PARITY_COMPUTE        0u
#define GBL_PARITY_INVERT         1u
#define GBL_PARITY_VERBATIM       2u

/* Command opcodes */
#define GBL_OP_NO_OPERATION       0x00u
#define GBL_OP_RAW_READ           0x01u
#define GBL_OP_RAW_WRITE          0x02u
#define GBL_OP_NEXT_HOP_WRITE     0x03u
#define GBL_OP_SEED_WRITE         0x04u
#define GBL_OP_ROUTE_ADD          0x10u
#define GBL_OP_ROUTE_DELETE       0x11u
#define GBL_OP_ROUTE_MODIFY       0x12u
#define GBL_OP_ROUTE_PRUNE        0x13u
#define GBL_OP_GROUP_CREATE       0x20u
#define GBL_OP_GROUP_DELETE       0x21u
#define GBL_OP_GROUP_DOWN         0x22u
#define GBL_OP_MEMBER_ADD         0x23u
#define GBL_OP_MEMBER_REMOVE      0x24u
#define GBL_OP_MEMBER_WEIGHT      0x25u
#define GBL_OP_GROUP_SWAP         0x26u

/* Completion header */
#define GBL_CPL_OPCODE_SHIFT      56
#define GBL_CPL_OPCODE_MASK       0xFF00000000000000ull
#define GBL_CPL_TAG_SHIFT         48
#define GBL_CPL_TAG_MASK          0x00FF000000000000ull
#define GBL_CPL_STATUS_SHIFT      40
#define GBL_CPL_STATUS_MASK       0x0000FF0000000000ull
#define GBL_CPL_INFO_SHIFT        0
#define GBL_CPL_INFO_MASK         0x00000000FFFFFFFFull

/* Completion status codes */
#define GBL_CPL_STATUS_OK             0x00u
#define GBL_CPL_STATUS_MALFORMED      0x01u
#define GBL_CPL_STATUS_BAD_OPCODE     0x02u
#define GBL_CPL_STATUS_RANGE          0x03u
#define GBL_CPL_STATUS_NOT_SUPPORTED  0x04u
#define GBL_CPL_STATUS_PARITY         0x05u
#define GBL_CPL_STATUS_NO_SPACE       0x06u
#define GBL_CPL_STATUS_NOT_FOUND      0x07u
#define GBL_CPL_STATUS_EXISTS         0x08u

#endif /* GBL_REGS_H */
