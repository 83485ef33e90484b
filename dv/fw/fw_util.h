// Helpers shared by the firmware sequences
#ifndef FW_UTIL_H
#define FW_UTIL_H

#include "dvk_regs.h"
#include "tb_fw.h"

static uint32_t fw_random_state = 1;

static inline void fw_seed(uint32_t seed) { fw_random_state = seed ? seed : 1; }

static inline uint32_t fw_random(uint32_t limit) {
  fw_random_state ^= fw_random_state << 13;
  fw_random_state ^= fw_random_state >> 17;
  fw_random_state ^= fw_random_state << 5;
  return limit ? fw_random_state % limit : fw_random_state;
}

// One idle clock before each transfer, so PSEL drops between transfers.
// Back-to-back transfers are checked on their own in the register test.
static inline uint32_t fw_rd_ok(uint32_t addr) {
  tb_wait(1);
  uint32_t value = dvk_rd(addr);
  TB_EXPECT(tb_apb_status() == TB_APB_OK, "read %03x: status %d", addr, tb_apb_status());
  return value;
}

static inline void fw_wr_ok(uint32_t addr, uint32_t data) {
  tb_wait(1);
  dvk_wr(addr, data);
  TB_EXPECT(tb_apb_status() == TB_APB_OK, "write %03x = %08x: status %d", addr, data, tb_apb_status());
}

static inline uint32_t fw_state(void) { return DVK_STATUS_STATE(fw_rd_ok(DVK_STATUS)); }

static inline const char *fw_state_name(uint32_t state) {
  static const char *names[] = {"IDLE",      "SIGNAL", "CD_SCAN", "TIMING", "EQ_CMA",
                                "FO_COARSE", "EQ_RDE", "FRAME",   "EQ_DD",  "LOCKED"};
  return state < 10 ? names[state] : "?";
}

// set every state timeout, in clocks
static inline void fw_all_timeouts(uint32_t clocks) {
  for (uint32_t state = DVK_ST_SIGNAL; state <= DVK_ST_EQ_DD; state++) {
    if (state == DVK_ST_CD_SCAN && !(fw_rd_ok(DVK_BUILD) & DVK_BUILD_CDC)) continue;
    fw_wr_ok(DVK_TIMEOUT(state), clocks);
  }
}

#endif
