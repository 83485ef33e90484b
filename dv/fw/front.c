// Front-end settings and a restart with beats in flight, for the front-end streams
#include "fw_util.h"

void fw_main(void) {
  uint32_t restart_at = tb_plusarg("restart_at", 0);
  uint32_t build, status, last_state = DVK_ST_IDLE;

  // The scoreboard's model starts at R3, so the first transfer is set up after it.
  tb_wait(8);
  build = fw_rd_ok(DVK_BUILD);
  fw_wr_ok(DVK_MODE, DVK_MOD_16QAM);
  if (build & DVK_BUILD_CDC) {
    fw_wr_ok(DVK_CD_CTRL, DVK_CD_MANUAL);
    fw_wr_ok(DVK_CD_SPAN, tb_plusarg("cd_span", 0) & DVK_CD_SPAN_MASK);
  }
  fw_wr_ok(DVK_TONE_THR, tb_plusarg("tone_thr", 64));
  fw_wr_ok(DVK_SKEW, tb_plusarg("skew", 0));
  fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_START);
  tb_wait(tb_plusarg("adc_delay", 0));
  tb_adc(TB_ADC_FILE, 0);

  // a second ACQ_START while beats are in the pipeline
  if (restart_at) {
    if (restart_at > tb_query(TB_Q_CLOCK)) tb_wait(restart_at - tb_query(TB_Q_CLOCK));
    fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_START);
  }

  while (!tb_query(TB_Q_ADC_EOF)) {
    status = fw_rd_ok(DVK_STATUS);
    if (DVK_STATUS_STATE(status) != last_state) {
      tb_note("clock %u: %s", tb_query(TB_Q_CLOCK), fw_state_name(DVK_STATUS_STATE(status)));
      last_state = DVK_STATUS_STATE(status);
    }
    tb_wait(256);
  }
  tb_wait(400);
}
