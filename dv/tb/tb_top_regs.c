/* =============================================================================
 * tb_top_regs.c : unit register table from the C header
 * ============================================================================= */

#include "../../sw/fzo_regs.h"

typedef struct {
  unsigned address;
  unsigned access;
  unsigned has_reset;
  unsigned reset;
  unsigned wmask;
} tb_top_reg_t;

#define TB_TOP_REG_ROW(name, address, access, has_reset, reset, wmask) \
  {address, access, has_reset, reset, wmask},

static const tb_top_reg_t tb_top_regs[] = {
    FZO_FRM_REGS(TB_TOP_REG_ROW) FZO_SOH_REGS(TB_TOP_REG_ROW) FZO_HPI_REGS(TB_TOP_REG_ROW)
        FZO_LPI_REGS(TB_TOP_REG_ROW) FZO_HPM_REGS(TB_TOP_REG_ROW) FZO_ES_REGS(TB_TOP_REG_ROW)
            FZO_DCPM_REGS(TB_TOP_REG_ROW) FZO_TX_REGS(TB_TOP_REG_ROW)};

#ifdef __cplusplus
extern "C" {
#endif

int tb_top_reg_count(void) { return (int)(sizeof tb_top_regs / sizeof tb_top_regs[0]); }

void tb_top_reg_info(int index, int *address, int *access, int *has_reset, int *reset,
                     int *wmask) {
  const tb_top_reg_t *reg = &tb_top_regs[index];
  *address = (int)reg->address;
  *access = (int)reg->access;
  *has_reset = (int)reg->has_reset;
  *reset = (int)reg->reset;
  *wmask = (int)reg->wmask;
}

#ifdef __cplusplus
}
#endif
