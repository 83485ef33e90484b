// The customer's bring-up sequence, as written, on a channel vector
#include "dvk_regs.h"
#include "tb_fw.h"

void fw_main(void) {
  uint32_t snr, fo, cd, slips, status, polls = 0;
  uint32_t build = dvk_rd(DVK_BUILD);

  tb_adc(TB_ADC_FILE, 0);
  tb_set(TB_S_MOD, MOD_64QAM);
  tb_wait(1);

  dvk_wr(MODE, MOD_64QAM | PILOTS_ON);
  TB_EXPECT(tb_apb_status() == TB_APB_OK || !(build & DVK_BUILD_QAM64), "MODE write refused");
  dvk_wr(CD_CTRL, CD_SCAN);
  TB_EXPECT((tb_apb_status() == TB_APB_OK) == ((build & DVK_BUILD_CDC) != 0), "CD_CTRL write status %d",
            tb_apb_status());
  dvk_wr(ACQ_CTRL, ACQ_START);
  TB_EXPECT(tb_apb_status() == TB_APB_OK, "ACQ_START refused");
  while (!(dvk_rd(STATUS) & LOCKED)) polls++;
  snr = dvk_rd(SNR_EST); fo = dvk_rd(FO_EST); cd = dvk_rd(CD_EST); slips = dvk_rd(SLIP_CNT);

  status = dvk_rd(STATUS);
  tb_note("LOCKED after %u STATUS polls, clock %u, ADC beat %u", polls, tb_query(TB_Q_CLOCK), tb_query(TB_Q_ADC_BEATS));
  tb_note("SNR_EST X %.2f dB Y %.2f dB, FO_EST %d (%.1f MHz), CD_EST %d, SLIP_CNT %u", DVK_SNR_X(snr) / 256.0,
          DVK_SNR_Y(snr) / 256.0, (int32_t)fo, (int32_t)fo * 38.4e3 / 1048576.0, (int32_t)cd, slips);

  // The STATUS poll that saw LOCKED latched the set, so these are the values
  // of the first latch in LOCKED. SNR_EST has no limit against the channel
  // here, only its formula, which the scoreboard checks where it runs, so each
  // half must be a word the formula gives (-3,001 to 25,145) and not the
  // no-signal word.
  TB_EXPECT(DVK_SNR_X(snr) >= -3001 && DVK_SNR_X(snr) <= 25145 && DVK_SNR_Y(snr) >= -3001 &&
                DVK_SNR_Y(snr) <= 25145,
            "SNR_EST %08x, expected both halves within -3,001 to 25,145 and not -32,768", snr);
  // counted apart from the firmware errors, so that the LLR check still runs
  if (slips != 0) tb_check_failed("fw_customer.no_slip", "SLIP_CNT %u at LOCKED, the channel has no phase jump", slips);
  {
    // a scan win lies within 2 symbols (16 LSB) of the channel's span
    int32_t expect = (int32_t)tb_plusarg("cd_eighths", 0);
    TB_EXPECT((int32_t)cd - expect <= 16 && (int32_t)cd - expect >= -16, "CD_EST %d, the channel's span gives %d",
              (int32_t)cd, expect);
  }
  {
    double expect = (int32_t)tb_plusarg("fo_khz", 0) * 1e3 * 1048576.0 / 38.4e9;
    double error = (int32_t)fo - expect;
    TB_EXPECT(error <= 600 && error >= -600, "FO_EST %d, the channel's offset gives %.0f, 600 allowed", (int32_t)fo,
              expect);
  }
  TB_EXPECT(status & LOCKED, "LOCKED lost right after lock: %08x", status);
}
