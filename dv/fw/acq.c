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
  uint32_t adc_late = tb_plusarg("adc_late", 0);
  uint32_t budget = (1u << 19) / spc;
  uint32_t build, status, start, locked_at, lost_at, clear_at;

  // With +adc_late, for runs with the scoreboard, the first transfer waits
  // for the model to start at R3 and the ADC starts after ACQ_START, because
  // the design and the model part on beats that arrive in IDLE.
  if (adc_late)
    tb_wait(8);
  else
    tb_adc(TB_ADC_FILE, 0);
  tb_set(TB_S_MOD, mod);
  build = fw_rd_ok(DVK_BUILD);

  fw_wr_ok(DVK_MODE, mod | DVK_MODE_PILOTS_ON);
  if (build & DVK_BUILD_CDC) fw_wr_ok(DVK_CD_CTRL, cd_mode);
  fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_START);
  if (adc_late) tb_adc(TB_ADC_FILE, 0);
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
    // LOCKED can drop before the loss of signal (a frame loss), so the
    // sequence waits for LOS itself.
    if (!poll_until(DVK_STATUS_LOS, DVK_STATUS_LOS, &status)) {
      tb_error("the loss of signal never set LOS");
      return;
    }
    lost_at = beats_now();
    tb_note("LOS set at ADC beat %u, STATUS %08x (%s)", lost_at - start, status,
            fw_state_name(DVK_STATUS_STATE(status)));
    if (!poll_until(0xFu << 8, DVK_ST_SIGNAL << 8, &status)) {
      tb_error("no fall-back to SIGNAL after LOS");
      return;
    }
    TB_EXPECT(DVK_STATUS_CAUSE(status) == DVK_CAUSE_LOS, "fell back to SIGNAL with cause %u, expected LOS",
              DVK_STATUS_CAUSE(status));
    if (!poll_until(DVK_STATUS_LOS, 0, &status)) {
      tb_error("LOS never cleared");
      return;
    }
    clear_at = beats_now();
    tb_note("LOS cleared at ADC beat %u", clear_at - start);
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
