// Blind dispersion scan on noise, which carries no clock tone
#include "fw_util.h"

#define NOISE_RMS 40

// poll STATUS until the state is or is not the given one, or the clock limit passes
static uint32_t wait_state(uint32_t state, int equal, uint32_t limit, uint32_t *status) {
  uint32_t start = tb_query(TB_Q_CLOCK);
  do {
    *status = fw_rd_ok(DVK_STATUS);
    if ((DVK_STATUS_STATE(*status) == state) == equal) return 1;
  } while (tb_query(TB_Q_CLOCK) - start < limit);
  return 0;
}

void fw_main(void) {
  uint32_t limit = tb_plusarg("scan_limit", 60000);
  uint32_t status, entered, left;

  // The scoreboard's model starts at R3, so the first transfer starts after
  // it. The ADC starts after ACQ_START, because the design and the model
  // part on beats that arrive in IDLE.
  tb_wait(8);
  tb_set(TB_S_MOD, DVK_MOD_16QAM);
  tb_set(TB_S_EXPECT_ERASED, 1);
  if (!(fw_rd_ok(DVK_BUILD) & DVK_BUILD_CDC)) {
    tb_error("the build has no dispersion compensator");
    return;
  }

  fw_wr_ok(DVK_MODE, DVK_MOD_16QAM);
  fw_wr_ok(DVK_CD_CTRL, DVK_CD_SCAN);
  fw_wr_ok(DVK_INT_STATUS, DVK_INT_ALL);
  fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_START);
  tb_adc(TB_ADC_NOISE, NOISE_RMS);

  if (!wait_state(DVK_ST_CD_SCAN, 1, 20000, &status)) {
    tb_error("CD_SCAN not entered on noise: STATUS %08x (%s)", status, fw_state_name(DVK_STATUS_STATE(status)));
    return;
  }
  entered = tb_query(TB_Q_CLOCK);
  if (!wait_state(DVK_ST_CD_SCAN, 0, limit, &status)) {
    tb_error("CD_SCAN not left %u clocks after entry", limit);
    return;
  }
  left = tb_query(TB_Q_CLOCK);
  tb_note("CD_SCAN from clock %u to %u (%u clocks), then STATUS %08x (%s)", entered, left, left - entered, status,
          fw_state_name(DVK_STATUS_STATE(status)));

  // no peak stands out, so the scan fails and the sequencer falls back
  TB_EXPECT(DVK_STATUS_STATE(status) == DVK_ST_SIGNAL && DVK_STATUS_CAUSE(status) == DVK_CAUSE_CD_FAIL,
            "left CD_SCAN with STATUS %08x (%s, cause %u), expected SIGNAL with cause CD_FAIL", status,
            fw_state_name(DVK_STATUS_STATE(status)), DVK_STATUS_CAUSE(status));
  TB_EXPECT(fw_rd_ok(DVK_INT_STATUS) & DVK_INT_CD_FAIL, "INT_STATUS.CD_FAIL not set after the scan failed");

  // and starts the scan again
  TB_EXPECT(wait_state(DVK_ST_CD_SCAN, 1, 20000, &status), "CD_SCAN not entered again: STATUS %08x (%s)", status,
            fw_state_name(DVK_STATUS_STATE(status)));
  tb_note("CD_SCAN again at clock %u, %u LLR beats, all erased", tb_query(TB_Q_CLOCK), tb_query(TB_Q_BEATS));
}
