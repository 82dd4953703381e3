/* Cayuga-ACL register map */

#ifndef CAY_ACL_REGS_H
#define CAY_ACL_REGS_H

/* Register offsets in the 4 KiB window */
#define CAY_ACL_ID_OFFSET            0x000u
#define CAY_ACL_VERSION_OFFSET       0x004u
#define CAY_ACL_BUILD_OFFSET         0x008u
#define CAY_ACL_ENGINE_OFFSET        0x00Cu
#define CAY_ACL_STATUS_OFFSET        0x010u
#define CAY_ACL_IRQ_ENABLE_OFFSET    0x014u
#define CAY_ACL_FIFO_FREE_OFFSET     0x018u
#define CAY_ACL_CMD_OFFSET           0x01Cu
#define CAY_ACL_LOOKUPS_OFFSET       0x020u
#define CAY_ACL_BANKS_OFFSET         0x024u
#define CAY_ACL_DATA_BASE            0x100u
#define CAY_ACL_READBACK_BASE        0x200u
#define CAY_ACL_DATA_OFFSET(k)       (CAY_ACL_DATA_BASE + 4u * (unsigned)(k))
#define CAY_ACL_READBACK_OFFSET(k)   (CAY_ACL_READBACK_BASE + 4u * (unsigned)(k))
#define CAY_ACL_STAGING_WORDS        33u

/* Identity */
#define CAY_ACL_ID_VALUE             0x4341594Cu
#define CAY_ACL_VERSION_VALUE        0x00010000u

/* BUILD */
#define CAY_ACL_BUILD_SRC_TRIE       (1u << 0)
#define CAY_ACL_BUILD_PORT_RANGE     (1u << 1)
#define CAY_ACL_BUILD_COUNTERS       (1u << 2)

/* ENGINE */
#define CAY_ACL_ENGINE_EPOCH         (1u << 0)
#define CAY_ACL_ENGINE_BUSY          (1u << 1)
#define CAY_ACL_ENGINE_DRAIN_PENDING (1u << 2)
#define CAY_ACL_ENGINE_INIT_DONE     (1u << 3)
#define CAY_ACL_ENGINE_READBACK_VALID (1u << 4)

/* STATUS (write one to clear) and IRQ_ENABLE share one layout */
#define CAY_ACL_STATUS_OVERFLOW      (1u << 0)
#define CAY_ACL_STATUS_INVALID       (1u << 1)
#define CAY_ACL_STATUS_RANGE         (1u << 2)
#define CAY_ACL_STATUS_DISCARDED     (1u << 3)
#define CAY_ACL_STATUS_EPOCH_FAULT   (1u << 4)
#define CAY_ACL_STATUS_CMD_ERRORS    0x0000000Fu
#define CAY_ACL_STATUS_ALL           0x0000001Fu

/* FIFO_FREE */
#define CAY_ACL_FIFO_DEPTH           64u
#define CAY_ACL_FIFO_FREE_MASK       0x0000007Fu

/* CMD fields */
#define CAY_ACL_CMD_OPCODE_SHIFT     0u
#define CAY_ACL_CMD_OPCODE_MASK      0x00000007u
#define CAY_ACL_CMD_CLEAR            (1u << 3)
#define CAY_ACL_CMD_TABLE_SHIFT      4u
#define CAY_ACL_CMD_TABLE_MASK       0x000001F0u
#define CAY_ACL_CMD_INDEX_SHIFT      16u
#define CAY_ACL_CMD_INDEX_MASK       0xFFFF0000u

#define CAY_ACL_CMD(opcode, table, index, clear)                                   \
  ((((unsigned)(opcode) << CAY_ACL_CMD_OPCODE_SHIFT) & CAY_ACL_CMD_OPCODE_MASK) |   \
   (((unsigned)(table) << CAY_ACL_CMD_TABLE_SHIFT) & CAY_ACL_CMD_TABLE_MASK) |      \
   (((unsigned)(index) << CAY_ACL_CMD_INDEX_SHIFT) & CAY_ACL_CMD_INDEX_MASK) |      \
   ((clear) ? CAY_ACL_CMD_CLEAR : 0u))

/* Opcodes */
#define CAY_ACL_OP_WRITE             1u
#define CAY_ACL_OP_READ              2u
#define CAY_ACL_OP_FLIP              3u

/* Table codes */
#define CAY_ACL_TABLE_CLASS          0u
#define CAY_ACL_TABLE_DEFAULT_MASK   1u
#define CAY_ACL_TABLE_SRC_RANGE      2u
#define CAY_ACL_TABLE_DST_RANGE      3u
#define CAY_ACL_TABLE_DEFAULT_ACTION 4u
#define CAY_ACL_TABLE_SRC_ROOT       5u
#define CAY_ACL_TABLE_DST_ROOT       6u
#define CAY_ACL_TABLE_SRC_TRIE       7u
#define CAY_ACL_TABLE_DST_TRIE       8u
#define CAY_ACL_TABLE_SRC_RESULT     9u
#define CAY_ACL_TABLE_DST_RESULT     10u
#define CAY_ACL_TABLE_RULE           11u
#define CAY_ACL_TABLE_RULE_VALID     12u
#define CAY_ACL_TABLE_ACTION         13u
#define CAY_ACL_TABLE_COUNTER        14u

/* Table sizes, as index limits */
#define CAY_ACL_CLASS_ENTRIES        16u
#define CAY_ACL_RANGE_ENTRIES        8u
#define CAY_ACL_TRIE_STAGES          16u
#define CAY_ACL_TRIE_WORDS           1024u
#define CAY_ACL_TRIE_RESULTS         16384u
#define CAY_ACL_RULES                2048u

/* Trie word index: stage 1 to 15 in bits 13:10, word in bits 9:0 */
#define CAY_ACL_TRIE_STAGE_SHIFT     10u
#define CAY_ACL_TRIE_STAGE_MASK      0x3C00u
#define CAY_ACL_TRIE_WORD_MASK       0x03FFu
#define CAY_ACL_TRIE_INDEX(stage, word)                                             \
  ((((unsigned)(stage) << CAY_ACL_TRIE_STAGE_SHIFT) & CAY_ACL_TRIE_STAGE_MASK) |    \
   ((unsigned)(word) & CAY_ACL_TRIE_WORD_MASK))

/* AXI responses */
#define CAY_ACL_RESP_OKAY            0u
#define CAY_ACL_RESP_SLVERR          2u

#endif /* CAY_ACL_REGS_H */
