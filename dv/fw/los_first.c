// Acquisition through a loss of signal in the first attempt
#include "fw_util.h"

static const char *cause_name(uint32_t cause) {
  // lower case, because the test runner takes an upper-case time-out word for a hung run
  static const char *names[] = {"none",     "timeout", "los",  "timing", "overflow",
                                "frame",    "cd_fail", "stop", "quality"};
  return cause < 9 ? names[cause] : "?";
}

void fw_main(void) {
  uint32_t spc = tb_plusarg("spc", 8);
  uint32_t mod = tb_plusarg("mod", DVK_MOD_QPSK);
  uint32_t budget = (1u << 19) / spc;
  // clocks run after LOCKED for the LLR check
  uint32_t window = tb_plusarg("llr_window", 3 * 8192 / spc);
  uint32_t status, state, last_state = DVK_ST_IDLE, now, last_read = 0, gap = 0, step = 0;
  uint32_t los_at = 0, clear_at = 0, locked_at = 0, retries = 0, events = 0;
  const char *end;

  // The scoreboard's model starts at R3, so the first transfer is set up after it.
  tb_wait(8);
  tb_set(TB_S_MOD, mod);

  fw_wr_ok(DVK_MODE, mod);
  fw_wr_ok(DVK_RDE_DWELL, tb_plusarg("rde_dwell", 256));
  fw_wr_ok(DVK_DD_DWELL, tb_plusarg("dd_dwell", 256));
  fw_wr_ok(DVK_CD_CTRL, DVK_CD_MANUAL);
  fw_wr_ok(DVK_CD_SPAN, tb_plusarg("cd_span", 0) & DVK_CD_SPAN_MASK);
  fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_START);
  tb_adc(TB_ADC_FILE, 0);
  tb_note("clock %u: ACQ_START written and the ADC started, budget %u clocks from LOS clearing", tb_query(TB_Q_CLOCK),
          budget);

  // STATUS back to back, so that every clock below is known to a few clocks
  for (;;) {
    status = fw_rd_ok(DVK_STATUS);
    now = tb_query(TB_Q_CLOCK);
    step = last_read ? now - last_read : 0;
    if (step > gap) gap = step;
    last_read = now;
    state = DVK_STATUS_STATE(status);

    if (state != last_state) {
      tb_note("clock %u, ADC beat %u: %s", now, tb_query(TB_Q_ADC_BEATS), fw_state_name(state));
      if (state == DVK_ST_SIGNAL && last_state > DVK_ST_SIGNAL) {
        retries += fw_rd_ok(DVK_RETRY_CNT);
        tb_note("clock %u: back in SIGNAL with cause %s, RETRY_CNT %u so far", now,
                cause_name(DVK_STATUS_CAUSE(status)), retries);
      }
      last_state = state;
    }

    if (status & DVK_STATUS_LOS) {
      if (!los_at || clear_at) {
        tb_note("clock %u, ADC beat %u: STATUS.LOS set", now, tb_query(TB_Q_ADC_BEATS));
        los_at = now;
        clear_at = 0;
        locked_at = 0;
      }
    } else if (los_at && !clear_at) {
      clear_at = now;
      tb_note("clock %u, ADC beat %u: STATUS.LOS clear, %u clocks after the read before", now,
              tb_query(TB_Q_ADC_BEATS), step);
      events = fw_rd_ok(DVK_INT_STATUS);
      fw_wr_ok(DVK_INT_STATUS, events);
      tb_note("clock %u: INT_STATUS %03x after LOS cleared, LOS event %s", tb_query(TB_Q_CLOCK), events,
              events & DVK_INT_LOS ? "set" : "not set");
    }

    if (clear_at && !locked_at && (status & DVK_STATUS_LOCKED)) {
      locked_at = now;
      tb_note("clock %u: LOCKED %u clocks (%u symbols) after LOS cleared, %u clocks after the read before", now,
              now - clear_at, (now - clear_at) * spc, step);
    }

    if (locked_at && now - locked_at >= window) {
      end = "LLR window after LOCKED";
      break;
    }
    if (clear_at && !locked_at && now - clear_at > budget) {
      end = "budget spent without LOCKED";
      break;
    }
    if (tb_query(TB_Q_ADC_EOF)) {
      end = "end of vector";
      break;
    }
  }

  retries += fw_rd_ok(DVK_RETRY_CNT);
  status = fw_rd_ok(DVK_STATUS);
  tb_note("STATUS reads at most %u clocks apart", gap);
  tb_note("end at clock %u (%s): STATUS %08x (%s), cause %s, RETRY_CNT summed %u, %u LLR beats, %u unerased symbols",
          tb_query(TB_Q_CLOCK), end, status, fw_state_name(DVK_STATUS_STATE(status)),
          cause_name(DVK_STATUS_CAUSE(status)), retries, tb_query(TB_Q_BEATS), tb_query(TB_Q_UNERASED));
}
