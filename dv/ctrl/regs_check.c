/* Register header checks */

#include "imd_regs.h"

/* Check offsets */
_Static_assert(IMD_ID_OFFSET == 0x000u, "ID offset");
_Static_assert(IMD_CE_COUNT_OFFSET == 0x044u, "CE_COUNT offset");
_Static_assert(IMD_WDOG_LIMIT_OFFSET == 0x050u, "WDOG_LIMIT offset");
_Static_assert(IMD_WDOG_WAIT_EXPIRED_OFFSET == 0x05Cu, "WDOG_WAIT_EXPIRED offset");
_Static_assert(IMD_BLOCK_CFG_OFFSET(0) == 0x100u, "BLOCK_CFG(0) offset");
_Static_assert(IMD_BLOCK_CFG_OFFSET(15) == 0x1F0u, "BLOCK_CFG(15) offset");
_Static_assert(IMD_RANK_MAP_OFFSET(3, 7) == 0x134u, "RANK_MAP0(3) offset");
_Static_assert(IMD_RANK_MAP_OFFSET(3, 8) == 0x138u, "RANK_MAP1(3) offset");
_Static_assert(IMD_BLOCK_STATE_OFFSET(15) == 0x1FCu, "BLOCK_STATE(15) offset");

/* Check field packing */
_Static_assert(IMD_FIELD_PUT(IMD_BLOCK_CFG_WARPS, 64u) == (64u << 17), "warp count field");
_Static_assert(IMD_FIELD_PUT(IMD_BLOCK_CFG_SIZE, 16u) == 0x00010000u, "size field");
_Static_assert(IMD_FIELD_PUT(IMD_BLOCK_CFG_MEMBER, 1u) == 0x80000000u, "member bit");
_Static_assert(IMD_FIELD_GET(IMD_ERR_INFO_SOURCE, 0x0000A300u) == 0xAu, "source field");
_Static_assert(IMD_FIELD_GET(IMD_ERR_INFO_REPORTER, 0x0000A300u) == 0x3u, "reporter field");
_Static_assert(IMD_RANK_MAP_MASK(9) == 0x000000F0u, "rank 9 nibble");
_Static_assert(IMD_STATUS_SM_INIT_DONE(15) == 0x80000000u, "sweep bit of SM 15");
_Static_assert(IMD_FIELD_GET(IMD_WDOG_ITEM_CLASS, 0x0000047Fu) == IMD_WDOG_CLASS_WAIT, "item class");
_Static_assert(IMD_FIELD_GET(IMD_BLOCK_STATE_EXITING, 0x00000013u) == 1u, "exiting bit");

int imd_regs_check(void);

int imd_regs_check(void) { return (int)IMD_FIELD_GET(IMD_PARAMS_BANKS, 0x00402010u); }
