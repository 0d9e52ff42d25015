/* DPI side of the readout checks: EVM windows and taps from the chain model */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "tdr_model.h"

/* In tb_link.c */
const tdr_model_t *tb_link_model(void);

/* Running sums of the model's det EVM values over its valid beats, so that
   the sum over any run of beats is one subtraction */
#define EVM_BEATS_MAX (1 << 19)

typedef struct {
  uint64_t error_x;
  uint64_t ref_x;
  uint64_t error_y;
  uint64_t ref_y;
} evm_sums_t;

static evm_sums_t evm_prefix[EVM_BEATS_MAX + 1];
static long long evm_cycle[EVM_BEATS_MAX];
static int evm_count;
static int evm_overflow;

void tb_evm_start(void) {
  evm_count = 0;
  evm_overflow = 0;
  memset(&evm_prefix[0], 0, sizeof(evm_prefix[0]));
}

/* Called once per clock after the model has stepped it; returns 1 if the
   clock held a valid det beat */
int tb_evm_sample(long long cycle) {
  const tdr_model_t *model = tb_link_model();
  if (model == NULL) return 0;
  const tdr_det_out_t *det = tdr_model_det_out(model);
  if (!det->data.side.valid) return 0;
  if (evm_count == EVM_BEATS_MAX) {
    evm_overflow = 1;
    return 1;
  }
  evm_sums_t *last = &evm_prefix[evm_count];
  evm_sums_t *next = &evm_prefix[evm_count + 1];
  next->error_x = last->error_x + det->error_x;
  next->ref_x = last->ref_x + det->ref_x;
  next->error_y = last->error_y + det->error_y;
  next->ref_y = last->ref_y + det->ref_y;
  evm_cycle[evm_count] = cycle;
  evm_count++;
  return 1;
}

int tb_evm_recorded(void) { return evm_overflow ? -1 : evm_count; }

long long tb_evm_beat_cycle(int beat) {
  if (beat < 0 || beat >= evm_count) return -1;
  return evm_cycle[beat];
}

/* The four 48-bit sums over beats first to first + beats - 1, as the
   registers hold them; -1 if those beats are not all recorded yet */
long long tb_evm_window(int first, int beats, int which) {
  if (first < 0 || beats <= 0 || first + beats > evm_count || evm_overflow) return -1;
  const evm_sums_t *a = &evm_prefix[first];
  const evm_sums_t *b = &evm_prefix[first + beats];
  uint64_t sum = 0;
  switch (which) {
    case 0: sum = b->error_x - a->error_x; break;
    case 1: sum = b->ref_x - a->ref_x; break;
    case 2: sum = b->error_y - a->error_y; break;
    case 3: sum = b->ref_y - a->ref_y; break;
    default: return -1;
  }
  return (long long)(sum & 0xffffffffffffull);
}
