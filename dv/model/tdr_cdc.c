/* Model of the chromatic-dispersion equalizer (tdr_cdc) */
#include "tdr_model_int.h"

#define CDC_TWIDDLE_POINTS 256
#define CDC_SUM_W 17
#define CDC_PRODUCT_SHIFT 15
#define CDC_DATA_FRAC 2

typedef struct {
  tdr_acc_t re;
  tdr_acc_t im;
} cdc_value_t;

typedef struct {
  int re;
  int im;
} cdc_coef_t;

/* An output beat on its way through the stages after the table product */
typedef struct {
  int valid;
  int saturated;
  tdr_smp_beat_t data;
} cdc_beat_t;

struct tdr_cdc {
  int n;
  int size;
  int bits;
  int stages;
  int out_shift;
  int64_t cycle;

  int depth;
  tdr_smp_beat_t *input;
  int *input_valid;
  cdc_beat_t *product;

  cdc_coef_t active[TDR_CDC_MAX_BINS];
  cdc_coef_t standby[TDR_CDC_MAX_BINS];
  int pending;
  int swap_done;
  int coef_re;
  int coef_im;
};

static tdr_acc_t cdc_cos[CDC_TWIDDLE_POINTS];
static tdr_acc_t cdc_sin[CDC_TWIDDLE_POINTS];
static int cdc_ready;

static void cdc_twiddle_init(void)
{
  if (cdc_ready) {
    return;
  }
  for (int i = 0; i < CDC_TWIDDLE_POINTS; i++) {
    double angle = TDR_TWO_PI * i / CDC_TWIDDLE_POINTS;
#ifdef TDR_MODEL_DOUBLE
    cdc_cos[i] = 16384.0 * cos(angle);
    cdc_sin[i] = 16384.0 * sin(angle);
#else
    cdc_cos[i] = (tdr_acc_t)lround(16384.0 * cos(angle));
    cdc_sin[i] = (tdr_acc_t)lround(16384.0 * sin(angle));
#endif
  }
  cdc_ready = 1;
}

static int cdc_bitrev(int value, int bits)
{
  int result = 0;
  for (int b = 0; b < bits; b++) {
    result = (result << 1) | ((value >> b) & 1);
  }
  return result;
}

/* Saturated narrowing, which raises the beat's saturation flag when it clips */
static tdr_acc_t cdc_narrow(tdr_acc_t value, int shift, int width, int *saturated)
{
  tdr_acc_t rounded = TDR_RSHR(value, shift);
  tdr_acc_t clipped = (tdr_acc_t)TDR_SAT(rounded, width);
  (void)width;
  if (clipped != rounded) {
    *saturated = 1;
  }
  return clipped;
}

/* Radix-2 squared decimation in frequency, in place, bin bitrev(p) at position p */
static void cdc_transform(const tdr_cdc_t *cdc, cdc_value_t *v, int *saturated)
{
  int bits = cdc->bits;
  int size = cdc->size;
  for (int s = 1; s <= bits; s++) {
    int span = 1 << (bits - s);
    int even = s % 2 == 0;
    for (int p = 0; p < size; p++) {
      if (p & span) {
        continue;
      }
      cdc_value_t a = v[p];
      cdc_value_t b = v[p + span];
      if (even && (p & (span << 1))) {
        cdc_value_t turned = {b.im, -b.re};
        b = turned;
      }
      v[p].re = a.re + b.re;
      v[p].im = a.im + b.im;
      v[p + span].re = a.re - b.re;
      v[p + span].im = a.im - b.im;
    }

    if (!even || s == bits) {
      continue;
    }
    int sub = 1 << (bits - s + 2);
    for (int p = 0; p < size; p++) {
      int digit = ((p >> (bits - s + 1)) & 1) + 2 * ((p >> (bits - s)) & 1);
      int e = (p & (span - 1)) * digit;
      int step = e * CDC_TWIDDLE_POINTS / sub;
      tdr_acc_t c = cdc_cos[step];
      tdr_acc_t sn = cdc_sin[step];
      tdr_acc_t a = v[p].re;
      tdr_acc_t b = v[p].im;
      v[p].re = cdc_narrow(a * c + b * sn, CDC_PRODUCT_SHIFT, CDC_SUM_W, saturated);
      v[p].im = cdc_narrow(b * c - a * sn, CDC_PRODUCT_SHIFT, CDC_SUM_W, saturated);
    }
  }
}

/* One polarization's block through both transforms with the active table */
static void cdc_block(const tdr_cdc_t *cdc, const tdr_cplx_t *previous, const tdr_cplx_t *current,
                      tdr_cplx_t *out, int *saturated)
{
  int size = cdc->size;
  int beat = 2 * cdc->n;
  cdc_value_t v[TDR_CDC_MAX_BINS];
  cdc_value_t u[TDR_CDC_MAX_BINS];

  for (int p = 0; p < size; p++) {
    const tdr_cplx_t *sample = p < beat ? &previous[p] : &current[p - beat];
    v[p].re = (tdr_acc_t)sample->re * (1 << CDC_DATA_FRAC);
    v[p].im = (tdr_acc_t)sample->im * (1 << CDC_DATA_FRAC);
  }
  cdc_transform(cdc, v, saturated);

  /* Table product, and the conjugate swap into the inverse transform */
  for (int k = 0; k < size; k++) {
    const cdc_value_t *x = &v[cdc_bitrev(k, cdc->bits)];
    tdr_acc_t hr = cdc->active[k].re;
    tdr_acc_t hi = cdc->active[k].im;
    tdr_acc_t re = cdc_narrow(x->re * hr - x->im * hi, CDC_PRODUCT_SHIFT, CDC_SUM_W, saturated);
    tdr_acc_t im = cdc_narrow(x->re * hi + x->im * hr, CDC_PRODUCT_SHIFT, CDC_SUM_W, saturated);
    u[k].re = im;
    u[k].im = re;
  }
  cdc_transform(cdc, u, saturated);

  for (int m = 0; m < beat; m++) {
    const cdc_value_t *w = &u[cdc_bitrev(beat + m, cdc->bits)];
    out[m].re = (tdr_num_t)cdc_narrow(w->im, cdc->out_shift, TDR_SMP_W, saturated);
    out[m].im = (tdr_num_t)cdc_narrow(w->re, cdc->out_shift, TDR_SMP_W, saturated);
  }
}

static void cdc_zero_table(cdc_coef_t *table, int size)
{
  static const cdc_coef_t quarter[4] = {{16384, 0}, {0, -16384}, {-16384, 0}, {0, 16384}};
  for (int k = 0; k < size; k++) {
    table[k] = quarter[k % 4];
  }
}

void tdr_cdc_reset(tdr_cdc_t *cdc)
{
  cdc->cycle = 0;
  memset(cdc->input_valid, 0, (size_t)cdc->depth * sizeof(int));
  memset(cdc->input, 0, (size_t)cdc->depth * sizeof(tdr_smp_beat_t));
  memset(cdc->product, 0, (size_t)cdc->depth * sizeof(cdc_beat_t));
  cdc_zero_table(cdc->active, cdc->size);
  cdc_zero_table(cdc->standby, cdc->size);
  cdc->pending = 0;
  cdc->swap_done = 0;
  cdc->coef_re = 0;
  cdc->coef_im = 0;
}

tdr_cdc_t *tdr_cdc_new(int sym_per_clk)
{
  cdc_twiddle_init();
  tdr_cdc_t *cdc = calloc(1, sizeof(*cdc));
  cdc->n = sym_per_clk;
  cdc->size = 4 * sym_per_clk;
  while ((1 << cdc->bits) < cdc->size) {
    cdc->bits++;
  }
  cdc->stages = tdr_cdc_stages(sym_per_clk);
  cdc->out_shift = cdc->bits % 2 == 0 ? 3 : 2;
  cdc->depth = cdc->stages + 3;
  cdc->input = calloc((size_t)cdc->depth, sizeof(tdr_smp_beat_t));
  cdc->input_valid = calloc((size_t)cdc->depth, sizeof(int));
  cdc->product = calloc((size_t)cdc->depth, sizeof(cdc_beat_t));
  tdr_cdc_reset(cdc);
  return cdc;
}

void tdr_cdc_free(tdr_cdc_t *cdc)
{
  if (cdc == NULL) {
    return;
  }
  free(cdc->input);
  free(cdc->input_valid);
  free(cdc->product);
  free(cdc);
}

void tdr_cdc_table_entry(const tdr_cdc_t *cdc, int standby, int bin, int *re, int *im)
{
  const cdc_coef_t *table = standby ? cdc->standby : cdc->active;
  *re = bin < cdc->size ? table[bin].re : 0;
  *im = bin < cdc->size ? table[bin].im : 0;
}

/*
 * Call t takes the ports of cycle t and returns those of cycle t + 1. The
 * block of beat c is multiplied by the table active in cycle c + F + 1, so
 * it is computed in call c + F + 1 and held for F + 2 more calls.
 */
void tdr_cdc_step(tdr_cdc_t *cdc, const tdr_cdc_in_t *in, tdr_cdc_out_t *out)
{
  int64_t t = cdc->cycle;
  int depth = cdc->depth;
  int beat = 2 * cdc->n;

  cdc->input[t % depth] = in->data;
  cdc->input_valid[t % depth] = in->valid;

  int64_t c = t - cdc->stages - 1;
  if (c >= 0) {
    cdc_beat_t *slot = &cdc->product[c % depth];
    memset(slot, 0, sizeof(*slot));
    slot->valid = c >= 1 && cdc->input_valid[c % depth] && cdc->input_valid[(c - 1) % depth];
    if (slot->valid) {
      const tdr_smp_beat_t *current = &cdc->input[c % depth];
      const tdr_smp_beat_t *previous = &cdc->input[(c - 1) % depth];
      cdc_block(cdc, previous->x, current->x, slot->data.x, &slot->saturated);
      cdc_block(cdc, previous->y, current->y, slot->data.y, &slot->saturated);
    }
  }

  memset(out, 0, sizeof(*out));
  int64_t leaving = t + 1 - tdr_cdc_latency(cdc->n);
  if (leaving >= 0) {
    const cdc_beat_t *slot = &cdc->product[leaving % depth];
    out->valid = slot->valid;
    out->saturated = slot->valid && slot->saturated;
    if (slot->valid) {
      memcpy(out->data.x, slot->data.x, (size_t)beat * sizeof(tdr_cplx_t));
      memcpy(out->data.y, slot->data.y, (size_t)beat * sizeof(tdr_cplx_t));
    }
  }

  /* Table port: the read sees the tables of this cycle, then write and exchange */
  const tdr_cdc_req_t *req = &in->req;
  int index = (int)req->index;
  int in_range = index < cdc->size;
  const cdc_coef_t *read = req->read_standby ? cdc->standby : cdc->active;
  out->coef_re = in_range ? read[index].re : 0;
  out->coef_im = in_range ? read[index].im : 0;

  int exchange = cdc->pending;
  if (req->write && in_range) {
    /* A write while the swap is pending lands in the table that leaves the active place */
    cdc_coef_t *target = exchange ? &cdc->active[index] : &cdc->standby[index];
    target->re = req->re;
    target->im = req->im;
  }
  if (exchange) {
    cdc_coef_t held[TDR_CDC_MAX_BINS];
    memcpy(held, cdc->active, sizeof(held));
    memcpy(cdc->active, cdc->standby, sizeof(held));
    memcpy(cdc->standby, held, sizeof(held));
  }
  cdc->pending = !exchange && req->swap;
  out->swap_pending = cdc->pending;
  out->swap_done = exchange;

  cdc->cycle++;
}
