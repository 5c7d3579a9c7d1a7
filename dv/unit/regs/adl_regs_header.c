#include <stddef.h>

#include "../../../sw/adl_regs.h"

struct adl_header_reg {
  const char *name;
  unsigned offset;
  unsigned access;
  unsigned reset;
  int fixed_reset;
};

#define ADL_COUNTER(name, offset) \
  { name, offset, ADL_COUNTER_ACCESS, ADL_COUNTER_RESET, 1 }

/* BUILD has no single reset value, it follows the configuration */
static const struct adl_header_reg adl_header_regs[] = {
    {"ID", ADL_ID_OFFSET, ADL_ID_ACCESS, ADL_ID_RESET, 1},
    {"BUILD", ADL_BUILD_OFFSET, ADL_BUILD_ACCESS, 0u, 0},
    {"STATUS", ADL_STATUS_OFFSET, ADL_STATUS_ACCESS, ADL_STATUS_RESET, 1},
    {"CONTROL", ADL_CONTROL_OFFSET, ADL_CONTROL_ACCESS, ADL_CONTROL_RESET, 1},
    {"FILL_ERROR", ADL_FILL_ERROR_OFFSET, ADL_FILL_ERROR_ACCESS, ADL_FILL_ERROR_RESET, 1},
    {"LAST_ABORT", ADL_LAST_ABORT_OFFSET, ADL_LAST_ABORT_ACCESS, ADL_LAST_ABORT_RESET, 1},
    {"LAST_ABORT_LINE", ADL_LAST_ABORT_LINE_OFFSET, ADL_LAST_ABORT_LINE_ACCESS,
     ADL_LAST_ABORT_LINE_RESET, 1},
    {"LAST_ABORT_LINE_HI", ADL_LAST_ABORT_LINE_HI_OFFSET, ADL_LAST_ABORT_LINE_HI_ACCESS,
     ADL_LAST_ABORT_LINE_HI_RESET, 1},
    ADL_COUNTER("ABORTS_CONFLICT", ADL_ABORTS_CONFLICT_OFFSET),
    ADL_COUNTER("ABORTS_CAPACITY", ADL_ABORTS_CAPACITY_OFFSET),
    ADL_COUNTER("ABORTS_EXPLICIT", ADL_ABORTS_EXPLICIT_OFFSET),
    ADL_COUNTER("ABORTS_NESTING", ADL_ABORTS_NESTING_OFFSET),
    ADL_COUNTER("ABORTS_NONTX_CONFLICT", ADL_ABORTS_NONTX_CONFLICT_OFFSET),
    ADL_COUNTER("ABORTS_INTERRUPT", ADL_ABORTS_INTERRUPT_OFFSET),
    ADL_COUNTER("COMMITS", ADL_COMMITS_OFFSET),
    ADL_COUNTER("LOADS", ADL_LOADS_OFFSET),
    ADL_COUNTER("STORES", ADL_STORES_OFFSET),
    ADL_COUNTER("DATA_ENABLES", ADL_DATA_ENABLES_OFFSET),
    ADL_COUNTER("TAG_ENABLES", ADL_TAG_ENABLES_OFFSET),
    ADL_COUNTER("GATED_CYCLES", ADL_GATED_CYCLES_OFFSET),
    ADL_COUNTER("STORE_DROPS", ADL_STORE_DROPS_OFFSET),
    ADL_COUNTER("FILL_ERRORS", ADL_FILL_ERRORS_OFFSET),
    ADL_COUNTER("MSHR_BUSY", ADL_MSHR_BUSY_OFFSET),
    ADL_COUNTER("CYCLES", ADL_CYCLES_OFFSET),
};

/* verilator builds this file as c++, and the testbench imports it as dpi-c */
#ifdef __cplusplus
extern "C" {
#endif

#define ADL_HEADER_REGS ((int)(sizeof adl_header_regs / sizeof adl_header_regs[0]))

int adl_header_count(void) { return ADL_HEADER_REGS; }

int adl_header_span(void) { return (int)ADL_REG_SPAN; }

static int adl_header_valid(int index) { return index >= 0 && index < ADL_HEADER_REGS; }

const char *adl_header_name(int index) {
  return adl_header_valid(index) ? adl_header_regs[index].name : "";
}

int adl_header_offset(int index) {
  return adl_header_valid(index) ? (int)adl_header_regs[index].offset : -1;
}

int adl_header_access(int index) {
  return adl_header_valid(index) ? (int)adl_header_regs[index].access : -1;
}

int adl_header_fixed_reset(int index) {
  return adl_header_valid(index) ? adl_header_regs[index].fixed_reset : 0;
}

unsigned adl_header_reset(int index) {
  return adl_header_valid(index) ? adl_header_regs[index].reset : 0u;
}

/* the per-cause counters also follow from the cause codes */
int adl_header_abort_offset(int cause) {
  return (int)(ADL_ABORTS_BASE_OFFSET + ADL_ABORTS_STRIDE * ((unsigned)cause - 1u));
}

int adl_header_access_code(int which) {
  switch (which) {
    case 0: return (int)ADL_ACCESS_RO;
    case 1: return (int)ADL_ACCESS_RW;
    default: return (int)ADL_ACCESS_W1C;
  }
}

#ifdef __cplusplus
}
#endif
