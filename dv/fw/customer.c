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
          DVK_SNR_Y(snr) / 256.0, (int32_t)fo, (int32_t)fo * 38.4e3 / 1048.576, (int32_t)cd, slips);

  // the STATUS poll latched the set, so the monitors hold lock-time values
  TB_EXPECT(DVK_SNR_X(snr) > 0 && DVK_SNR_Y(snr) > 0, "SNR_EST %08x after LOCKED, expected a latched positive SNR", snr);
  TB_EXPECT(DVK_SNR_X(snr) <= 12321 && DVK_SNR_Y(snr) <= 12321, "SNR_EST %08x above the largest word of 12,321",
            snr);
  TB_EXPECT(slips == 0, "SLIP_CNT %u, slip detection is not built", slips);
  TB_EXPECT(cd == 0, "CD_EST %d, expected 0 because the scan is not built and CD_SPAN is 0", (int32_t)cd);
  {
    double expect = (int32_t)tb_plusarg("fo_khz", 0) * 1e3 * 1048576.0 / 38.4e9;
    double error = (int32_t)fo - expect;
    TB_EXPECT(error < 2000 && error > -2000, "FO_EST %d, channel offset gives %.0f", (int32_t)fo, expect);
  }
  TB_EXPECT(status & LOCKED, "LOCKED lost right after lock: %08x", status);
}
