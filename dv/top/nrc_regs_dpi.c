#include <string.h>

#include "nrc_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

struct nrc_reg_entry {
  const char *name;
  int offset;
  int stride;
  int count;
};

#define SCALAR(name, macro) {name, (int)(macro), 0, 1}
#define ARRAY(name, macro, count) {name, (int)(macro(0)), (int)(macro(1) - macro(0)), count}
#define NRC_XTC_TAP_LOWER(m) NRC_BEAM_XTC_TAP(0u, m)
#define NRC_XTC_TAP_UPPER(m) NRC_BEAM_XTC_TAP(1u, m)

static const struct nrc_reg_entry nrc_reg_table[] = {
    SCALAR("ID", NRC_ID_ADDR),
    SCALAR("BUILD", NRC_BUILD_ADDR),
    SCALAR("CTRL", NRC_CTRL_ADDR),
    SCALAR("IRQ_STATUS", NRC_IRQ_STATUS_ADDR),
    SCALAR("FE_CTRL", NRC_FE_CTRL_ADDR),
    SCALAR("FE_GAIN", NRC_FE_GAIN_ADDR),
    SCALAR("FE_DROPOUT", NRC_FE_DROPOUT_ADDR),
    SCALAR("FE_OFFTRACK", NRC_FE_OFFTRACK_ADDR),
    SCALAR("FE_DEFECT", NRC_FE_DEFECT_ADDR),
    SCALAR("FE_QUIET", NRC_FE_QUIET_ADDR),
    SCALAR("TIM_CTRL", NRC_TIM_CTRL_ADDR),
    SCALAR("TIM_GAIN", NRC_TIM_GAIN_ADDR),
    SCALAR("TIM_LOCK", NRC_TIM_LOCK_ADDR),
    SCALAR("TIM_TRACK", NRC_TIM_TRACK_ADDR),
    SCALAR("TIM_SETTLE", NRC_TIM_SETTLE_ADDR),
    SCALAR("PEQ_CFG", NRC_PEQ_CFG_ADDR),
    SCALAR("TARGET", NRC_TARGET_ADDR),
    SCALAR("LMS", NRC_LMS_ADDR),
    SCALAR("SOVA", NRC_SOVA_ADDR),
    SCALAR("HF_CTRL", NRC_HF_CTRL_ADDR),
    SCALAR("HF_STATUS", NRC_HF_STATUS_ADDR),
    SCALAR("HF_FREQ", NRC_HF_FREQ_ADDR),
    SCALAR("HF_SHARED", NRC_HF_SHARED_ADDR),
    ARRAY("POSTEQ_INIT", NRC_POSTEQ_INIT_ADDR, 11),
    SCALAR("SYNC_PATTERN", NRC_SYNC_PATTERN_ADDR),
    SCALAR("SYNC_MASK", NRC_SYNC_MASK_ADDR),
    SCALAR("FRAME_CTRL", NRC_FRAME_CTRL_ADDR),
    SCALAR("FRAME_LEN", NRC_FRAME_LEN_ADDR),
    SCALAR("STATUS", NRC_BEAM_STATUS),
    SCALAR("EVENT", NRC_BEAM_EVENT),
    SCALAR("EVENT_EN", NRC_BEAM_EVENT_EN),
    SCALAR("CODES", NRC_BEAM_CODES),
    SCALAR("FE_INIT", NRC_BEAM_FE_INIT),
    SCALAR("PEQ_SWAP", NRC_BEAM_PEQ_SWAP),
    SCALAR("FREQ", NRC_BEAM_FREQ),
    SCALAR("FREQ_AVG", NRC_BEAM_FREQ_AVG),
    SCALAR("CNT_SYNC_FOUND", NRC_BEAM_CNT_SYNC_FOUND),
    SCALAR("CNT_SYNC_MISSED", NRC_BEAM_CNT_SYNC_MISSED),
    SCALAR("CNT_SLIPS", NRC_BEAM_CNT_SLIPS),
    SCALAR("CNT_DROPPED_BITS", NRC_BEAM_CNT_DROPPED_BITS),
    SCALAR("CNT_LOST_BEATS", NRC_BEAM_CNT_LOST_BEATS),
    SCALAR("CNT_DEFECTS", NRC_BEAM_CNT_DEFECTS),
    SCALAR("CNT_CLEAR", NRC_BEAM_CNT_CLEAR),
    SCALAR("OUTBUF_LEVEL", NRC_BEAM_OUTBUF_LEVEL),
    ARRAY("PEQ_SHADOW", NRC_BEAM_PEQ_SHADOW, 33),
    ARRAY("PEQ_ACTIVE", NRC_BEAM_PEQ_ACTIVE, 33),
    ARRAY("POSTEQ_COEF", NRC_BEAM_POSTEQ_COEF, 11),
    SCALAR("XTC_CTRL", NRC_BEAM_XTC_CTRL),
    SCALAR("XTC_SKEW", NRC_BEAM_XTC_SKEW),
    SCALAR("XTC_STATUS", NRC_BEAM_XTC_STATUS),
    ARRAY("XTC_TAP_LOWER", NRC_XTC_TAP_LOWER, NRC_XTC_TAPS),
    ARRAY("XTC_TAP_UPPER", NRC_XTC_TAP_UPPER, NRC_XTC_TAPS),
    SCALAR("CAL_CTRL", NRC_CAL_CTRL_ADDR),
    SCALAR("CAL_STATUS", NRC_CAL_STATUS_ADDR),
    SCALAR("CAL_SWEEP", NRC_CAL_SWEEP_ADDR),
    ARRAY("CAL_RESULT", NRC_CAL_RESULT_ADDR, 8),
    SCALAR("QM_CTRL", NRC_QM_CTRL_ADDR),
    SCALAR("QM_STATUS", NRC_QM_STATUS_ADDR),
    SCALAR("QM_BITS", NRC_QM_BITS_ADDR),
    ARRAY("PRESET_CUTOFF", NRC_PRESET_CUTOFF_ADDR, 8),
    SCALAR("CAL_TMO_GAIN", NRC_CAL_TMO_GAIN_ADDR),
    SCALAR("CAL_TMO_TIMING", NRC_CAL_TMO_TIMING_ADDR),
    SCALAR("CAL_TMO_LMS", NRC_CAL_TMO_LMS_ADDR),
    SCALAR("CAL_SETTLE", NRC_CAL_SETTLE_ADDR),
    SCALAR("QM_JITTER", NRC_QM_JITTER_ADDR),
    SCALAR("QM_HIST_SEL", NRC_QM_HIST_SEL_ADDR),
    SCALAR("QM_HIST_DATA", NRC_QM_HIST_DATA_ADDR),
    SCALAR("QM_BIT_ERRORS", NRC_QM_BIT_ERRORS_ADDR),
    SCALAR("QM_ERROR_EVENTS", NRC_QM_ERROR_EVENTS_ADDR),
};

int nrc_reg_offset(const char *name, int index);
int nrc_reg_beam_base(int beam);

int nrc_reg_offset(const char *name, int index) {
  // preset coefficients are numbered p x NRC_PEQ_TAPS + k
  if (strcmp(name, "PRESET_COEF") == 0) {
    if (index < 0 || index >= (int)(NRC_PRESET_COUNT * NRC_PEQ_TAPS)) return -1;
    return (int)NRC_PRESET_COEF_ADDR(index / (int)NRC_PEQ_TAPS, index % (int)NRC_PEQ_TAPS);
  }
  for (unsigned i = 0; i < sizeof nrc_reg_table / sizeof nrc_reg_table[0]; i++) {
    const struct nrc_reg_entry *entry = &nrc_reg_table[i];
    if (strcmp(entry->name, name) == 0) {
      if (index < 0 || index >= entry->count) return -1;
      return entry->offset + index * entry->stride;
    }
  }
  return -1;
}

int nrc_reg_beam_base(int beam) { return (int)NRC_BEAM_BASE(beam); }

#ifdef __cplusplus
}
#endif
