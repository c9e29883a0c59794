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

static const struct nrc_reg_entry nrc_reg_table[] = {
    SCALAR("ID", NRC_ID),
    SCALAR("BUILD", NRC_BUILD),
    SCALAR("CTRL", NRC_CTRL),
    SCALAR("IRQ_STATUS", NRC_IRQ_STATUS),
    SCALAR("FE_CTRL", NRC_FE_CTRL),
    SCALAR("FE_GAIN", NRC_FE_GAIN),
    SCALAR("FE_DROPOUT", NRC_FE_DROPOUT),
    SCALAR("FE_OFFTRACK", NRC_FE_OFFTRACK),
    SCALAR("FE_DEFECT", NRC_FE_DEFECT),
    SCALAR("TIM_CTRL", NRC_TIM_CTRL),
    SCALAR("TIM_GAIN", NRC_TIM_GAIN),
    SCALAR("TIM_LOCK", NRC_TIM_LOCK),
    SCALAR("PEQ_CFG", NRC_PEQ_CFG),
    SCALAR("TARGET", NRC_TARGET),
    SCALAR("LMS", NRC_LMS),
    SCALAR("SOVA", NRC_SOVA),
    ARRAY("POSTEQ_INIT", NRC_POSTEQ_INIT, 11),
    SCALAR("SYNC_PATTERN", NRC_SYNC_PATTERN),
    SCALAR("SYNC_MASK", NRC_SYNC_MASK),
    SCALAR("FRAME_CTRL", NRC_FRAME_CTRL),
    SCALAR("FRAME_LEN", NRC_FRAME_LEN),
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
};

int nrc_reg_offset(const char *name, int index);
int nrc_reg_beam_base(int beam);

int nrc_reg_offset(const char *name, int index) {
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
