// Decision-quality rules of the sequencer on a channel vector, one rule per +case
#include "fw_util.h"

#define CASE_ENTER_DD 0
#define CASE_ENTER_LOCKED 1
#define CASE_COLLAPSE_DD 2
#define CASE_COLLAPSE_LOCKED 3

static const char *case_names[] = {"entry into EQ_DD held", "entry into LOCKED held", "collapse in EQ_DD",
                                   "collapse in LOCKED"};

static uint32_t status, state = DVK_ST_IDLE, previous = DVK_ST_IDLE;
static uint32_t seen[16], sync_in_frame;

// One STATUS read. The read itself takes four clocks, so with no wait between
// polls no state of five clocks or more is missed.
static uint32_t poll(void) {
  status = fw_rd_ok(DVK_STATUS);
  if (DVK_STATUS_STATE(status) != state) {
    previous = state;
    state = DVK_STATUS_STATE(status);
    tb_note("clock %u, ADC beat %u: %s, cause %u", tb_query(TB_Q_CLOCK), tb_query(TB_Q_ADC_BEATS),
            fw_state_name(state), DVK_STATUS_CAUSE(status));
  }
  seen[state & 15]++;
  if (state == DVK_ST_FRAME && (status & DVK_STATUS_FRM_SYNC)) sync_in_frame++;
  return state;
}

static int wait_for(uint32_t target, uint32_t gap) {
  while (!tb_query(TB_Q_ADC_EOF)) {
    if (poll() == target) return 1;
    tb_wait(gap);
  }
  return 0;
}

// polls until the state leaves the one it is in
static int wait_leave(uint32_t gap) {
  uint32_t from = state;
  while (!tb_query(TB_Q_ADC_EOF)) {
    if (poll() != from) return 1;
    tb_wait(gap);
  }
  return 0;
}

// The measure may never reach the threshold: with DQ_ENTER at 0 no real
// measure passes, and the held state must time out to SIGNAL.
static void entry_held(uint32_t held) {
  uint32_t retries, ints;
  if (!wait_for(held, 16)) {
    tb_error("%s never reached", fw_state_name(held));
    return;
  }
  if (held == DVK_ST_EQ_DD) {
    fw_wr_ok(DVK_DQ_THR, DVK_DQ_THR_FIELD(0, 0xFFFF));
    fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_COMMIT);
    TB_EXPECT(poll() == DVK_ST_EQ_DD, "EQ_DD left before DQ_ENTER was lowered, STATUS %08x", status);
  }
  if (!wait_leave(0)) {
    tb_error("%s not left by the end of the vector", fw_state_name(held));
    return;
  }
  TB_EXPECT(state == DVK_ST_SIGNAL && DVK_STATUS_CAUSE(status) == DVK_CAUSE_TIMEOUT,
            "%s left for %s with cause %u, expected SIGNAL with cause TIMEOUT", fw_state_name(held),
            fw_state_name(state), DVK_STATUS_CAUSE(status));
  TB_EXPECT(previous == held, "SIGNAL entered from %s, expected %s", fw_state_name(previous), fw_state_name(held));
  TB_EXPECT(!seen[held + 1], "%s seen with DQ_ENTER at 0", fw_state_name(held + 1));
  if (held == DVK_ST_FRAME) {
    TB_EXPECT(sync_in_frame, "FRAME timed out without FRM_SYNC, so the measure held nothing");
  }
  retries = fw_rd_ok(DVK_RETRY_CNT);
  TB_EXPECT(retries == 1, "RETRY_CNT %u, expected 1", retries);
  ints = fw_rd_ok(DVK_INT_STATUS);
  TB_EXPECT((ints & DVK_INT_TIMEOUT) && !(ints & (DVK_INT_LOCK_GAINED | DVK_INT_QUALITY)),
            "INT_STATUS %08x, expected TIMEOUT without LOCK_GAINED or QUALITY", ints);
  TB_EXPECT(fw_rd_ok(DVK_DQ_CNT) == 0, "DQ_CNT counted a fall-back");
}

// Once in the state, DQ_COLLAPSE drops to 0, which every real measure
// exceeds, so the state must fall back to EQ_RDE after DQ_WIN clocks.
static void collapse(uint32_t from) {
  uint32_t ints, count, lost = from == DVK_ST_LOCKED ? DVK_INT_LOCK_LOST : 0;
  if (!wait_for(from, 16)) {
    tb_error("%s never reached", fw_state_name(from));
    return;
  }
  fw_wr_ok(DVK_INT_STATUS, DVK_INT_ALL);
  fw_wr_ok(DVK_DQ_THR, DVK_DQ_THR_FIELD(3072, 0));
  fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_COMMIT);
  if (!wait_leave(0)) {
    tb_error("%s not left by the end of the vector", fw_state_name(from));
    return;
  }
  TB_EXPECT(state == DVK_ST_EQ_RDE && DVK_STATUS_CAUSE(status) == DVK_CAUSE_QUALITY,
            "%s left for %s with cause %u, expected EQ_RDE with cause QUALITY", fw_state_name(from),
            fw_state_name(state), DVK_STATUS_CAUSE(status));
  TB_EXPECT(tb_query(TB_Q_IRQ) == 1, "irq low after the fall-back with every interrupt enabled");
  fw_wr_ok(DVK_DQ_THR, DVK_DQ_THR_FIELD(3072, 3584));
  fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_COMMIT);
  ints = fw_rd_ok(DVK_INT_STATUS);
  TB_EXPECT((ints & (DVK_INT_QUALITY | DVK_INT_LOCK_LOST | DVK_INT_TIMEOUT)) == (DVK_INT_QUALITY | lost),
            "INT_STATUS %08x after the fall-back from %s, expected QUALITY%s and no TIMEOUT", ints,
            fw_state_name(from), lost ? " and LOCK_LOST" : "");
  count = fw_rd_ok(DVK_DQ_CNT);
  TB_EXPECT(count == 1, "DQ_CNT %u after one fall-back, expected 1", count);

  // EQ_RDE runs its dwell and hands on to FRAME, with the cause kept
  TB_EXPECT(wait_for(DVK_ST_FRAME, 16), "FRAME not reached again after the fall-back");
  TB_EXPECT(previous == DVK_ST_EQ_RDE && DVK_STATUS_CAUSE(status) == DVK_CAUSE_QUALITY,
            "FRAME entered from %s with cause %u, expected EQ_RDE and cause QUALITY", fw_state_name(previous),
            DVK_STATUS_CAUSE(status));
  count = fw_rd_ok(DVK_DQ_CNT);
  TB_EXPECT(count == 0, "DQ_CNT %u after its read, expected 0", count);
}

void fw_main(void) {
  uint32_t which = tb_plusarg("case", CASE_ENTER_DD);
  uint32_t mod = tb_plusarg("mod", DVK_MOD_16QAM);

  // The scoreboard's model starts at R3, so the first transfer is set up after it.
  tb_wait(8);
  tb_set(TB_S_MOD, mod);
  TB_EXPECT(which <= CASE_COLLAPSE_LOCKED, "no case %u", which);
  if (which > CASE_COLLAPSE_LOCKED) return;
  tb_note("case %u: %s", which, case_names[which]);

  fw_wr_ok(DVK_MODE, mod | DVK_MODE_PILOTS_ON);
  if (fw_rd_ok(DVK_BUILD) & DVK_BUILD_CDC) fw_wr_ok(DVK_CD_CTRL, DVK_CD_MANUAL);
  if (tb_plusarg_str("tone_thr")) fw_wr_ok(DVK_TONE_THR, tb_plusarg("tone_thr", 0));
  fw_wr_ok(DVK_INT_ENABLE, DVK_INT_ALL);
  switch (which) {
    case CASE_ENTER_DD:
      fw_wr_ok(DVK_DQ_THR, DVK_DQ_THR_FIELD(0, 0xFFFF));
      fw_wr_ok(DVK_TIMEOUT_FRAME, tb_plusarg("frame_timeout", 3000));
      break;
    case CASE_ENTER_LOCKED:
      fw_wr_ok(DVK_TIMEOUT_EQ_DD, tb_plusarg("dd_timeout", 3000));
      break;
    default:
      fw_wr_ok(DVK_DQ_WIN, tb_plusarg("dq_win", 64));
      break;
  }
  fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_START);
  tb_adc(TB_ADC_FILE, 0);

  switch (which) {
    case CASE_ENTER_DD: entry_held(DVK_ST_FRAME); break;
    case CASE_ENTER_LOCKED: entry_held(DVK_ST_EQ_DD); break;
    case CASE_COLLAPSE_DD: collapse(DVK_ST_EQ_DD); break;
    default: collapse(DVK_ST_LOCKED); break;
  }
  tb_note("case %u done at clock %u, ADC beat %u", which, tb_query(TB_Q_CLOCK), tb_query(TB_Q_ADC_BEATS));
}
