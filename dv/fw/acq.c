// Acquisition and relock on a channel vector
#include "fw_util.h"

static uint32_t beats_now(void) { return tb_query(TB_Q_ADC_BEATS); }

// poll STATUS until (status & mask) == value or the vector runs out
static int poll_until(uint32_t mask, uint32_t value, uint32_t *status) {
  for (;;) {
    *status = fw_rd_ok(DVK_STATUS);
    if ((*status & mask) == value) return 1;
    if (tb_query(TB_Q_ADC_EOF)) return 0;
  }
}

void fw_main(void) {
  uint32_t spc = tb_plusarg("spc", 8);
  uint32_t mod = tb_plusarg("mod", DVK_MOD_64QAM);
  uint32_t cd_mode = tb_plusarg("cd_mode", DVK_CD_SCAN);
  uint32_t relock = tb_plusarg("relock", 0);
  uint32_t budget = (1u << 19) / spc;
  uint32_t build, status, start, locked_at, lost_at, clear_at;

  tb_adc(TB_ADC_FILE, 0);
  tb_set(TB_S_MOD, mod);
  build = fw_rd_ok(DVK_BUILD);

  fw_wr_ok(DVK_MODE, mod | DVK_MODE_PILOTS_ON);
  if (build & DVK_BUILD_CDC) fw_wr_ok(DVK_CD_CTRL, cd_mode);
  fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_START);
  start = beats_now();

  if (!poll_until(DVK_STATUS_LOCKED, DVK_STATUS_LOCKED, &status)) {
    tb_error("vector ended after %u ADC beats without LOCKED, last STATUS %08x (%s)", beats_now() - start, status,
             fw_state_name(DVK_STATUS_STATE(status)));
    return;
  }
  locked_at = beats_now();
  tb_note("LOCKED after %u ADC beats (%u symbols), budget %u beats", locked_at - start, (locked_at - start) * spc,
          budget);
  TB_EXPECT(locked_at - start <= budget, "lock took %u ADC beats, more than 2^19 symbols", locked_at - start);

  if (relock) {
    if (!poll_until(DVK_STATUS_LOCKED, 0, &status)) {
      tb_error("LOCKED never dropped during the loss of signal");
      return;
    }
    lost_at = beats_now();
    TB_EXPECT(DVK_STATUS_STATE(status) == DVK_ST_SIGNAL, "left LOCKED to %s, expected SIGNAL on LOS",
              fw_state_name(DVK_STATUS_STATE(status)));
    if (!poll_until(DVK_STATUS_LOS, 0, &status)) {
      tb_error("LOS never cleared");
      return;
    }
    clear_at = beats_now();
    tb_note("LOCKED lost at ADC beat %u, LOS cleared at %u", lost_at - start, clear_at - start);
    if (!poll_until(DVK_STATUS_LOCKED, DVK_STATUS_LOCKED, &status)) {
      tb_error("vector ended %u ADC beats after LOS cleared without relock, last STATUS %08x (%s)",
               beats_now() - clear_at, status, fw_state_name(DVK_STATUS_STATE(status)));
      return;
    }
    tb_note("relocked %u ADC beats (%u symbols) after LOS cleared", beats_now() - clear_at,
            (beats_now() - clear_at) * spc);
    TB_EXPECT(beats_now() - clear_at <= budget, "relock took more than 2^19 symbols");
  }

  // run out the vector for the LLR check
  while (!tb_query(TB_Q_ADC_EOF)) tb_wait(256);
  tb_wait(512);
  status = fw_rd_ok(DVK_STATUS);
  tb_note("end of vector: STATUS %08x (%s), SLIP_CNT %u", status, fw_state_name(DVK_STATUS_STATE(status)),
          fw_rd_ok(DVK_SLIP_CNT));
}
