// Reset in mid-traffic, from a random initial state
#include "fw_util.h"

#define ROUNDS 6

static void first_access(int round) {
  uint32_t release, value;
  tb_rst(1);
  release = tb_query(TB_Q_CLOCK);
  if (round % 2 == 0) {
    value = dvk_rd(DVK_STATUS);
    TB_EXPECT(tb_apb_status() == TB_APB_OK && value == 0,
              "round %d: first STATUS read after reset = %08x status %d, expected 0 and OK", round, value,
              tb_apb_status());
  } else {
    dvk_wr(DVK_LOS_LEVEL, 0x0123u + (uint32_t)round);
    TB_EXPECT(tb_apb_status() == TB_APB_OK, "round %d: first write after reset status %d", round, tb_apb_status());
  }
  TB_EXPECT(tb_query(TB_Q_APB_DONE) - release == 5, "round %d: first access completed %u edges after release, expected 5",
            round, tb_query(TB_Q_APB_DONE) - release);
  if (round % 2 == 1) {
    value = fw_rd_ok(DVK_LOS_LEVEL);
    TB_EXPECT(value == 0x0123u + (uint32_t)round, "round %d: LOS_LEVEL written first after reset reads %08x", round,
              value);
    fw_wr_ok(DVK_LOS_LEVEL, 64);
  }
}

void fw_main(void) {
  uint32_t beats_before, beats_after, status, release, value;
  int round;

  // The testbench releases the power-on reset in this clock, from a random
  // initial state, so this read is set up in the clock ending at R0.
  release = tb_query(TB_Q_CLOCK);
  value = dvk_rd(DVK_STATUS);
  TB_EXPECT(tb_apb_status() == TB_APB_OK && value == 0, "first STATUS read after power-on = %08x status %d", value,
            tb_apb_status());
  TB_EXPECT(tb_query(TB_Q_APB_DONE) - release == 5,
            "first access after power-on completed %u edges after release, expected 5",
            tb_query(TB_Q_APB_DONE) - release);

  fw_seed(tb_plusarg("seed", 1) * 2654435761u);
  tb_set(TB_S_EXPECT_ERASED, 1);
  tb_adc(TB_ADC_NOISE, 40);

  for (round = 0; round < ROUNDS; round++) {
    // traffic: acquisition running on a signal that never locks
    fw_wr_ok(DVK_MODE, round % 3 == 2 && (fw_rd_ok(DVK_BUILD) & DVK_BUILD_QAM64) ? DVK_MOD_64QAM : (uint32_t)(round % 2));
    fw_all_timeouts(100 + fw_random(400));
    fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_START);
    tb_set(TB_S_MOD, DVK_MODE_MOD(fw_rd_ok(DVK_MODE)));
    beats_before = tb_query(TB_Q_BEATS);
    tb_wait(1500 + fw_random(2500));
    status = fw_rd_ok(DVK_STATUS);
    TB_EXPECT(!(status & DVK_STATUS_LOCKED), "round %d: LOCKED on noise", round);
    beats_after = tb_query(TB_Q_BEATS);
    TB_EXPECT(beats_after > beats_before, "round %d: no LLR beats in %s", round, fw_state_name(DVK_STATUS_STATE(status)));
    tb_note("round %d: %u LLR beats, state %s before reset", round, beats_after - beats_before,
            fw_state_name(DVK_STATUS_STATE(status)));

    // reset for one to four clocks, at a random phase of the traffic
    tb_wait(fw_random(8));
    tb_rst(0);
    uint32_t length = 1 + fw_random(4);
    for (uint32_t k = 0; k < length; k++) {
      tb_wait(1);
      TB_EXPECT(tb_query(TB_Q_PREADY) == 0, "round %d: PREADY high in reset", round);
    }
    first_access(round);

    status = fw_rd_ok(DVK_STATUS);
    TB_EXPECT(DVK_STATUS_STATE(status) == DVK_ST_IDLE && DVK_STATUS_CAUSE(status) == DVK_CAUSE_NONE &&
                  (status & 0x1F0000u) == 0,
              "round %d: STATUS %08x after reset, expected IDLE, no cause, no sticky error", round, status);
    TB_EXPECT(fw_rd_ok(DVK_MODE) == 0, "round %d: MODE not reset", round);
    TB_EXPECT(fw_rd_ok(DVK_RETRY_CNT) == 0, "round %d: RETRY_CNT not reset", round);
  }

  // the pipeline runs again after the last reset
  beats_before = tb_query(TB_Q_BEATS);
  tb_wait(3000);
  TB_EXPECT(tb_query(TB_Q_BEATS) > beats_before, "no LLR beats after the last reset");
  TB_EXPECT(tb_query(TB_Q_UNERASED) == 0, "unerased LLRs without LOCKED");
}
