// Sequencer transitions and fall-backs driven from the ports
#include "fw_util.h"

#define NOISE_RMS 40
#define SMALL_TIMEOUT 200

// poll STATUS until the state satisfies the wanted one or the clock budget ends
static uint32_t wait_state(uint32_t wanted, uint32_t budget, uint32_t *status_out) {
  uint32_t start = tb_query(TB_Q_CLOCK);
  uint32_t status;
  do {
    status = fw_rd_ok(DVK_STATUS);
    if (DVK_STATUS_STATE(status) == wanted) break;
  } while (tb_query(TB_Q_CLOCK) - start < budget);
  if (status_out) *status_out = status;
  return DVK_STATUS_STATE(status);
}

static uint32_t wait_status_bit(uint32_t bit, uint32_t level, uint32_t budget) {
  uint32_t start = tb_query(TB_Q_CLOCK);
  uint32_t status;
  do {
    status = fw_rd_ok(DVK_STATUS);
    if (((status & bit) != 0) == (level != 0)) return status;
  } while (tb_query(TB_Q_CLOCK) - start < budget);
  return status;
}

void fw_main(void) {
  uint32_t status, state, value, seen;
  int k;

  tb_set(TB_S_EXPECT_ERASED, 1);
  tb_set(TB_S_MOD, DVK_MOD_QPSK);
  fw_wr_ok(DVK_INT_STATUS, DVK_INT_ALL);

  // ACQ_START enters SIGNAL with cause NONE
  tb_adc(TB_ADC_ZERO, 0);
  fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_START);
  status = fw_rd_ok(DVK_STATUS);
  TB_EXPECT(DVK_STATUS_STATE(status) == DVK_ST_SIGNAL && DVK_STATUS_CAUSE(status) == DVK_CAUSE_NONE,
            "STATUS after ACQ_START = %08x, expected SIGNAL, cause NONE", status);

  // zero input: LOS stays up and SIGNAL holds until its timeout
  for (k = 0; k < 20; k++) {
    tb_wait(50);
    status = fw_rd_ok(DVK_STATUS);
    TB_EXPECT(DVK_STATUS_STATE(status) == DVK_ST_SIGNAL && (status & DVK_STATUS_LOS),
              "zero input, clock %u: STATUS %08x, expected SIGNAL with LOS", tb_query(TB_Q_CLOCK), status);
  }

  // signal returns: LOS clears, the FE settles and SIGNAL advances
  fw_wr_ok(DVK_INT_STATUS, DVK_INT_ALL);
  tb_adc(TB_ADC_NOISE, NOISE_RMS);
  status = wait_status_bit(DVK_STATUS_LOS, 0, 2000);
  TB_EXPECT(!(status & DVK_STATUS_LOS), "LOS still set 2000 clocks after the signal returned: %08x", status);
  state = wait_state(DVK_ST_TIMING, 2000, &status);
  TB_EXPECT(state == DVK_ST_TIMING, "SIGNAL did not advance to TIMING on a settled signal: STATUS %08x", status);
  TB_EXPECT(status & DVK_STATUS_FE_SETTLED, "left SIGNAL without FE_SETTLED: %08x", status);

  // state timeouts: every state falls back to SIGNAL and counts a retry
  fw_all_timeouts(SMALL_TIMEOUT);
  fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_START);
  (void)fw_rd_ok(DVK_RETRY_CNT);
  fw_wr_ok(DVK_INT_STATUS, DVK_INT_ALL);
  seen = 0;
  for (k = 0; k < 200; k++) {
    status = fw_rd_ok(DVK_STATUS);
    seen |= 1u << DVK_STATUS_STATE(status);
    TB_EXPECT(!(status & DVK_STATUS_LOCKED), "LOCKED on noise: %08x", status);
    tb_wait(17);
  }
  value = fw_rd_ok(DVK_RETRY_CNT);
  status = fw_rd_ok(DVK_STATUS);
  tb_note("timeouts of %u clocks: %u retries in about 4000 clocks, states seen %03x", SMALL_TIMEOUT, value, seen);
  TB_EXPECT(value > 0, "no retry counted with %u-clock timeouts", SMALL_TIMEOUT);
  TB_EXPECT(value <= 4000 / SMALL_TIMEOUT + 1, "%u retries is more than one per timeout", value);
  TB_EXPECT(seen & (1u << DVK_ST_SIGNAL), "SIGNAL never seen after timeouts");
  TB_EXPECT(seen & ~((1u << DVK_ST_SIGNAL) | (1u << DVK_ST_IDLE)), "never left SIGNAL");
  TB_EXPECT(status & DVK_STATUS_ERR_TIMEOUT, "ERR_TIMEOUT not set after timeouts: %08x", status);
  TB_EXPECT(fw_rd_ok(DVK_INT_STATUS) & DVK_INT_TIMEOUT, "INT_STATUS.TIMEOUT not set after timeouts");

  // a timeout leaves cause TIMEOUT
  if (value > 0) {
    TB_EXPECT(DVK_STATUS_CAUSE(status) == DVK_CAUSE_TIMEOUT, "CAUSE %u after timeouts, expected TIMEOUT",
              DVK_STATUS_CAUSE(status));
  }

  // LOS after SIGNAL: back to SIGNAL, cause LOS, LOS bit and interrupt
  fw_all_timeouts(DVK_TIME_MAX);
  fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_START);
  state = wait_state(DVK_ST_TIMING, 3000, &status);
  TB_EXPECT(state == DVK_ST_TIMING, "did not reach TIMING for the LOS case: %08x", status);
  fw_wr_ok(DVK_INT_STATUS, DVK_INT_ALL);
  fw_wr_ok(DVK_INT_ENABLE, DVK_INT_LOS);
  TB_EXPECT(tb_query(TB_Q_IRQ) == 0, "irq high before LOS");
  (void)fw_rd_ok(DVK_RETRY_CNT);
  tb_adc(TB_ADC_ZERO, 0);
  status = wait_status_bit(DVK_STATUS_LOS, 1, 2000);
  TB_EXPECT(status & DVK_STATUS_LOS, "no LOS 2000 clocks after the input went to zero: %08x", status);
  tb_wait(4);
  status = fw_rd_ok(DVK_STATUS);
  TB_EXPECT(DVK_STATUS_STATE(status) == DVK_ST_SIGNAL && DVK_STATUS_CAUSE(status) == DVK_CAUSE_LOS,
            "after LOS: STATUS %08x, expected SIGNAL, cause LOS", status);
  TB_EXPECT(fw_rd_ok(DVK_INT_STATUS) & DVK_INT_LOS, "INT_STATUS.LOS not set");
  TB_EXPECT(tb_query(TB_Q_IRQ) == 1, "irq low with LOS pending and enabled");
  TB_EXPECT(fw_rd_ok(DVK_RETRY_CNT) == 0, "LOS fall-back counted as a retry");
  for (k = 0; k < 10; k++) {
    tb_wait(100);
    status = fw_rd_ok(DVK_STATUS);
    TB_EXPECT(DVK_STATUS_STATE(status) == DVK_ST_SIGNAL, "LOS held, STATUS %08x, expected SIGNAL", status);
  }
  fw_wr_ok(DVK_INT_STATUS, DVK_INT_LOS);
  tb_wait(1);
  TB_EXPECT(tb_query(TB_Q_IRQ) == 0, "irq high after clearing INT_STATUS.LOS");
  fw_wr_ok(DVK_INT_ENABLE, 0);

  // ACQ_STOP goes to IDLE with cause STOP and stays there on a good signal
  tb_adc(TB_ADC_NOISE, NOISE_RMS);
  tb_wait(500);
  fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_STOP);
  status = fw_rd_ok(DVK_STATUS);
  TB_EXPECT(DVK_STATUS_STATE(status) == DVK_ST_IDLE && DVK_STATUS_CAUSE(status) == DVK_CAUSE_STOP,
            "after ACQ_STOP: STATUS %08x, expected IDLE, cause STOP", status);
  for (k = 0; k < 10; k++) {
    tb_wait(100);
    TB_EXPECT(fw_state() == DVK_ST_IDLE, "left IDLE without ACQ_START");
  }

  // the erasure check above is only worth something if LLRs came out
  TB_EXPECT(tb_query(TB_Q_BEATS) > 100, "only %u LLR beats in the whole test", tb_query(TB_Q_BEATS));
  tb_note("LLR beats %u, erased symbols %u, unerased %u", tb_query(TB_Q_BEATS), tb_query(TB_Q_ERASED),
          tb_query(TB_Q_UNERASED));
}
