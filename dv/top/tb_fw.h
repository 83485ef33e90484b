// Testbench services for firmware sequences run through DPI-C
#ifndef TB_FW_H
#define TB_FW_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// APB access status of the last dvk_wr or dvk_rd
#define TB_APB_OK 0
#define TB_APB_SLVERR 1
#define TB_APB_TIMEOUT 2

// ADC sources
#define TB_ADC_OFF 0
#define TB_ADC_ZERO 1
#define TB_ADC_NOISE 2
#define TB_ADC_FILE 3

// values read back with tb_query
#define TB_Q_IRQ 0
#define TB_Q_BEATS 1
#define TB_Q_ERASED 2
#define TB_Q_UNERASED 3
#define TB_Q_FRAME_STARTS 4
#define TB_Q_VIOLATIONS 5
#define TB_Q_CLOCK 6
#define TB_Q_PREADY 7
#define TB_Q_TVALID 8
#define TB_Q_ADC_BEATS 9
#define TB_Q_ADC_EOF 10
#define TB_Q_PREADY_HIGH 11
#define TB_Q_APB_WAITS 12
#define TB_Q_APB_DONE 13
#define TB_Q_APB_RDATA 14
#define TB_Q_CLIPS 15
#define TB_Q_MISMATCHES 19

// settings written with tb_set
#define TB_S_MOD 0
#define TB_S_EXPECT_ERASED 1
#define TB_S_CLEAR_STATS 2
#define TB_S_ADC_GAP 3
#define TB_S_ADC_REWIND 4

void dvk_wr(uint32_t addr, uint32_t data);
uint32_t dvk_rd(uint32_t addr);

int tb_apb_status(void);
void tb_apb_wait_limit(uint32_t clocks);
void tb_wait(uint32_t clocks);
void tb_rst(int level);
void tb_adc(int source, uint32_t amplitude);
uint32_t tb_query(int what);
void tb_set(int what, uint32_t value);
uint32_t tb_plusarg(const char *name, uint32_t fallback);
const char *tb_plusarg_str(const char *name);

// Snapshot tap entry as the scoreboard saw it after the last SNAP_CTRL START,
// in SNAP_DATA's format; -1 when the tap has not delivered that entry.
int tb_tap_word(uint32_t pol, uint32_t entry, uint32_t *word);

void tb_note(const char *format, ...);
void tb_error(const char *format, ...);
void tb_check_failed(const char *check, const char *format, ...);
int tb_errors(void);

#define TB_EXPECT(cond, ...) \
  do { \
    if (!(cond)) tb_error(__VA_ARGS__); \
  } while (0)

// entry point of every firmware sequence
void fw_main(void);

#ifdef __cplusplus
}
#endif

#endif
