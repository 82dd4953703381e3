/* Route register header check */

#include "cay_route_regs.h"

/* C99 has no _Static_assert, so a false condition gives an array of size -1 */
#define CAY_ROUTE_CHECK(name, condition) typedef char cay_route_check_##name[(condition) ? 1 : -1]

/* Field masks cover 32 bits once */
CAY_ROUTE_CHECK(fields_disjoint,
                (CAY_ROUTE_CMD_OPCODE_MASK & CAY_ROUTE_CMD_VALID_MASK & CAY_ROUTE_CMD_LEVEL_MASK &
                 CAY_ROUTE_CMD_VRF_MASK & CAY_ROUTE_CMD_INDEX_MASK) == 0u &&
                    (CAY_ROUTE_CMD_OPCODE_MASK ^ CAY_ROUTE_CMD_VALID_MASK ^ CAY_ROUTE_CMD_LEVEL_MASK ^
                     CAY_ROUTE_CMD_VRF_MASK ^ CAY_ROUTE_CMD_INDEX_MASK) == 0xFFFFFFFFu);

/* Each field on its own, at the bits of the CMD register layout */
CAY_ROUTE_CHECK(opcode, CAY_ROUTE_CMD(0xFu, 0u, 0u, 0u, 0) == 0x0000000Fu);
CAY_ROUTE_CHECK(valid, CAY_ROUTE_CMD(0u, 0u, 0u, 0u, 1) == 0x00000010u);
CAY_ROUTE_CHECK(level, CAY_ROUTE_CMD(0u, 3u, 0u, 0u, 0) == 0x00000060u);
CAY_ROUTE_CHECK(vrf, CAY_ROUTE_CMD(0u, 0u, 0x3FFu, 0u, 0) == 0x0001FF80u);
CAY_ROUTE_CHECK(index, CAY_ROUTE_CMD(0u, 0u, 0u, 0x7FFFu, 0) == 0xFFFE0000u);

/* Values wider than their field stay out of the others */
CAY_ROUTE_CHECK(opcode_wide, CAY_ROUTE_CMD(0x1Fu, 0u, 0u, 0u, 0) == 0x0000000Fu);
CAY_ROUTE_CHECK(level_wide, CAY_ROUTE_CMD(0u, 7u, 0u, 0u, 0) == 0x00000060u);
CAY_ROUTE_CHECK(vrf_wide, CAY_ROUTE_CMD(0u, 0u, 0x7FFu, 0u, 0) == 0x0001FF80u);

/* Whole commands */
CAY_ROUTE_CHECK(write_bucket,
                CAY_ROUTE_CMD(CAY_ROUTE_OP_WRITE_BUCKET, CAY_ROUTE_TABLE_ROUTE, 0u,
                              CAY_ROUTE_ROUTE_BUCKETS - 1u, 0) == 0x9FFE0061u);
CAY_ROUTE_CHECK(write_vrf,
                CAY_ROUTE_CMD(CAY_ROUTE_OP_WRITE_VRF, CAY_ROUTE_TABLE_LEVEL2, 5u, 200u, 1) ==
                    0x019002B2u);
CAY_ROUTE_CHECK(read_vrf,
                CAY_ROUTE_CMD(CAY_ROUTE_OP_READ_VRF, 0u, CAY_ROUTE_VRFS - 1u, 0u, 0) == 0x0001FF84u);

/* Register window and word formats */
CAY_ROUTE_CHECK(data_last, CAY_ROUTE_DATA_OFFSET(CAY_ROUTE_STAGING_WORDS - 1u) == 0x3FCu);
CAY_ROUTE_CHECK(readback_last, CAY_ROUTE_READBACK_OFFSET(CAY_ROUTE_STAGING_WORDS - 1u) == 0x5FCu);
CAY_ROUTE_CHECK(upper_pivot,
                CAY_ROUTE_UPPER_PIVOT_SHIFT == CAY_ROUTE_UPPER_ENTRIES * CAY_ROUTE_ENTRY_BITS);
CAY_ROUTE_CHECK(route_pivot,
                CAY_ROUTE_ROUTE_PIVOT_SHIFT == CAY_ROUTE_ROUTE_ENTRIES * CAY_ROUTE_ENTRY_BITS);
CAY_ROUTE_CHECK(upper_parity,
                CAY_ROUTE_UPPER_PARITY_SHIFT ==
                    CAY_ROUTE_UPPER_WORD_BITS - CAY_ROUTE_UPPER_WORD_BITS / CAY_ROUTE_PARITY_GROUP_BITS);
CAY_ROUTE_CHECK(route_parity,
                CAY_ROUTE_ROUTE_PARITY_SHIFT ==
                    CAY_ROUTE_ROUTE_WORD_BITS - CAY_ROUTE_ROUTE_WORD_BITS / CAY_ROUTE_PARITY_GROUP_BITS);
CAY_ROUTE_CHECK(route_data_words,
                CAY_ROUTE_ROUTE_DATA_WORDS * 32u == CAY_ROUTE_ROUTE_WORD_BITS);

uint32_t cay_route_regs_check(void);

/* Call the helper, because an unused inline function is never compiled */
uint32_t cay_route_regs_check(void)
{
  return cay_route_cmd(CAY_ROUTE_OP_WRITE_VRF, CAY_ROUTE_TABLE_LEVEL1, 1u, 2u, 1) ^
         CAY_ROUTE_READBACK_OFFSET(0u);
}
