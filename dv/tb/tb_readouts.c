/* DPI side of the readout checks: EVM windows, taps and capture taps from the chain model */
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

/*
 * Tap snapshot as mon and eq handle it. The SNAPSHOT write takes effect at
 * the edge that ends its second access clock, and snapshot_o is high in the
 * clock after that, which is where the model's eq takes the request.
 */
static int snapshot_countdown;
static int snapshot_busy;
static long long snapshot_cycle = -1;
static int snapshot_count;

/* Symbols at the two capture taps, by the tap's own index */
#define CAPTURE_WORDS 4096
#define CAPTURE_TAPS 2

typedef struct {
  long long beats;
  long long from;
  unsigned char seen[CAPTURE_WORDS];
  tdr_cplx_t x[CAPTURE_WORDS];
  tdr_cplx_t y[CAPTURE_WORDS];
} capture_tap_t;

static capture_tap_t capture_taps[CAPTURE_TAPS];

void tb_readouts_reset(void) {
  snapshot_countdown = 0;
  snapshot_busy = 0;
  for (int tap = 0; tap < CAPTURE_TAPS; tap++) capture_taps[tap].beats = 0;
}

/* TAP_CTRL.SNAPSHOT, called by the register mirror in the clock it reaches mon */
void tb_tap_snapshot_write(void) {
  if (snapshot_busy) return;
  snapshot_busy = 1;
  snapshot_countdown = 2;
}

/* Before the model steps a clock: the snapshot request of that clock */
void tb_readouts_clock(int *snapshot) {
  if (snapshot_countdown > 0 && --snapshot_countdown == 0) *snapshot = 1;
}

static void capture_record(capture_tap_t *tap, const tdr_sym_beat_t *beat, int n) {
  if (!beat->side.valid) {
    tap->beats = 0;
    return;
  }
  for (int lane = 0; lane < n; lane++) {
    long long at = tap->beats * n + lane - tap->from;
    if (at < 0 || at >= CAPTURE_WORDS) continue;
    tap->x[at] = beat->x[lane];
    tap->y[at] = beat->y[lane];
    tap->seen[at] = 1;
  }
  tap->beats++;
}

/* After the model has stepped clock cycle: its outputs are those of cycle + 1 */
void tb_readouts_stepped(long long cycle, int n) {
  const tdr_model_t *model = tb_link_model();
  if (model == NULL) return;
  const tdr_eq_out_t *eq = tdr_model_eq_out(model);
  if (eq->snapshot_done) {
    snapshot_busy = 0;
    snapshot_cycle = cycle + 1;
    snapshot_count++;
  }
  capture_record(&capture_taps[0], &eq->data, n);
  capture_record(&capture_taps[1], &tdr_model_cpe_out(model)->data, n);
}

/* Word 9f + k of the tap window as the model's eq holds it */
int tb_tap_word(int word) {
  const tdr_model_t *model = tb_link_model();
  if (model == NULL || word < 0 || word >= TDR_FILTERS * TDR_TAPS) return 0;
  const tdr_cplx_t *tap = &tdr_model_eq_out(model)->taps[word / TDR_TAPS][word % TDR_TAPS];
  return (int)(((uint32_t)(uint16_t)tap->im << 16) | (uint16_t)tap->re);
}

int tb_tap_snapshot_rules(void) {
  const tdr_model_t *model = tb_link_model();
  return model == NULL ? 0 : (int)tdr_model_eq_out(model)->snapshot_rules;
}

int tb_tap_snapshot_count(void) { return snapshot_count; }
long long tb_tap_snapshot_cycle(void) { return snapshot_cycle; }

/* Starts recording both taps from symbol index from */
void tb_capture_window(long long from) {
  for (int tap = 0; tap < CAPTURE_TAPS; tap++) {
    capture_taps[tap].from = from;
    memset(capture_taps[tap].seen, 0, sizeof(capture_taps[tap].seen));
  }
}

static uint32_t capture_component(tdr_num_t value, int shift) {
  int32_t v = (int32_t)value >> shift;
  if (v > 127) v = 127;
  if (v < -128) v = -128;
  return (uint32_t)(uint8_t)(int8_t)v;
}

/* Expected capture word k of a tap (0 eq, 1 cpe) with SHIFT, or -1 if not recorded */
long long tb_capture_expect(int source, int k, int shift) {
  if (source < 0 || source >= CAPTURE_TAPS || k < 0 || k >= CAPTURE_WORDS) return -1;
  const capture_tap_t *tap = &capture_taps[source];
  if (!tap->seen[k]) return -1;
  return (long long)(capture_component(tap->x[k].re, shift) | capture_component(tap->x[k].im, shift) << 8 |
                     capture_component(tap->y[k].re, shift) << 16 | capture_component(tap->y[k].im, shift) << 24);
}
