// Acquisition on a channel vector with the reference model alongside
#include "fw_util.h"

static uint32_t slips, reseeds;

static void read_monitors(void) {
  fw_rd_ok(DVK_SNR_EST);
  fw_rd_ok(DVK_FO_EST);
  if (fw_rd_ok(DVK_BUILD) & DVK_BUILD_CDC) fw_rd_ok(DVK_CD_EST);
  slips += fw_rd_ok(DVK_SLIP_CNT);
  reseeds += fw_rd_ok(DVK_RESEED_CNT);
  fw_rd_ok(DVK_RETRY_CNT);
  for (uint32_t trib = 0; trib < 4; trib++) fw_rd_ok(DVK_CLIP_CNT(trib));
  fw_wr_ok(DVK_INT_STATUS, fw_rd_ok(DVK_INT_STATUS));
}

void fw_main(void) {
  uint32_t mod = tb_plusarg("mod", DVK_MOD_16QAM);
  uint32_t poll = tb_plusarg("poll", 256);
  // ADC beat by which LOCKED must be reached, and the slips that must be counted
  uint32_t lock_by = tb_plusarg("lock_by", 0);
  uint32_t slips_min = tb_plusarg("slips_min", 0);
  uint32_t build, status, last_state = DVK_ST_IDLE, polls = 0, locked_at = 0;

  // The scoreboard's model starts at R3, so the first transfer is set up after it.
  tb_wait(8);
  tb_set(TB_S_MOD, mod);
  build = fw_rd_ok(DVK_BUILD);

  fw_wr_ok(DVK_MODE, mod | DVK_MODE_PILOTS_ON);
  if (build & DVK_BUILD_CDC) {
    fw_wr_ok(DVK_CD_CTRL, DVK_CD_MANUAL);
    fw_wr_ok(DVK_CD_SPAN, tb_plusarg("cd_span", 0) & DVK_CD_SPAN_MASK);
  }
  if (tb_plusarg_str("tone_thr")) fw_wr_ok(DVK_TONE_THR, tb_plusarg("tone_thr", 0));
  if (tb_plusarg_str("eq_ctrl")) fw_wr_ok(DVK_EQ_CTRL, tb_plusarg("eq_ctrl", 0));
  fw_wr_ok(DVK_INT_ENABLE, DVK_INT_ALL);
  fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_START);
  tb_wait(tb_plusarg("adc_delay", 0));
  tb_adc(TB_ADC_FILE, 0);

  // STATUS every poll clocks, the monitors every fourth time
  while (!tb_query(TB_Q_ADC_EOF)) {
    status = fw_rd_ok(DVK_STATUS);
    if (DVK_STATUS_STATE(status) != last_state) {
      tb_note("clock %u, ADC beat %u: %s", tb_query(TB_Q_CLOCK), tb_query(TB_Q_ADC_BEATS),
              fw_state_name(DVK_STATUS_STATE(status)));
      last_state = DVK_STATUS_STATE(status);
    }
    if (!locked_at && (status & DVK_STATUS_LOCKED)) locked_at = tb_query(TB_Q_ADC_BEATS);
    if (++polls % 4 == 0) read_monitors();
    tb_wait(poll);
  }
  tb_wait(512);
  read_monitors();
  status = fw_rd_ok(DVK_STATUS);
  tb_note("end of vector: STATUS %08x (%s), %u LLR beats, %u unerased symbols, %u slips and %u re-seeds counted",
          status, fw_state_name(DVK_STATUS_STATE(status)), tb_query(TB_Q_BEATS), tb_query(TB_Q_UNERASED), slips,
          reseeds);
  if (lock_by) {
    TB_EXPECT(locked_at && locked_at <= lock_by, "LOCKED at ADC beat %u, required by beat %u (0: never)", locked_at,
              lock_by);
  }
  TB_EXPECT(slips >= slips_min, "SLIP_CNT summed to %u over the run, at least %u slips were injected", slips,
            slips_min);
}
