#include <string.h>

#include "../../../sw/ppn_regs.h"

struct header_value {
  const char *name;
  unsigned value;
};

#define VALUE(name) {#name, PPN_##name}

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

int ppn_header_count(void);
const char *ppn_header_name(int index);
long long ppn_header_value(const char *name);

#ifdef __cplusplus
}
#endif

static const struct header_value header_values[] = {
    VALUE(ID),
    VALUE(HWCFG),
    VALUE(STATUS),
    VALUE(SCHED_BANK_SEL),
    VALUE(CYCLE_LEN0),
    VALUE(CYCLE_LEN1),
    VALUE(COMMIT_AT_CYCLE),
    VALUE(CYCLE_LO),
    VALUE(CYCLE_HI),
    VALUE(TICK),
    VALUE(TIME_LO),
    VALUE(TIME_HI),
    VALUE(RESYNC),
    VALUE(GUARD_CLEAR),
    VALUE(GUARD_LIMIT),
    VALUE(FAULT_LOG),
    VALUE(FAULT_LOG_COUNT),
    VALUE(IRQ_STATUS),
    VALUE(IRQ_ENABLE),
    VALUE(TILE_RUNNING),
    VALUE(TILE_STOPPED),
    VALUE(TILE_CUTOFF),
    VALUE(TILE_FAILSILENT),
    VALUE(BE_STALL_LIMIT),
    VALUE(EPOCH_LO),
    VALUE(EPOCH_HI),
    VALUE(EVAL_TICK0),
    VALUE(EVAL_TICK1),
    VALUE(DIAG_WEIGHT),
    VALUE(DIAG_DECAY),
    VALUE(DIAG_THRESHOLD),
    VALUE(DIAG_MARGIN),
    VALUE(DIAG_RECORDS),
    VALUE(DIAG_NAMED),
    VALUE(DIAG_GROUP),
    VALUE(DIAG_SUSP_SEL),
    VALUE(DIAG_SUSP),
    VALUE(FENCE_SET),
    VALUE(FENCE_CLEAR),
    VALUE(FENCED0),
    VALUE(FENCED1),
    VALUE(FENCED2),
    VALUE(CONTEXT),
    VALUE(PWR_TIMEOUT),
    VALUE(SCRUB_CTRL),
    VALUE(SCRUB_CORRECTED),
    VALUE(SCRUB_FATAL),
    VALUE(SCRUB_LAST),
    VALUE(FAULT_COUNT),
    VALUE(FAULT_EVENT),
    VALUE(ID_VALUE),
    VALUE(STATUS_RUNNING),
    VALUE(STATUS_ACTIVE_VALID),
    VALUE(STATUS_ACTIVE_BANK),
    VALUE(STATUS_COMMIT_PENDING),
    VALUE(STATUS_COMMIT_REFUSED),
    VALUE(STATUS_STARTING),
    VALUE(STATUS_LOADED0),
    VALUE(STATUS_LOADED1),
    VALUE(IRQ_COMMIT_DONE),
    VALUE(IRQ_COMMIT_REFUSED),
    VALUE(IRQ_FAULT_LOG),
    VALUE(IRQ_AMBIGUOUS),
    VALUE(IRQ_TT_STOPPED),
    VALUE(IRQ_CUT_OFF),
    VALUE(IRQ_FENCED),
    VALUE(IRQ_FENCE_REFUSED),
    VALUE(IRQ_SCRUB_FATAL),
    VALUE(IRQ_POWER),
    VALUE(IRQ_MON_OVERRUN),
    VALUE(IRQ_DECISION_LOST),
    VALUE(IRQ_FAULT_LOG_LOST),
    VALUE(FAULT_LOG_DEPTH),
    VALUE(TILE_BASE),
    VALUE(TILE_STRIDE),
    VALUE(WINDOW),
    VALUE(BE_ROUTE),
    VALUE(GUARD_ROOT),
    VALUE(TILE_STAT),
    VALUE(GUARD_VIOLATIONS),
    VALUE(BE_DROPS),
    VALUE(COLLISIONS),
    VALUE(ECC_CORRECTED),
    VALUE(MON_FAILS),
    VALUE(MON_OVERRUNS),
    VALUE(PWR_DENIES),
    VALUE(PWR_TIMEOUTS),
    VALUE(DECISIONS_LOST),
    VALUE(PWR_STATE),
    VALUE(SCHED_ERRORS),
    VALUE(ROUTE_ERRORS),
    VALUE(BE_DISCARDS),
    VALUE(BE_REJECTS),
};

int ppn_header_count(void) {
  return (int)(sizeof header_values / sizeof header_values[0]);
}

const char *ppn_header_name(int index) {
  return header_values[index].name;
}

/* -1 for a name the header does not define */
long long ppn_header_value(const char *name) {
  for (int i = 0; i < ppn_header_count(); i++) {
    if (strcmp(header_values[i].name, name) == 0) {
      return header_values[i].value;
    }
  }
  return -1;
}
