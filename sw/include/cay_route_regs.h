/* Route lookup register map */

#ifndef CAY_ROUTE_REGS_H
#define CAY_ROUTE_REGS_H

#include <stdint.h>

/* Register offsets in the 4 KiB window */
#define CAY_ROUTE_ID_OFFSET             0x000u
#define CAY_ROUTE_VERSION_OFFSET        0x004u
#define CAY_ROUTE_ENGINE_OFFSET         0x008u
#define CAY_ROUTE_STATUS_OFFSET         0x00Cu
#define CAY_ROUTE_IRQ_ENABLE_OFFSET     0x010u
#define CAY_ROUTE_FIFO_FREE_OFFSET      0x014u
#define CAY_ROUTE_CMD_OFFSET            0x018u
#define CAY_ROUTE_LOOKUPS_OFFSET        0x01Cu
#define CAY_ROUTE_PARITY_COUNT_OFFSET   0x020u
#define CAY_ROUTE_PARITY_WHERE_OFFSET   0x024u
#define CAY_ROUTE_DATA_BASE             0x200u
#define CAY_ROUTE_READBACK_BASE         0x400u
#define CAY_ROUTE_DATA_OFFSET(k)        (CAY_ROUTE_DATA_BASE + 4u * (unsigned)(k))
#define CAY_ROUTE_READBACK_OFFSET(k)    (CAY_ROUTE_READBACK_BASE + 4u * (unsigned)(k))
#define CAY_ROUTE_STAGING_WORDS         128u
#define CAY_ROUTE_UPPER_DATA_WORDS      128u
#define CAY_ROUTE_ROUTE_DATA_WORDS      64u

/* Identity */
#define CAY_ROUTE_ID_VALUE              0x43415952u
#define CAY_ROUTE_VERSION_VALUE         0x00000100u

/* ENGINE */
#define CAY_ROUTE_ENGINE_BUSY           (1u << 0)
#define CAY_ROUTE_ENGINE_INIT_DONE      (1u << 1)
#define CAY_ROUTE_ENGINE_READBACK_VALID (1u << 2)

/* STATUS (write one to clear) and IRQ_ENABLE share one layout */
#define CAY_ROUTE_STATUS_OVERFLOW       (1u << 0)
#define CAY_ROUTE_STATUS_INVALID        (1u << 1)
#define CAY_ROUTE_STATUS_RANGE          (1u << 2)
#define CAY_ROUTE_STATUS_INVALID_BUCKET (1u << 3)
#define CAY_ROUTE_STATUS_DISCARDED      (1u << 4)
#define CAY_ROUTE_STATUS_PARITY         (1u << 5)
#define CAY_ROUTE_STATUS_CMD_ERRORS     0x0000001Fu
#define CAY_ROUTE_STATUS_ALL            0x0000003Fu

/* FIFO_FREE */
#define CAY_ROUTE_FIFO_DEPTH            64u
#define CAY_ROUTE_FIFO_FREE_MASK        0x0000007Fu

/* PARITY_WHERE */
#define CAY_ROUTE_WHERE_INDEX_SHIFT     0u
#define CAY_ROUTE_WHERE_INDEX_MASK      0x00007FFFu
#define CAY_ROUTE_WHERE_TABLE_SHIFT     16u
#define CAY_ROUTE_WHERE_TABLE_MASK      0x00070000u

/* CMD fields */
#define CAY_ROUTE_CMD_OPCODE_SHIFT      0u
#define CAY_ROUTE_CMD_OPCODE_MASK       0x0000000Fu
#define CAY_ROUTE_CMD_VALID_SHIFT       4u
#define CAY_ROUTE_CMD_VALID_MASK        0x00000010u
#define CAY_ROUTE_CMD_LEVEL_SHIFT       5u
#define CAY_ROUTE_CMD_LEVEL_MASK        0x00000060u
#define CAY_ROUTE_CMD_VRF_SHIFT         7u
#define CAY_ROUTE_CMD_VRF_MASK          0x0001FF80u
#define CAY_ROUTE_CMD_INDEX_SHIFT       17u
#define CAY_ROUTE_CMD_INDEX_MASK        0xFFFE0000u

/* Build a CMD word as a constant expression */
#define CAY_ROUTE_CMD(opcode, level, vrf, index, valid)                                      \
  ((((uint32_t)(opcode) << CAY_ROUTE_CMD_OPCODE_SHIFT) & CAY_ROUTE_CMD_OPCODE_MASK) |        \
   (((uint32_t)((valid) ? 1u : 0u) << CAY_ROUTE_CMD_VALID_SHIFT) & CAY_ROUTE_CMD_VALID_MASK) | \
   (((uint32_t)(level) << CAY_ROUTE_CMD_LEVEL_SHIFT) & CAY_ROUTE_CMD_LEVEL_MASK) |          \
   (((uint32_t)(vrf) << CAY_ROUTE_CMD_VRF_SHIFT) & CAY_ROUTE_CMD_VRF_MASK) |                \
   (((uint32_t)(index) << CAY_ROUTE_CMD_INDEX_SHIFT) & CAY_ROUTE_CMD_INDEX_MASK))

static inline uint32_t cay_route_cmd(unsigned opcode, unsigned level, unsigned vrf, unsigned index,
                                     int valid)
{
  return CAY_ROUTE_CMD(opcode, level, vrf, index, valid);
}

/* Opcodes */
#define CAY_ROUTE_OP_WRITE_BUCKET       1u
#define CAY_ROUTE_OP_WRITE_VRF          2u
#define CAY_ROUTE_OP_READ_BUCKET        3u
#define CAY_ROUTE_OP_READ_VRF           4u

/* Table codes of PARITY_WHERE. Codes 0 to 3 are also the level codes */
#define CAY_ROUTE_TABLE_LEVEL1          0u
#define CAY_ROUTE_TABLE_LEVEL2          1u
#define CAY_ROUTE_TABLE_LEVEL3          2u
#define CAY_ROUTE_TABLE_ROUTE           3u
#define CAY_ROUTE_TABLE_VRF             4u

/* Result status codes */
#define CAY_ROUTE_RESULT_HIT            0u
#define CAY_ROUTE_RESULT_NO_ROUTE       1u
#define CAY_ROUTE_RESULT_NO_VRF         2u
#define CAY_ROUTE_RESULT_ERROR          3u

/* Table sizes, as index limits */
#define CAY_ROUTE_VRFS                  1024u
#define CAY_ROUTE_LEVEL1_BUCKETS        64u
#define CAY_ROUTE_LEVEL2_BUCKETS        256u
#define CAY_ROUTE_LEVEL3_BUCKETS        1024u
#define CAY_ROUTE_ROUTE_BUCKETS         20480u

/* Bucket word formats, in bits */
#define CAY_ROUTE_ENTRY_BITS            88u
#define CAY_ROUTE_ENTRY_PAYLOAD_SHIFT   0u
#define CAY_ROUTE_ENTRY_SUFFIX_SHIFT    16u
#define CAY_ROUTE_ENTRY_LENGTH_SHIFT    80u
#define CAY_ROUTE_EMPTY_LENGTH          255u
#define CAY_ROUTE_MAX_LENGTH            128u
#define CAY_ROUTE_MAX_SUFFIX_LENGTH     64u
#define CAY_ROUTE_UPPER_WORD_BITS       4096u
#define CAY_ROUTE_UPPER_ENTRIES         46u
#define CAY_ROUTE_UPPER_PIVOT_SHIFT     4048u
#define CAY_ROUTE_UPPER_PARITY_SHIFT    4064u
#define CAY_ROUTE_ROUTE_WORD_BITS       2048u
#define CAY_ROUTE_ROUTE_ENTRIES         23u
#define CAY_ROUTE_ROUTE_PIVOT_SHIFT     2024u
#define CAY_ROUTE_ROUTE_PARITY_SHIFT    2032u
#define CAY_ROUTE_PARITY_GROUP_BITS     128u

/* VRF entry, in READBACK 0 after a READ_VRF */
#define CAY_ROUTE_VRF_VALID             (1u << 0)
#define CAY_ROUTE_VRF_LEVEL_SHIFT       1u
#define CAY_ROUTE_VRF_LEVEL_MASK        0x00000006u
#define CAY_ROUTE_VRF_INDEX_SHIFT       3u
#define CAY_ROUTE_VRF_INDEX_MASK        0x0003FFF8u
#define CAY_ROUTE_VRF_PARITY            (1u << 18)

/* AXI responses */
#define CAY_ROUTE_RESP_OKAY             0u
#define CAY_ROUTE_RESP_SLVERR           2u

#endif /* CAY_ROUTE_REGS_H */
