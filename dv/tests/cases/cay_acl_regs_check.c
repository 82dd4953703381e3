/* Register header compile check */

#include "cay_acl_regs.h"

unsigned cay_acl_regs_check(void);

/* Expand every function-like macro, because an unused macro is never compiled */
unsigned cay_acl_regs_check(void)
{
  return CAY_ACL_CMD(CAY_ACL_OP_WRITE, CAY_ACL_TABLE_SRC_TRIE, CAY_ACL_TRIE_INDEX(15u, 1023u), 1) ^
         CAY_ACL_DATA_OFFSET(CAY_ACL_STAGING_WORDS - 1u) ^ CAY_ACL_READBACK_OFFSET(0u);
}
