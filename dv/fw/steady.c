// Acquisition on a steady channel, with LOCKED watched in STATUS and INT_STATUS
#include "fw_util.h"

void fw_main(void) {
  uint32_t mod = tb_plusarg("mod", DVK_MOD_16QAM);
  uint32_t poll = tb_plusarg("poll", 64);
  uint32_t status, events, state, last_state = DVK_ST_IDLE;
  uint32_t locked_clock = 0, gained = 0, locked_polls = 0, unlocked_polls = 0, lock_events = 0;

  // The ADC runs from reset. The scoreboard's model starts at R3, so the
  // first transfer waits until it has.
  tb_adc(TB_ADC_FILE, 0);
  tb_set(TB_S_MOD, mod);
  tb_wait(8);

  fw_wr_ok(DVK_MODE, mod);
  fw_wr_ok(DVK_RDE_DWELL, tb_plusarg("rde_dwell", 256));
  fw_wr_ok(DVK_DD_DWELL, tb_plusarg("dd_dwell", 256));
  fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_START);

  while (!tb_query(TB_Q_ADC_EOF)) {
    status = fw_rd_ok(DVK_STATUS);
    state = DVK_STATUS_STATE(status);
    if (state != last_state) {
      tb_note("clock %u, ADC beat %u, LLR beat %u: %s", tb_query(TB_Q_CLOCK), tb_query(TB_Q_ADC_BEATS),
              tb_query(TB_Q_BEATS), fw_state_name(DVK_STATUS_STATE(status)));
      last_state = state;
    }

    // first LOCKED: LOCK_GAINED must be set, then every event is cleared
    if (!locked_clock && state == DVK_ST_LOCKED) {
      locked_clock = tb_query(TB_Q_CLOCK);
      events = fw_rd_ok(DVK_INT_STATUS);
      tb_note("LOCKED seen at clock %u, LLR beat %u, STATUS %08x, INT_STATUS %03x", locked_clock,
              tb_query(TB_Q_BEATS), status, events);
      gained = (events & DVK_INT_LOCK_GAINED) && (status & DVK_STATUS_LOCKED);
      fw_wr_ok(DVK_INT_STATUS, events);
    } else if (locked_clock) {
      if (state == DVK_ST_LOCKED && (status & DVK_STATUS_LOCKED)) {
        locked_polls++;
      } else {
        if (!unlocked_polls) tb_note("clock %u: STATUS %08x (%s) after LOCKED", tb_query(TB_Q_CLOCK), status,
                                     fw_state_name(DVK_STATUS_STATE(status)));
        unlocked_polls++;
      }
      events = fw_rd_ok(DVK_INT_STATUS);
      if (events & (DVK_INT_LOCK_LOST | DVK_INT_LOCK_GAINED)) {
        tb_note("clock %u: INT_STATUS %03x after LOCKED", tb_query(TB_Q_CLOCK), events);
        lock_events++;
      }
      if (events) fw_wr_ok(DVK_INT_STATUS, events);
    }
    tb_wait(poll);
  }

  // the last LLR beats drain
  tb_wait(512);
  status = fw_rd_ok(DVK_STATUS);
  events = fw_rd_ok(DVK_INT_STATUS);
  if (locked_clock && (events & (DVK_INT_LOCK_LOST | DVK_INT_LOCK_GAINED))) lock_events++;
  if (locked_clock && DVK_STATUS_STATE(status) != DVK_ST_LOCKED) unlocked_polls++;
  tb_note("end of vector: clock %u, STATUS %08x (%s), INT_STATUS %03x, LOCKED from clock %u, %u reads in LOCKED, "
          "%u reads out of LOCKED, LOCK_GAINED %s at LOCKED, %u lock events after it, %u LLR beats",
          tb_query(TB_Q_CLOCK), status, fw_state_name(DVK_STATUS_STATE(status)), events, locked_clock, locked_polls,
          unlocked_polls, gained ? "set" : "clear", lock_events, tb_query(TB_Q_BEATS));
}
