/* Dannevirke-DSP register map */
#ifndef DVK_REGS_H
#define DVK_REGS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* register accessors, provided by the platform (byte offsets from the APB base) */
void dvk_wr(uint32_t addr, uint32_t data);
uint32_t dvk_rd(uint32_t addr);

/* addresses */
#define DVK_BUILD 0x000u
#define DVK_STATUS 0x004u
#define DVK_ACQ_CTRL 0x008u
#define DVK_INT_STATUS 0x00Cu
#define DVK_INT_ENABLE 0x010u
#define DVK_MODE 0x020u
#define DVK_CD_CTRL 0x024u
#define DVK_CD_SPAN 0x028u
#define DVK_SKEW 0x02Cu
#define DVK_LOS_LEVEL 0x030u
#define DVK_TONE_THR 0x034u
#define DVK_FOE_LEN 0x038u
#define DVK_PA_LEN 0x03Cu
#define DVK_RDE_DWELL 0x040u
#define DVK_DD_DWELL 0x044u
#define DVK_EQ_CTRL 0x048u
#define DVK_DQ_THR 0x04Cu
#define DVK_DQ_WIN 0x050u
#define DVK_CPR_CTRL 0x054u
#define DVK_TIMEOUT(state) (0x080u + 4u * (uint32_t)(state))
#define DVK_TIMEOUT_SIGNAL 0x084u
#define DVK_TIMEOUT_CD_SCAN 0x088u
#define DVK_TIMEOUT_TIMING 0x08Cu
#define DVK_TIMEOUT_EQ_CMA 0x090u
#define DVK_TIMEOUT_FO_COARSE 0x094u
#define DVK_TIMEOUT_EQ_RDE 0x098u
#define DVK_TIMEOUT_FRAME 0x09Cu
#define DVK_TIMEOUT_EQ_DD 0x0A0u
#define DVK_SNR_EST 0x100u
#define DVK_FO_EST 0x104u
#define DVK_CD_EST 0x108u
#define DVK_DGD_EST 0x10Cu
#define DVK_SLIP_CNT 0x110u
#define DVK_RETRY_CNT 0x114u
#define DVK_RESEED_CNT 0x118u
#define DVK_DQ_CNT 0x11Cu
#define DVK_CLIP_CNT(trib) (0x120u + 4u * (uint32_t)(trib))
#define DVK_CLIP_CNT_XI 0x120u
#define DVK_CLIP_CNT_XQ 0x124u
#define DVK_CLIP_CNT_YI 0x128u
#define DVK_CLIP_CNT_YQ 0x12Cu

/* snapshot buffer, only in a build with BUILD.SNAP set (PSLVERR otherwise) */
#define DVK_SNAP_CTRL 0x200u
#define DVK_SNAP_ADDR 0x204u
#define DVK_SNAP_DATA 0x208u

/* BUILD */
#define DVK_BUILD_SPC(v) ((v) & 0xFFu)
#define DVK_BUILD_NFFT(v) (((v) >> 8) & 0xFFFFu)
#define DVK_BUILD_CDC (1u << 24)
#define DVK_BUILD_QAM64 (1u << 25)
#define DVK_BUILD_SNAP (1u << 26)
#define DVK_BUILD_DGD (1u << 27)

/* STATUS */
#define DVK_STATUS_LOCKED (1u << 0)
#define DVK_STATUS_LOS (1u << 1)
#define DVK_STATUS_FE_SETTLED (1u << 2)
#define DVK_STATUS_TIM_LOCK (1u << 3)
#define DVK_STATUS_EQ_CONV (1u << 4)
#define DVK_STATUS_FRM_SYNC (1u << 5)
#define DVK_STATUS_TAP_LIMIT (1u << 6)
#define DVK_STATUS_STATE(v) (((v) >> 8) & 0xFu)
#define DVK_STATUS_CAUSE(v) (((v) >> 12) & 0xFu)
#define DVK_STATUS_ERR_GB_OVF (1u << 16)
#define DVK_STATUS_ERR_CD_FAIL (1u << 17)
#define DVK_STATUS_ERR_TIMEOUT (1u << 18)
#define DVK_STATUS_ERR_TIM_LOSS (1u << 19)
#define DVK_STATUS_ERR_FRM_LOSS (1u << 20)
#define DVK_STATUS_PA_X (1u << 24)
#define DVK_STATUS_PA_Y (1u << 25)

/* sequencer states (STATUS.STATE) */
#define DVK_ST_IDLE 0u
#define DVK_ST_SIGNAL 1u
#define DVK_ST_CD_SCAN 2u
#define DVK_ST_TIMING 3u
#define DVK_ST_EQ_CMA 4u
#define DVK_ST_FO_COARSE 5u
#define DVK_ST_EQ_RDE 6u
#define DVK_ST_FRAME 7u
#define DVK_ST_EQ_DD 8u
#define DVK_ST_LOCKED 9u

/* fall-back causes (STATUS.CAUSE) */
#define DVK_CAUSE_NONE 0u
#define DVK_CAUSE_TIMEOUT 1u
#define DVK_CAUSE_LOS 2u
#define DVK_CAUSE_TIMING 3u
#define DVK_CAUSE_OVERFLOW 4u
#define DVK_CAUSE_FRAME 5u
#define DVK_CAUSE_CD_FAIL 6u
#define DVK_CAUSE_STOP 7u
#define DVK_CAUSE_QUALITY 8u

/* ACQ_CTRL */
#define DVK_ACQ_START (1u << 0)
#define DVK_ACQ_STOP (1u << 1)
#define DVK_ACQ_COMMIT (1u << 2)
#define DVK_ACQ_MON_LATCH (1u << 3)

/* INT_STATUS and INT_ENABLE */
#define DVK_INT_LOS (1u << 0)
#define DVK_INT_LOCK_GAINED (1u << 1)
#define DVK_INT_LOCK_LOST (1u << 2)
#define DVK_INT_GB_OVF (1u << 3)
#define DVK_INT_CD_FAIL (1u << 4)
#define DVK_INT_TIMEOUT (1u << 5)
#define DVK_INT_FRM_LOSS (1u << 6)
#define DVK_INT_SLIP (1u << 7)
#define DVK_INT_TIM_LOSS (1u << 8)
#define DVK_INT_DEGEN (1u << 9)
#define DVK_INT_TAP_LIMIT (1u << 10)
#define DVK_INT_QUALITY (1u << 11)
#define DVK_INT_ALL 0xFFFu

/* MODE */
#define DVK_MOD_QPSK 0x0u
#define DVK_MOD_16QAM 0x1u
#define DVK_MOD_64QAM 0x2u
#define DVK_MODE_MOD(v) ((v) & 0x3u)
#define DVK_MODE_PILOTS_ON (1u << 4)

/* CD_CTRL */
#define DVK_CD_MANUAL 0x0u
#define DVK_CD_HELD 0x1u
#define DVK_CD_SCAN 0x2u
#define DVK_CD_MODE(v) ((v) & 0x3u)
#define DVK_CD_SCAN_RANGE(sym) (((uint32_t)(sym) & 0xFFu) << 8) /* whole symbols, 0 for the limit */
#define DVK_CD_RANGE(v) (((v) >> 8) & 0xFFu)

/* EQ_CTRL, all set after reset */
#define DVK_EQ_RECENTRE_EN (1u << 0)
#define DVK_EQ_RESEED_EN (1u << 1)
#define DVK_EQ_TRACK_EN (1u << 2)

/* DQ_THR and DQ_WIN: decision-quality measure, 4096 per D^2 */
#define DVK_DQ_ONE 4096u
#define DVK_DQ_THR_FIELD(enter, collapse) (((uint32_t)(enter) & 0xFFFFu) | (((uint32_t)(collapse) & 0xFFFFu) << 16))
#define DVK_DQ_ENTER(v) ((v) & 0xFFFFu)
#define DVK_DQ_COLLAPSE(v) (((v) >> 16) & 0xFFFFu)

/* CPR_CTRL */
#define DVK_CPR_WJ_EN (1u << 0)
#define DVK_CPR_WJ_THR(phases) (((uint32_t)(phases) & 0x1Fu) << 8)

/* CD_SPAN and CD_EST: signed, 1/8 symbol, 12 bits, CD_EST clamped to +-1023 */
#define DVK_CD_EST_MAX 1023
#define DVK_CD_SPAN_MASK 0xFFFu

/* SKEW: signed samples, -8 to +8 per tributary */
#define DVK_SKEW_FIELD(xi, xq, yi, yq)                                  \
  ((((uint32_t)(xi) & 0x1Fu) << 0) | (((uint32_t)(xq) & 0x1Fu) << 8) |  \
   (((uint32_t)(yi) & 0x1Fu) << 16) | (((uint32_t)(yq) & 0x1Fu) << 24))

/* dwells and timeouts: clocks, 20 bits */
#define DVK_TIME_MAX 0xFFFFFu

/* SNR_EST: Es/N0, signed dB with 8 fractional bits per polarization */
#define DVK_SNR_X(v) ((int16_t)((v) & 0xFFFFu))
#define DVK_SNR_Y(v) ((int16_t)(((v) >> 16) & 0xFFFFu))
#define DVK_SNR_NONE (-32768) /* signal power not above the noise */

/* FO_EST: signed, symbol rate / 2^20 per LSB */
#define DVK_FO_EST_FRAC_BITS 20

/* DGD_EST: unsigned symbols with 8 fractional bits */
#define DVK_DGD_FRAC_BITS 8
#define DVK_DGD(v) ((v) & 0xFFFFu)

/* SNAP_CTRL */
#define DVK_SNAP_SRC_FE 0x0u
#define DVK_SNAP_SRC_MEQ 0x1u
#define DVK_SNAP_SRC_CPR 0x2u
#define DVK_SNAP_SRC(v) ((v) & 0x3u)
#define DVK_SNAP_TRIG_LOCK (1u << 4)
#define DVK_SNAP_TRIG_LOS (1u << 5)
#define DVK_SNAP_START (1u << 8)
#define DVK_SNAP_ARMED (1u << 16)
#define DVK_SNAP_BUSY (1u << 17)
#define DVK_SNAP_DONE (1u << 18)

/* SNAP_ADDR and SNAP_DATA: 4,096 entries per polarization, X first */
#define DVK_SNAP_ENTRIES 4096u
#define DVK_SNAP_ADDR_Y (1u << 12)
#define DVK_SNAP_I(v) ((int16_t)((v) & 0xFFFFu))
#define DVK_SNAP_Q(v) ((int16_t)(((v) >> 16) & 0xFFFFu))

/* the customer's names */
#ifndef DVK_NO_SHORT_NAMES
#define MODE DVK_MODE
#define CD_CTRL DVK_CD_CTRL
#define ACQ_CTRL DVK_ACQ_CTRL
#define STATUS DVK_STATUS
#define SNR_EST DVK_SNR_EST
#define FO_EST DVK_FO_EST
#define CD_EST DVK_CD_EST
#define DGD_EST DVK_DGD_EST
#define SLIP_CNT DVK_SLIP_CNT
#define MOD_QPSK DVK_MOD_QPSK
#define MOD_16QAM DVK_MOD_16QAM
#define MOD_64QAM DVK_MOD_64QAM
#define PILOTS_ON DVK_MODE_PILOTS_ON
#define CD_MANUAL DVK_CD_MANUAL
#define CD_HELD DVK_CD_HELD
#define CD_SCAN DVK_CD_SCAN
#define ACQ_START DVK_ACQ_START
#define ACQ_STOP DVK_ACQ_STOP
#define COMMIT DVK_ACQ_COMMIT
#define MON_LATCH DVK_ACQ_MON_LATCH
#define LOCKED DVK_STATUS_LOCKED
#endif

#ifdef __cplusplus
}
#endif

#endif
