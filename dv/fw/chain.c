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

// One capture at the tap given by +snap_src, then the whole buffer read back.
// The scoreboard compares every read with the model, and each entry is also
// checked here against the tap stream that the scoreboard recorded.
static void snapshot_check(uint32_t src) {
  uint32_t ctrl, word, expected, missing = 0, wrong = 0, waited = 0;
  uint32_t beats = src == DVK_SNAP_SRC_FE ? 2048 / tb_plusarg("spc", 8) : 4096 / tb_plusarg("spc", 8);

  fw_wr_ok(DVK_SNAP_CTRL, DVK_SNAP_SRC(src) | DVK_SNAP_START);
  tb_note("clock %u: snapshot capture started at tap %u", tb_query(TB_Q_CLOCK), src);
  do {
    tb_wait(64);
    waited += 64;
    ctrl = fw_rd_ok(DVK_SNAP_CTRL);
  } while (!(ctrl & DVK_SNAP_DONE) && waited < 4 * beats + 1024);
  if (!(ctrl & DVK_SNAP_DONE) || (ctrl & DVK_SNAP_BUSY)) {
    tb_error("snapshot not done %u clocks after START: SNAP_CTRL %08x", waited, ctrl);
    return;
  }

  // back to back, because the read-out is the longest part of the test
  fw_wr_ok(DVK_SNAP_ADDR, 0);
  tb_wait(1);
  for (uint32_t pol = 0; pol < 2; pol++) {
    for (uint32_t entry = 0; entry < DVK_SNAP_ENTRIES; entry++) {
      word = dvk_rd(DVK_SNAP_DATA);
      TB_EXPECT(tb_apb_status() == TB_APB_OK, "SNAP_DATA read %u of polarization %u: status %d", entry, pol,
                tb_apb_status());
      if (tb_tap_word(pol, entry, &expected) != 0) {
        missing++;
      } else if (word != expected) {
        if (!wrong) tb_error("SNAP_DATA entry %u of polarization %u: %08x, the tap gave %08x", entry, pol, word,
                             expected);
        wrong++;
      }
    }
  }
  TB_EXPECT(fw_rd_ok(DVK_SNAP_ADDR) == 0, "SNAP_ADDR not back at 0 after 8,192 reads");
  TB_EXPECT(missing == 0, "the tap delivered %u entries fewer than the capture holds", missing);
  TB_EXPECT(wrong == 0, "%u snapshot entries differ from the tap stream", wrong);
  tb_note("clock %u: snapshot of tap %u read back, %u entries differ from the tap stream", tb_query(TB_Q_CLOCK), src,
          wrong);
}

void fw_main(void) {
  uint32_t mod = tb_plusarg("mod", DVK_MOD_16QAM);
  uint32_t poll = tb_plusarg("poll", 256);
  // ADC beat by which LOCKED must be reached, and the slips that must be counted
  uint32_t lock_by = tb_plusarg("lock_by", 0);
  uint32_t slips_min = tb_plusarg("slips_min", 0);
  uint32_t reseeds_min = tb_plusarg("reseeds_min", 0);
  // snapshot tap to capture at the first LOCKED, none without +snap_src
  const char *snap_src = tb_plusarg_str("snap_src");
  // +pa_status: STATUS.PA_X and PA_Y follow the CPR's mode tag (blind before FRAME, pilot-aided in LOCKED)
  uint32_t pa_status = tb_plusarg("pa_status", 0);
  uint32_t pa_early = 0, pa_locked = 0, pa_apart = 0, framed = 0, locked_reads = 0;
  uint32_t snapped = 0;
  // +restart_after: ACQ_START again that many clocks after each LOCKED
  uint32_t restart_after = tb_plusarg("restart_after", 0);
  uint32_t lock_clock = 0;
  uint32_t build, status, last_state = DVK_ST_IDLE, polls = 0, locked_at = 0;

  // The scoreboard's model starts at R3, so the first transfer is set up after it.
  tb_wait(8);
  tb_set(TB_S_MOD, mod);
  build = fw_rd_ok(DVK_BUILD);

  fw_wr_ok(DVK_MODE, mod | (tb_plusarg("pilots", 1) ? DVK_MODE_PILOTS_ON : 0));
  if (build & DVK_BUILD_CDC) {
    fw_wr_ok(DVK_CD_CTRL, DVK_CD_MANUAL);
    fw_wr_ok(DVK_CD_SPAN, tb_plusarg("cd_span", 0) & DVK_CD_SPAN_MASK);
  }
  if (tb_plusarg_str("tone_thr")) fw_wr_ok(DVK_TONE_THR, tb_plusarg("tone_thr", 0));
  if (tb_plusarg_str("skew")) fw_wr_ok(DVK_SKEW, tb_plusarg("skew", 0));
  if (tb_plusarg_str("rde_dwell")) fw_wr_ok(DVK_RDE_DWELL, tb_plusarg("rde_dwell", 0));
  if (tb_plusarg_str("dd_dwell")) fw_wr_ok(DVK_DD_DWELL, tb_plusarg("dd_dwell", 0));
  if (tb_plusarg_str("eq_ctrl")) fw_wr_ok(DVK_EQ_CTRL, tb_plusarg("eq_ctrl", 0));
  if (tb_plusarg_str("wj_thr")) fw_wr_ok(DVK_CPR_CTRL, DVK_CPR_WJ_EN | DVK_CPR_WJ_THR(tb_plusarg("wj_thr", 6)));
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
    if (DVK_STATUS_STATE(status) != DVK_ST_LOCKED) {
      lock_clock = 0;
    } else if (!lock_clock) {
      lock_clock = tb_query(TB_Q_CLOCK);
    } else if (restart_after && tb_query(TB_Q_CLOCK) - lock_clock >= restart_after) {
      tb_note("clock %u: ACQ_START after %u clocks in LOCKED", tb_query(TB_Q_CLOCK), restart_after);
      fw_wr_ok(DVK_ACQ_CTRL, DVK_ACQ_START);
      lock_clock = 0;
    }
    if (DVK_STATUS_STATE(status) >= DVK_ST_FRAME) framed = 1;
    if (!framed && (status & (DVK_STATUS_PA_X | DVK_STATUS_PA_Y))) pa_early++;
    if (!(status & DVK_STATUS_PA_X) != !(status & DVK_STATUS_PA_Y)) pa_apart++;
    if (DVK_STATUS_STATE(status) == DVK_ST_LOCKED) {
      locked_reads++;
      if ((status & DVK_STATUS_PA_X) && (status & DVK_STATUS_PA_Y)) pa_locked++;
    }
    if (locked_at && snap_src && !snapped) {
      TB_EXPECT(build & DVK_BUILD_SNAP, "+snap_src on a build without the snapshot buffer");
      if (build & DVK_BUILD_SNAP) snapshot_check(tb_plusarg("snap_src", 0));
      snapped = 1;
    }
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
  TB_EXPECT(!snap_src || snapped, "no snapshot taken, because LOCKED was never seen");
  if (pa_status) {
    tb_note("STATUS.PA_X and PA_Y: set in %u of %u reads in LOCKED, %u reads before FRAME with a bit set, %u reads "
            "with the two bits apart", pa_locked, locked_reads, pa_early, pa_apart);
    TB_EXPECT(pa_locked > 0 && pa_early == 0 && pa_apart == 0,
              "STATUS.PA_X/PA_Y: %u of %u LOCKED reads pilot-aided, %u set before FRAME, %u apart", pa_locked,
              locked_reads, pa_early, pa_apart);
  }
  TB_EXPECT(slips >= slips_min, "SLIP_CNT summed to %u over the run, at least %u slips were injected", slips,
            slips_min);
  TB_EXPECT(reseeds >= reseeds_min, "RESEED_CNT summed to %u over the run, at least %u re-seeds wanted", reseeds,
            reseeds_min);
  if (tb_plusarg_str("reseeds_max")) {
    TB_EXPECT(reseeds <= tb_plusarg("reseeds_max", 0), "RESEED_CNT summed to %u over the run, at most %u allowed",
              reseeds, tb_plusarg("reseeds_max", 0));
  }
}
