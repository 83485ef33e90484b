// Register map, access types, PSLVERR cases and meeting cases
#include "dvk_regs.h"
#include "tb_fw.h"

#define RO 0
#define RW 1
#define WO 2
#define W1C 3
#define RC 4
#define ABSENT 5

// features a register needs in the build
#define ANY 0
#define CDC 1
#define SNAP 2

struct reg {
  const char *name;
  uint32_t addr;
  int access;
  uint32_t mask;
  int feature;
};

static int spc, nfft, has_cdc, has_qam64, has_snap;

// The helpers leave one idle clock before each transfer, so PSEL drops
// between transfers. Back-to-back transfers are checked on their own.
#define APB_GAP 1u

static const struct reg regs[] = {
    {"BUILD", DVK_BUILD, RO, 0x0FFFFFFFu, 0},
    {"STATUS", DVK_STATUS, RO, 0x031FFF7Fu, 0},
    {"ACQ_CTRL", DVK_ACQ_CTRL, WO, 0, 0},
    {"INT_STATUS", DVK_INT_STATUS, W1C, DVK_INT_ALL, 0},
    {"INT_ENABLE", DVK_INT_ENABLE, RW, DVK_INT_ALL, 0},
    {"MODE", DVK_MODE, RW, 0x13u, 0},
    {"CD_CTRL", DVK_CD_CTRL, RW, 0xFF03u, 1},
    {"CD_SPAN", DVK_CD_SPAN, RW, 0xFFFu, 1},
    {"SKEW", DVK_SKEW, RW, 0x1F1F1F1Fu, 0},
    {"LOS_LEVEL", DVK_LOS_LEVEL, RW, 0xFFFFu, 0},
    {"TONE_THR", DVK_TONE_THR, RW, 0xFFFFu, 0},
    {"FOE_LEN", DVK_FOE_LEN, RW, 0xFu, 0},
    {"PA_LEN", DVK_PA_LEN, RW, 0xFu, 0},
    {"RDE_DWELL", DVK_RDE_DWELL, RW, 0xFFFFFu, 0},
    {"DD_DWELL", DVK_DD_DWELL, RW, 0xFFFFFu, 0},
    {"EQ_CTRL", DVK_EQ_CTRL, RW, 0x7u, 0},
    {"DQ_THR", DVK_DQ_THR, RW, 0xFFFFFFFFu, 0},
    {"DQ_WIN", DVK_DQ_WIN, RW, 0xFFFFFu, 0},
    {"CPR_CTRL", DVK_CPR_CTRL, RW, 0x1F01u, 0},
    {"TIMEOUT_SIGNAL", DVK_TIMEOUT_SIGNAL, RW, 0xFFFFFu, 0},
    {"TIMEOUT_CD_SCAN", DVK_TIMEOUT_CD_SCAN, RW, 0xFFFFFu, 1},
    {"TIMEOUT_TIMING", DVK_TIMEOUT_TIMING, RW, 0xFFFFFu, 0},
    {"TIMEOUT_EQ_CMA", DVK_TIMEOUT_EQ_CMA, RW, 0xFFFFFu, 0},
    {"TIMEOUT_FO_COARSE", DVK_TIMEOUT_FO_COARSE, RW, 0xFFFFFu, 0},
    {"TIMEOUT_EQ_RDE", DVK_TIMEOUT_EQ_RDE, RW, 0xFFFFFu, 0},
    {"TIMEOUT_FRAME", DVK_TIMEOUT_FRAME, RW, 0xFFFFFu, 0},
    {"TIMEOUT_EQ_DD", DVK_TIMEOUT_EQ_DD, RW, 0xFFFFFu, 0},
    {"SNR_EST", DVK_SNR_EST, RO, 0xFFFFFFFFu, 0},
    {"FO_EST", DVK_FO_EST, RO, 0xFFFFFFFFu, 0},
    {"CD_EST", DVK_CD_EST, RO, 0xFFFFFFFFu, 1},
    {"DGD_EST", DVK_DGD_EST, RO, 0xFFFFu, 0},
    {"SLIP_CNT", DVK_SLIP_CNT, RC, 0xFFFFFFFFu, 0},
    {"RETRY_CNT", DVK_RETRY_CNT, RC, 0xFFFFFFFFu, 0},
    {"RESEED_CNT", DVK_RESEED_CNT, RC, 0xFFFFFFFFu, 0},
    {"DQ_CNT", DVK_DQ_CNT, RC, 0xFFFFFFFFu, 0},
    {"CLIP_CNT_XI", DVK_CLIP_CNT_XI, RC, 0xFFFFFFFFu, 0},
    {"CLIP_CNT_XQ", DVK_CLIP_CNT_XQ, RC, 0xFFFFFFFFu, 0},
    {"CLIP_CNT_YI", DVK_CLIP_CNT_YI, RC, 0xFFFFFFFFu, 0},
    {"CLIP_CNT_YQ", DVK_CLIP_CNT_YQ, RC, 0xFFFFFFFFu, 0},
    {"SNAP_CTRL", DVK_SNAP_CTRL, RW, 0x00070033u, SNAP},
    {"SNAP_ADDR", DVK_SNAP_ADDR, RW, 0x1FFFu, SNAP},
    {"SNAP_DATA", DVK_SNAP_DATA, RO, 0xFFFFFFFFu, SNAP},
};

#define NREGS (sizeof(regs) / sizeof(regs[0]))

static uint32_t log2_of(uint32_t value) {
  uint32_t bits = 0;
  while (value > 1) {
    value >>= 1;
    bits++;
  }
  return bits;
}

// a quarter of a clean tone metric, N/2 for even log2 N and N for odd
static uint32_t tone_thr_reset(void) { return log2_of((uint32_t)nfft) % 2 ? (uint32_t)nfft : (uint32_t)nfft / 2; }

static uint32_t reset_value(const struct reg *r) {
  uint32_t scale = 64u / (uint32_t)spc;
  switch (r->addr) {
    case DVK_BUILD:
      return (uint32_t)spc | ((uint32_t)nfft << 8) | (has_cdc ? DVK_BUILD_CDC : 0) |
             (has_qam64 ? DVK_BUILD_QAM64 : 0) | (has_snap ? DVK_BUILD_SNAP : 0) | DVK_BUILD_DGD;
    case DVK_LOS_LEVEL: return 64;
    case DVK_TONE_THR: return tone_thr_reset();
    case DVK_FOE_LEN: return 7;
    case DVK_PA_LEN: return 8;
    case DVK_RDE_DWELL: return 256 * scale;
    case DVK_DD_DWELL: return 256 * scale;
    case DVK_EQ_CTRL: return DVK_EQ_RECENTRE_EN | DVK_EQ_RESEED_EN | DVK_EQ_TRACK_EN;
    case DVK_DQ_THR: return DVK_DQ_THR_FIELD(3072, 3584);
    case DVK_DQ_WIN: return 256 * scale;
    case DVK_CPR_CTRL: return DVK_CPR_WJ_EN | DVK_CPR_WJ_THR(has_qam64 ? 6 : 3);
    case DVK_TIMEOUT_SIGNAL: return 256 * scale;
    case DVK_TIMEOUT_CD_SCAN: return 6000 * scale;
    case DVK_TIMEOUT_TIMING: return 1024 * scale;
    case DVK_TIMEOUT_EQ_CMA: return 4096 * scale;
    case DVK_TIMEOUT_FO_COARSE: return 512 * scale > 2048 ? 512 * scale : 2048;
    case DVK_TIMEOUT_EQ_RDE: return 1024 * scale;
    case DVK_TIMEOUT_FRAME: return 768 * scale;
    case DVK_TIMEOUT_EQ_DD: return 1024 * scale;
    default: return 0;
  }
}

static int present(const struct reg *r) {
  if (r->feature == CDC) return has_cdc;
  if (r->feature == SNAP) return has_snap;
  return r->access != ABSENT;
}

// access helpers that check the APB timing of every transfer
static uint32_t rd(uint32_t addr) {
  tb_wait(APB_GAP);
  uint32_t value = dvk_rd(addr);
  TB_EXPECT(tb_apb_status() == TB_APB_OK, "read %03x: status %d, expected OK", addr, tb_apb_status());
  TB_EXPECT(tb_query(TB_Q_APB_WAITS) == 1, "read %03x: %u wait states, expected 1", addr,
            tb_query(TB_Q_APB_WAITS));
  return value;
}

static void wr(uint32_t addr, uint32_t data) {
  tb_wait(APB_GAP);
  dvk_wr(addr, data);
  TB_EXPECT(tb_apb_status() == TB_APB_OK, "write %03x: status %d, expected OK", addr, tb_apb_status());
  TB_EXPECT(tb_query(TB_Q_APB_RDATA) == 0, "write %03x: PRDATA %08x, expected 0", addr,
            tb_query(TB_Q_APB_RDATA));
}

static void expect_rd(uint32_t addr, uint32_t expect, const char *what) {
  uint32_t value = rd(addr);
  TB_EXPECT(value == expect, "%s: read %03x = %08x, expected %08x", what, addr, value, expect);
}

static void expect_slverr_rd(uint32_t addr, const char *what) {
  tb_wait(APB_GAP);
  uint32_t value = dvk_rd(addr);
  TB_EXPECT(tb_apb_status() == TB_APB_SLVERR, "%s: read %03x status %d, expected PSLVERR", what, addr,
            tb_apb_status());
  TB_EXPECT(value == 0, "%s: read %03x with PSLVERR returned %08x, expected 0", what, addr, value);
}

static void expect_slverr_wr(uint32_t addr, uint32_t data, const char *what) {
  tb_wait(APB_GAP);
  dvk_wr(addr, data);
  TB_EXPECT(tb_apb_status() == TB_APB_SLVERR, "%s: write %03x = %08x status %d, expected PSLVERR", what, addr,
            data, tb_apb_status());
  TB_EXPECT(tb_query(TB_Q_APB_RDATA) == 0, "%s: write %03x PRDATA %08x, expected 0", what, addr,
            tb_query(TB_Q_APB_RDATA));
}

static uint32_t action_edge(void) { return tb_query(TB_Q_APB_DONE) - 1; }

static void reset_block(void) {
  tb_rst(0);
  tb_wait(4);
  tb_rst(1);
  tb_wait(8);
}

// reset values, before anything latches or clears
static void check_reset_values(void) {
  unsigned i;

  // monitors read zero until the first latch, and STATUS reads latch
  expect_rd(DVK_SNR_EST, 0, "SNR_EST before any latch");
  expect_rd(DVK_FO_EST, 0, "FO_EST before any latch");
  if (has_cdc) expect_rd(DVK_CD_EST, 0, "CD_EST before any latch");
  expect_rd(DVK_DGD_EST, 0, "DGD_EST before any latch");

  for (i = 0; i < NREGS; i++) {
    const struct reg *r = &regs[i];
    if (!present(r)) continue;
    if (r->addr == DVK_STATUS || r->addr == DVK_INT_STATUS || r->addr == DVK_SNAP_DATA) continue;
    expect_rd(r->addr, reset_value(r), r->name);
  }

  // LOS leaves reset set in the FE, so its sampled copy rises after reset
  expect_rd(DVK_INT_STATUS, DVK_INT_LOS, "INT_STATUS after reset (LOS rising)");
  {
    uint32_t status = rd(DVK_STATUS);
    TB_EXPECT((status & ~(0x3Eu)) == 0, "STATUS after reset %08x, expected IDLE, no cause, no errors", status);
    TB_EXPECT(status & DVK_STATUS_LOS, "STATUS after reset %08x, expected LOS set", status);
  }

  // the STATUS read latched a live SNR pair that no superframe has changed
  // yet, because the ADC has been idle since reset
  expect_rd(DVK_SNR_EST, 0, "SNR_EST latched before any superframe");
  TB_EXPECT(tb_query(TB_Q_IRQ) == 0, "irq high after reset with INT_ENABLE clear");
}

// write patterns into every RW register and read them back
static void check_read_write(void) {
  static const uint32_t patterns[] = {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au};
  unsigned i, k;
  for (i = 0; i < NREGS; i++) {
    const struct reg *r = &regs[i];
    if (!present(r) || r->access != RW || r->addr == DVK_SNAP_CTRL) continue;
    for (k = 0; k < sizeof(patterns) / sizeof(patterns[0]); k++) {
      uint32_t data = patterns[k];
      // legal values only, the illegal ones are checked below
      if (r->addr == DVK_MODE) data &= ~0x3u;
      if (r->addr == DVK_CD_CTRL) data &= ~0x1u;
      if (r->addr == DVK_SKEW) data = (data & 0xE0E0E0E0u) | DVK_SKEW_FIELD(k, -(int)k, 8 - k, (int)k - 8);
      wr(r->addr, data);
      expect_rd(r->addr, data & r->mask, r->name);
    }
    wr(r->addr, reset_value(r));
  }

  // SNAP_CTRL: source, and triggers that arm; a write with no action bit disarms
  if (has_snap) {
    for (k = 0; k < 3; k++) {
      wr(DVK_SNAP_CTRL, k);
      expect_rd(DVK_SNAP_CTRL, k, "SNAP_CTRL source");
    }
    wr(DVK_SNAP_CTRL, DVK_SNAP_TRIG_LOCK | 1u);
    expect_rd(DVK_SNAP_CTRL, DVK_SNAP_TRIG_LOCK | DVK_SNAP_ARMED | 1u, "SNAP_CTRL armed on LOCK_LOST");
    wr(DVK_SNAP_CTRL, DVK_SNAP_TRIG_LOS);
    expect_rd(DVK_SNAP_CTRL, DVK_SNAP_TRIG_LOS | DVK_SNAP_ARMED, "SNAP_CTRL armed on LOS");
    wr(DVK_SNAP_CTRL, 0);
    expect_rd(DVK_SNAP_CTRL, 0, "SNAP_CTRL disarmed");
    expect_slverr_wr(DVK_SNAP_CTRL, 3u, "reserved snapshot source");
    expect_rd(DVK_SNAP_CTRL, 0, "SNAP_CTRL after refused write");
  }

  // every legal skew value of every tributary
  for (k = 0; k < 17; k++) {
    int value = (int)k - 8;
    uint32_t data = DVK_SKEW_FIELD(value, -value, value, -value);
    wr(DVK_SKEW, data);
    expect_rd(DVK_SKEW, data, "SKEW legal value");
  }
  wr(DVK_SKEW, 0);

  // INT_ENABLE drives irq from the pending LOS event
  wr(DVK_INT_ENABLE, DVK_INT_LOS);
  TB_EXPECT(tb_query(TB_Q_IRQ) == 1, "irq low with INT_STATUS.LOS and INT_ENABLE.LOS set");
  wr(DVK_INT_ENABLE, 0);
  tb_wait(1);
  TB_EXPECT(tb_query(TB_Q_IRQ) == 0, "irq high with INT_ENABLE clear");

  // W1C: writing 0 keeps the bit, writing 1 clears it
  wr(DVK_INT_STATUS, 0);
  expect_rd(DVK_INT_STATUS, DVK_INT_LOS, "INT_STATUS after writing 0");
  wr(DVK_INT_STATUS, DVK_INT_ALL & ~DVK_INT_LOS);
  expect_rd(DVK_INT_STATUS, DVK_INT_LOS, "INT_STATUS after clearing the other bits");
  wr(DVK_INT_STATUS, DVK_INT_LOS);
  expect_rd(DVK_INT_STATUS, 0, "INT_STATUS after W1C");

  // WO reads zero and RC counters start at zero
  wr(DVK_ACQ_CTRL, DVK_ACQ_MON_LATCH);
  expect_rd(DVK_ACQ_CTRL, 0, "ACQ_CTRL read");
}

// PSLVERR cases, each followed by a check that nothing changed
static void check_errors(void) {
  static const uint32_t holes[] = {0x014, 0x018, 0x01C, 0x058, 0x07C, 0x080, 0x0A4, 0x0FC,
                                   0x134, 0x130, 0x1FC, 0x20C, 0x400, 0xFFC};
  static const uint32_t unaligned[] = {0x001, 0x002, 0x003, 0x021, 0x032, 0x087, 0x101};
  unsigned i;

  wr(DVK_MODE, DVK_MOD_16QAM | DVK_MODE_PILOTS_ON);
  wr(DVK_LOS_LEVEL, 0x1234);

  for (i = 0; i < sizeof(holes) / sizeof(holes[0]); i++) {
    expect_slverr_rd(holes[i], "unmapped address");
    expect_slverr_wr(holes[i], 0xFFFFFFFFu, "unmapped address");
  }
  for (i = 0; i < sizeof(unaligned) / sizeof(unaligned[0]); i++) {
    expect_slverr_rd(unaligned[i], "unaligned address");
    expect_slverr_wr(unaligned[i], 0, "unaligned address");
  }
  expect_rd(DVK_MODE, DVK_MOD_16QAM | DVK_MODE_PILOTS_ON, "MODE after unaligned write");
  expect_rd(DVK_LOS_LEVEL, 0x1234, "LOS_LEVEL after unaligned write");

  // writes to read-only registers
  for (i = 0; i < NREGS; i++) {
    const struct reg *r = &regs[i];
    if (!present(r) || (r->access != RO && r->access != RC)) continue;
    expect_slverr_wr(r->addr, 0xFFFFFFFFu, "write to read-only");
  }
  expect_rd(DVK_BUILD, reset_value(&regs[0]), "BUILD after write");

  // built-out features
  for (i = 0; i < NREGS; i++) {
    const struct reg *r = &regs[i];
    if (present(r)) continue;
    expect_slverr_rd(r->addr, "absent feature");
    expect_slverr_wr(r->addr, 0x1, "absent feature");
  }

  // MODE values the build lacks
  expect_slverr_wr(DVK_MODE, 0x3, "reserved modulation");
  expect_slverr_wr(DVK_MODE, 0x3 | DVK_MODE_PILOTS_ON, "reserved modulation");
  if (!has_qam64) expect_slverr_wr(DVK_MODE, DVK_MOD_64QAM, "64QAM without 64QAM");
  expect_rd(DVK_MODE, DVK_MOD_16QAM | DVK_MODE_PILOTS_ON, "MODE after refused writes");
  if (has_qam64) {
    wr(DVK_MODE, DVK_MOD_64QAM);
    expect_rd(DVK_MODE, DVK_MOD_64QAM, "MODE 64QAM");
  }

  // CD_CTRL reserved mode
  if (has_cdc) {
    wr(DVK_CD_CTRL, DVK_CD_HELD);
    expect_slverr_wr(DVK_CD_CTRL, 0x3, "reserved CD_CTRL mode");
    expect_rd(DVK_CD_CTRL, DVK_CD_HELD, "CD_CTRL after refused write");
    wr(DVK_CD_CTRL, 0);
  }

  // SKEW fields outside -8 to +8, in each tributary
  wr(DVK_SKEW, DVK_SKEW_FIELD(1, 2, 3, 4));
  for (i = 0; i < 4; i++) {
    expect_slverr_wr(DVK_SKEW, 9u << (8 * i), "SKEW +9");
    expect_slverr_wr(DVK_SKEW, 0x17u << (8 * i), "SKEW -9");
    expect_slverr_wr(DVK_SKEW, 0x10u << (8 * i), "SKEW -16");
  }
  expect_rd(DVK_SKEW, DVK_SKEW_FIELD(1, 2, 3, 4), "SKEW after refused writes");
  wr(DVK_SKEW, 0);

  // ACQ_START with ACQ_STOP changes no state
  expect_slverr_wr(DVK_ACQ_CTRL, DVK_ACQ_START | DVK_ACQ_STOP, "ACQ_START with ACQ_STOP");
  {
    uint32_t status = rd(DVK_STATUS);
    TB_EXPECT(DVK_STATUS_STATE(status) == DVK_ST_IDLE && DVK_STATUS_CAUSE(status) == DVK_CAUSE_NONE,
              "STATUS %08x after refused ACQ_START|ACQ_STOP, expected IDLE and cause NONE", status);
  }

  wr(DVK_MODE, 0);
  wr(DVK_LOS_LEVEL, 64);
}

// first access after reset: takes effect at R3 and completes at R4
static void check_first_access(void) {
  uint32_t release, value;

  // a write during reset never completes and changes nothing
  tb_rst(0);
  tb_wait(3);
  tb_apb_wait_limit(20);
  dvk_wr(DVK_LOS_LEVEL, 0x4321);
  TB_EXPECT(tb_apb_status() == TB_APB_TIMEOUT, "write during reset completed with status %d", tb_apb_status());
  tb_apb_wait_limit(64);
  TB_EXPECT(tb_query(TB_Q_PREADY) == 0, "PREADY high in reset");

  // read in the clock rst_n rises
  tb_rst(1);
  release = tb_query(TB_Q_CLOCK);
  value = dvk_rd(DVK_STATUS);
  TB_EXPECT(tb_apb_status() == TB_APB_OK, "first read after reset: status %d", tb_apb_status());
  TB_EXPECT(value == 0, "first STATUS read after reset = %08x, expected 0", value);
  TB_EXPECT(tb_query(TB_Q_APB_DONE) - release == 5, "first read after reset completed %u edges after release, expected 5 (R4)",
            tb_query(TB_Q_APB_DONE) - release);
  expect_rd(DVK_LOS_LEVEL, 64, "LOS_LEVEL after a write during reset");

  // write in the clock rst_n rises
  tb_rst(0);
  tb_wait(2);
  tb_rst(1);
  release = tb_query(TB_Q_CLOCK);
  dvk_wr(DVK_TONE_THR, 0x0BEEu);
  TB_EXPECT(tb_apb_status() == TB_APB_OK, "first write after reset: status %d", tb_apb_status());
  TB_EXPECT(tb_query(TB_Q_APB_DONE) - release == 5, "first write after reset completed %u edges after release, expected 5 (R4)",
            tb_query(TB_Q_APB_DONE) - release);
  expect_rd(DVK_TONE_THR, 0x0BEEu, "TONE_THR written in the first access after reset");

  // a one-clock reset pulse clears configuration
  tb_rst(0);
  tb_wait(1);
  tb_rst(1);
  value = dvk_rd(DVK_TONE_THR);
  TB_EXPECT(tb_apb_status() == TB_APB_OK && value == tone_thr_reset(),
            "TONE_THR after a one-clock reset = %08x status %d, expected %08x", value, tb_apb_status(),
            tone_thr_reset());

  // an access that starts a few clocks after release
  for (uint32_t delay = 1; delay <= 4; delay++) {
    tb_rst(0);
    tb_wait(3);
    tb_rst(1);
    release = tb_query(TB_Q_CLOCK);
    tb_wait(delay);
    value = dvk_rd(DVK_TONE_THR);
    TB_EXPECT(tb_apb_status() == TB_APB_OK && value == tone_thr_reset(),
              "read %u clocks after release = %08x status %d, expected TONE_THR %08x", delay, value,
              tb_apb_status(), tone_thr_reset());
    uint32_t earliest = delay + 3 > 5 ? delay + 3 : 5;
    TB_EXPECT(tb_query(TB_Q_APB_DONE) - release == earliest, "read %u clocks after release completed at +%u, expected +%u",
              delay, tb_query(TB_Q_APB_DONE) - release, earliest);
  }
  tb_wait(8);
}

// Timeout events of SIGNAL with the ADC off arrive at A + k(T+2) after
// ACQ_START at action edge A, which gives exact edges to collide with.
#define SIGNAL_TIMEOUT 5u
#define PERIOD (SIGNAL_TIMEOUT + 2u)

static uint32_t start_timeouts(void) {
  wr(DVK_TIMEOUT_SIGNAL, SIGNAL_TIMEOUT);
  wr(DVK_ACQ_CTRL, DVK_ACQ_START);
  return action_edge();
}

static uint32_t events_between(uint32_t start, uint32_t first, uint32_t last) {
  // timeout edges e = start + k*PERIOD, k >= 1, with first <= e <= last
  uint32_t count = 0;
  for (uint32_t edge = start + PERIOD; edge <= last; edge += PERIOD)
    if (edge >= first) count++;
  return count;
}

static void check_meeting_cases(void) {
  uint32_t start, edge, value, previous, status;
  int k;

  tb_adc(TB_ADC_OFF, 0);
  wr(DVK_INT_STATUS, DVK_INT_ALL);
  (void)rd(DVK_RETRY_CNT);

  // counter read at the edge of an increment
  start = start_timeouts();
  previous = start;
  for (k = 0; k < 12; k++) {
    value = rd(DVK_RETRY_CNT);
    edge = action_edge();
    uint32_t expect = events_between(start, previous, edge - 1);
    TB_EXPECT(value == expect, "RETRY_CNT read at edge A+%u = %u, expected %u", edge - start, value, expect);
    previous = edge;
  }

  // INT_STATUS clear at the edge of a TIMEOUT event: the event wins
  for (k = 0; k < 12; k++) {
    wr(DVK_INT_STATUS, DVK_INT_TIMEOUT);
    uint32_t clear_edge = action_edge();
    value = rd(DVK_INT_STATUS);
    edge = action_edge();
    uint32_t expect = events_between(start, clear_edge, edge - 1) ? DVK_INT_TIMEOUT : 0;
    TB_EXPECT((value & DVK_INT_TIMEOUT) == expect, "INT_STATUS.TIMEOUT after a clear at A+%u, read at A+%u: %u, expected %u",
              clear_edge - start, edge - start, value & DVK_INT_TIMEOUT, expect);
  }

  // live STATUS around the first timeout edge of a fresh start: the read
  // returns the value of the clock before its action edge
  for (k = -1; k <= 1; k++) {
    start = start_timeouts();
    // the read's action edge is two clocks after its request
    uint32_t now = tb_query(TB_Q_APB_DONE);
    uint32_t target = start + PERIOD + (uint32_t)k;
    tb_wait(target - now - 2 - APB_GAP);
    status = rd(DVK_STATUS);
    edge = action_edge();
    TB_EXPECT(edge == target, "STATUS read landed at A+%u, aimed at A+%u", edge - start, target - start);
    uint32_t cause = edge > start + PERIOD ? DVK_CAUSE_TIMEOUT : DVK_CAUSE_NONE;
    TB_EXPECT(DVK_STATUS_STATE(status) == DVK_ST_SIGNAL && DVK_STATUS_CAUSE(status) == cause,
              "STATUS read at A+%u = %08x, expected SIGNAL, cause %u", edge - start, status, cause);
    TB_EXPECT(((status & DVK_STATUS_ERR_TIMEOUT) != 0) == (cause == DVK_CAUSE_TIMEOUT),
              "STATUS read at A+%u = %08x, ERR_TIMEOUT wrong", edge - start, status);
  }

  // ACQ_STOP at a timeout edge wins and drops the retry and the event
  start = start_timeouts();
  (void)rd(DVK_RETRY_CNT);
  previous = action_edge();
  wr(DVK_INT_STATUS, DVK_INT_ALL);
  {
    uint32_t now = tb_query(TB_Q_APB_DONE);
    uint32_t target = start + 4 * PERIOD;
    tb_wait(target - now - 2 - APB_GAP);
    wr(DVK_ACQ_CTRL, DVK_ACQ_STOP);
    edge = action_edge();
    TB_EXPECT(edge == target, "ACQ_STOP landed at A+%u, aimed at A+%u", edge - start, target - start);
    value = rd(DVK_RETRY_CNT);
    uint32_t expect = events_between(start, previous, edge - 1);
    TB_EXPECT(value == expect, "RETRY_CNT after ACQ_STOP at a timeout edge = %u, expected %u", value, expect);
    status = rd(DVK_STATUS);
    TB_EXPECT(DVK_STATUS_STATE(status) == DVK_ST_IDLE && DVK_STATUS_CAUSE(status) == DVK_CAUSE_STOP,
              "STATUS after ACQ_STOP at a timeout edge = %08x, expected IDLE, cause STOP", status);
  }

  // ACQ_START at a timeout edge wins: cause NONE, no retry, no sticky error
  start = start_timeouts();
  (void)rd(DVK_RETRY_CNT);
  previous = action_edge();
  {
    uint32_t now = tb_query(TB_Q_APB_DONE);
    uint32_t target = start + 2 * PERIOD + 1;
    tb_wait(target - now - 2 - APB_GAP);
    wr(DVK_INT_STATUS, DVK_INT_ALL);
    now = tb_query(TB_Q_APB_DONE);
    target = start + 3 * PERIOD;
    tb_wait(target - now - 2 - APB_GAP);
    wr(DVK_ACQ_CTRL, DVK_ACQ_START);
    edge = action_edge();
    TB_EXPECT(edge == target, "ACQ_START landed at A+%u, aimed at A+%u", edge - start, target - start);
    // the new start times out again at target + PERIOD, which the reads may see
    status = rd(DVK_STATUS);
    uint32_t later = events_between(target, 0, action_edge() - 1);
    TB_EXPECT(DVK_STATUS_STATE(status) == DVK_ST_SIGNAL &&
                  DVK_STATUS_CAUSE(status) == (later ? DVK_CAUSE_TIMEOUT : DVK_CAUSE_NONE) &&
                  ((status & DVK_STATUS_ERR_TIMEOUT) != 0) == (later != 0),
              "STATUS at A+%u after ACQ_START at timeout edge A+%u = %08x, expected SIGNAL, %s", action_edge() - start,
              target - start, status, later ? "cause TIMEOUT, ERR_TIMEOUT" : "cause NONE, no ERR_TIMEOUT");
    value = rd(DVK_INT_STATUS);
    later = events_between(target, 0, action_edge() - 1);
    TB_EXPECT(((value & DVK_INT_TIMEOUT) != 0) == (later != 0),
              "INT_STATUS %03x at A+%u after ACQ_START at timeout edge A+%u, TIMEOUT expected %s", value,
              action_edge() - start, target - start, later ? "set by the new start's timeout" : "clear");
    value = rd(DVK_RETRY_CNT);
    uint32_t expect = events_between(start, previous, target - 1) + events_between(target, 0, action_edge() - 1);
    TB_EXPECT(value == expect, "RETRY_CNT after ACQ_START at a timeout edge = %u, expected %u", value, expect);
  }

  // a shadow write after ACQ_START waits for COMMIT
  wr(DVK_ACQ_CTRL, DVK_ACQ_STOP);
  wr(DVK_TIMEOUT_SIGNAL, SIGNAL_TIMEOUT);
  wr(DVK_ACQ_CTRL, DVK_ACQ_START);
  wr(DVK_TIMEOUT_SIGNAL, 10);
  expect_rd(DVK_TIMEOUT_SIGNAL, 10, "TIMEOUT_SIGNAL shadow read-back");
  (void)rd(DVK_RETRY_CNT);
  tb_wait(7 * 24 - 3 - APB_GAP);
  value = rd(DVK_RETRY_CNT);
  TB_EXPECT(value == 24, "retries in 168 clocks with the shadow at 10 and the active timeout at 5: %u, expected 24",
            value);
  wr(DVK_ACQ_CTRL, DVK_ACQ_COMMIT);
  tb_wait(24);
  (void)rd(DVK_RETRY_CNT);
  tb_wait(12 * 14 - 3 - APB_GAP);
  value = rd(DVK_RETRY_CNT);
  TB_EXPECT(value == 14, "retries in 168 clocks after COMMIT of timeout 10: %u, expected 14", value);

  // irq follows INT_STATUS AND INT_ENABLE
  wr(DVK_INT_ENABLE, DVK_INT_TIMEOUT);
  tb_wait(2 * PERIOD);
  TB_EXPECT(tb_query(TB_Q_IRQ) == 1, "irq low with TIMEOUT pending and enabled");
  wr(DVK_ACQ_CTRL, DVK_ACQ_STOP);
  wr(DVK_INT_STATUS, DVK_INT_ALL);
  tb_wait(1);
  TB_EXPECT(tb_query(TB_Q_IRQ) == 0, "irq high after clearing INT_STATUS in IDLE");
  wr(DVK_INT_ENABLE, 0);
  wr(DVK_TIMEOUT_SIGNAL, 256u * 64u / (uint32_t)spc);
  wr(DVK_ACQ_CTRL, DVK_ACQ_COMMIT);
}

// clip counters against the codes the ADC model sent
static void check_clip_counters(void) {
  uint32_t sent[4], counted[4] = {0, 0, 0, 0};
  int round, t;
  for (t = 0; t < 4; t++) (void)rd(DVK_CLIP_CNT(t));
  for (t = 0; t < 4; t++) sent[t] = tb_query(TB_Q_CLIPS + t);
  for (round = 0; round < 3; round++) {
    tb_adc(TB_ADC_NOISE, 150);
    tb_wait(200);
    // counts read while beats still arrive, so reads meet increments
    for (t = 0; t < 4; t++) counted[t] += rd(DVK_CLIP_CNT(t));
  }
  tb_adc(TB_ADC_OFF, 0);
  tb_wait(64);
  for (t = 0; t < 4; t++) {
    counted[t] += rd(DVK_CLIP_CNT(t));
    uint32_t expect = tb_query(TB_Q_CLIPS + t) - sent[t];
    TB_EXPECT(counted[t] == expect && expect > 0, "CLIP_CNT tributary %d counted %u, ADC sent %u clipped codes", t,
              counted[t], expect);
    expect_rd(DVK_CLIP_CNT(t), 0, "CLIP_CNT after its read");
  }
  expect_rd(DVK_SLIP_CNT, 0, "SLIP_CNT");
}

// APB3 allows PSEL to stay high from one access phase into the next setup
static void expect_b2b(const char *what, uint32_t value, uint32_t expect) {
  int status = tb_apb_status();
  uint32_t waits = tb_query(TB_Q_APB_WAITS);
  TB_EXPECT(status == TB_APB_OK && waits == 1 && value == expect,
            "back-to-back %s: %08x status %d, %u wait states, expected %08x, OK, 1", what, value, status, waits,
            expect);
}

static void check_back_to_back(void) {
  uint32_t value, done;
  tb_wait(4);

  // Queries take no simulated time, so every transfer below starts its
  // setup phase in the clock after the previous completion.
  value = dvk_rd(DVK_BUILD);
  expect_b2b("BUILD read", value, reset_value(&regs[0]));
  done = tb_query(TB_Q_APB_DONE);
  value = dvk_rd(DVK_LOS_LEVEL);
  expect_b2b("LOS_LEVEL read", value, 64);
  TB_EXPECT(tb_query(TB_Q_APB_DONE) - done == 3, "back-to-back read completed %u clocks after the previous one",
            tb_query(TB_Q_APB_DONE) - done);
  dvk_wr(DVK_PA_LEN, 3);
  expect_b2b("PA_LEN write, PRDATA", tb_query(TB_Q_APB_RDATA), 0);
  value = dvk_rd(DVK_PA_LEN);
  expect_b2b("PA_LEN read after write", value, 3);
  value = dvk_rd(DVK_LOS_LEVEL);
  expect_b2b("LOS_LEVEL read after PA_LEN", value, 64);
  dvk_wr(DVK_PA_LEN, 8);
  tb_wait(4);
}

void fw_main(void) {
  spc = (int)tb_plusarg("spc", 8);
  nfft = (int)tb_plusarg("nfft", 32);
  has_cdc = (int)tb_plusarg("cdc", 1);
  has_qam64 = (int)tb_plusarg("qam64", 1);
  has_snap = (int)tb_plusarg("snap", 1);
  tb_note("regs: P=%d N=%d CDC=%d QAM64=%d", spc, nfft, has_cdc, has_qam64);

  check_first_access();
  reset_block();
  check_reset_values();
  check_read_write();
  check_errors();
  check_meeting_cases();
  check_clip_counters();
  check_back_to_back();
}
