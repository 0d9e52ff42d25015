/* Defaults, latencies, rotator and helpers of the model */
#include <stdio.h>

#include "tdr_model_int.h"

void tdr_gen_cfg_reset(tdr_gen_cfg_t *cfg, int sym_per_clk)
{
  unsigned log2n = 0;
  while ((1 << log2n) < sym_per_clk) {
    log2n++;
  }
  memset(cfg, 0, sizeof(*cfg));
  cfg->format = TDR_FMT_PM_QPSK;
  cfg->frame_len = 16384;
  cfg->fe.dc_shift = 8;
  cfg->fe.agc_target = 16384;
  cfg->fe.agc_shift = 9;
  cfg->fe.los_threshold = 16;
  cfg->fe.los_hold = 256;
  cfg->tr.kp_shift = 2;
  cfg->tr.ki_shift = 4 + log2n;
  cfg->tr.kc_shift = 3 + log2n;
  cfg->tr.preset_enable = 1;
  cfg->eq.mu_shift = 7;
  cfg->eq.block_log2 = 2;
  cfg->eq.radius = 32768;
  cfg->eq.converge_threshold = 14336;
  cfg->pal.ppm_hold = 256;
  cfg->foe.block_log2 = 11 - log2n;
  cfg->foe.lo_enable = 0;
  cfg->foe.lo_shift = 8;
  cfg->cpe.window = 32;
  cfg->cpe.window_fine = 64;
  cfg->cpe.slip_threshold = 6144;
}

void tdr_gen_cfg_default(tdr_gen_cfg_t *cfg) { tdr_gen_cfg_reset(cfg, 8); }

void tdr_link_cfg_default(tdr_link_cfg_t *link)
{
  memset(link, 0, sizeof(*link));
  link->pol_delay = 0;
  link->report_delay = 16;
  link->flip_timeout = 65536;
}

/* Latencies */
int tdr_fe_latency(int sym_per_clk) { (void)sym_per_clk; return 11; }
int tdr_tr_latency(int sym_per_clk) { (void)sym_per_clk; return 6; }

int tdr_cdc_stages(int sym_per_clk)
{
  int bits = 2;
  while ((1 << (bits - 2)) < sym_per_clk) {
    bits++;
  }
  return bits % 2 == 0 ? 2 * bits - 2 : 2 * bits - 1;
}

int tdr_cdc_latency(int sym_per_clk) { return 2 * tdr_cdc_stages(sym_per_clk) + 4; }
int tdr_ctl_latency(int sym_per_clk) { (void)sym_per_clk; return 1; }
int tdr_eq_latency(int sym_per_clk) { (void)sym_per_clk; return 7; }

int tdr_pal_latency(int sym_per_clk) { return 2 + (TDR_MAX_POL_DELAY + sym_per_clk) / sym_per_clk; }

int tdr_foe_latency(int sym_per_clk) { (void)sym_per_clk; return 4; }

/* cpe's pipeline, with TQ = ceil(log2(N)/2) */
static int cpe_tq(int sym_per_clk)
{
  int log2n = 0;
  while ((1 << log2n) < sym_per_clk) {
    log2n++;
  }
  return (log2n + 1) / 2;
}

int tdr_cpe_coarse_read(int n) { return 5 + cpe_tq(n) + 128 / n; }
int tdr_cpe_coarse_done(int n) { return 34 + cpe_tq(n) + 128 / n; }
int tdr_cpe_fine_read(int n) { return 49 + 2 * cpe_tq(n) + 256 / n; }
int tdr_cpe_unwrap(int n) { return 80 + 2 * cpe_tq(n) + 256 / n; }
int tdr_cpe_latency(int n) { return 93 + 3 * cpe_tq(n) + 256 / n + 1 + 14 / n; }

int tdr_det_latency(int sym_per_clk) { (void)sym_per_clk; return 3; }
int tdr_dif_latency(int sym_per_clk) { (void)sym_per_clk; return 3; }

int tdr_total_latency(int n)
{
  return tdr_fe_latency(n) + tdr_cdc_latency(n) + tdr_tr_latency(n) + tdr_ctl_latency(n) +
         tdr_eq_latency(n) + tdr_pal_latency(n) + tdr_foe_latency(n) + tdr_cpe_latency(n) +
         tdr_det_latency(n) + tdr_dif_latency(n);
}

int tdr_tr_synth_delay(int n) { return TDR_SYNTH_RESPONSE + tdr_fe_latency(n) + tdr_cdc_latency(n); }

int tdr_eq_update_lanes(int sym_per_clk) { return sym_per_clk >= 16 ? 4 : 2; }

/* cpe returns the phase before its joint lock, A_u + 4 clocks after a beat enters */
int tdr_return_delay(int n)
{
  int cpe_return = tdr_cpe_unwrap(n) + 4;
  int beats = tdr_pal_latency(n) + tdr_foe_latency(n) + cpe_return + (TDR_MAX_POL_DELAY + n - 1) / n +
              TDR_ROTATE_LATENCY + 2;
  return beats + (beats % 2);
}

/* Fourth power of a symbol, shared by foe and cpe */
tdr_cplx_t tdr_fourth_power(tdr_cplx_t s)
{
  tdr_cplx_t v;
  tdr_acc_t re = s.re;
  tdr_acc_t im = s.im;
  tdr_acc_t a = (tdr_acc_t)TDR_SAT(TDR_SHR(re * re - im * im + 256, 9), TDR_SYM_W);
  tdr_acc_t b = (tdr_acc_t)TDR_SAT(TDR_SHR(2 * re * im + 256, 9), TDR_SYM_W);
  v.re = (tdr_num_t)TDR_SAT(TDR_SHR(a * a - b * b + 128, 8), TDR_SYM_W);
  v.im = (tdr_num_t)TDR_SAT(TDR_SHR(2 * a * b + 128, 8), TDR_SYM_W);
  return v;
}

int tdr_fourth_selected(tdr_format_t format, tdr_cplx_t s)
{
  tdr_acc_t p = (tdr_acc_t)s.re * s.re + (tdr_acc_t)s.im * s.im;
  switch (format) {
    case TDR_FMT_PM_16QAM:
    case TDR_FMT_SP_128QAM:
      return p < 78643 || p > 183501;
    case TDR_FMT_PPM_QPSK:
      return p > 131072;
    default:
      return 1;
  }
}

/* Vectoring CORDIC of foe and cpe: angle in 2^16 per turn */
#ifndef TDR_MODEL_DOUBLE
static const int32_t cordic_table[14] = {65536, 38688, 20442, 10377, 5208, 2607, 1304,
                                         652,   326,   163,   81,    41,    20,   10};
#endif

tdr_acc_t tdr_cordic_angle(tdr_acc_t x_in, tdr_acc_t y_in)
{
#ifdef TDR_MODEL_DOUBLE
  double angle = atan2(y_in, x_in) / TDR_TWO_PI * 65536.0;
  return angle < 0 ? angle + 65536.0 : angle;
#else
  int64_t x = x_in;
  int64_t y = y_in;
  int64_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = 1 << 18;
  }
  for (int i = 0; i < 14; i++) {
    int64_t x_next;
    int64_t y_next;
    if (y >= 0) {
      x_next = x + (y >> i);
      y_next = y - (x >> i);
      z += cordic_table[i];
    } else {
      x_next = x - (y >> i);
      y_next = y + (x >> i);
      z -= cordic_table[i];
    }
    x = x_next;
    y = y_next;
    z &= (1 << 19) - 1;
  }
  return ((z + 4) >> 3) & 0xffff;
#endif
}

/* Rotator */
#define ROTATE_TABLE_BITS 10
#define ROTATE_TABLE_SIZE (1 << ROTATE_TABLE_BITS)
#define ROTATE_FRACTION 14

#ifndef TDR_MODEL_DOUBLE
static int16_t rotate_cos[ROTATE_TABLE_SIZE];
static int16_t rotate_sin[ROTATE_TABLE_SIZE];
static int rotate_ready;

static int16_t rotate_entry(double value)
{
  long rounded = lround(value * (1 << ROTATE_FRACTION));
  return (int16_t)(rounded > 16383 ? 16383 : rounded);
}

static void rotate_init(void)
{
  for (int k = 0; k < ROTATE_TABLE_SIZE; k++) {
    double angle = TDR_TWO_PI * k / ROTATE_TABLE_SIZE;
    rotate_cos[k] = rotate_entry(cos(angle));
    rotate_sin[k] = rotate_entry(sin(angle));
  }
  rotate_ready = 1;
}
#endif

void tdr_rotate_coefficients(uint16_t phase, tdr_acc_t *c, tdr_acc_t *s)
{
#ifdef TDR_MODEL_DOUBLE
  double angle = TDR_TWO_PI * phase / 65536.0;
  *c = 16384.0 * cos(angle);
  *s = 16384.0 * sin(angle);
#else
  if (!rotate_ready) {
    rotate_init();
  }
  int k = phase >> (TDR_PHASE_W - ROTATE_TABLE_BITS);
  *c = rotate_cos[k];
  *s = rotate_sin[k];
#endif
}

tdr_cplx_t tdr_rotate(tdr_cplx_t value, uint16_t phase)
{
  tdr_cplx_t out;
#ifdef TDR_MODEL_DOUBLE
  double angle = TDR_TWO_PI * phase / 65536.0;
  double c = cos(angle);
  double s = sin(angle);
  out.re = value.re * c + value.im * s;
  out.im = value.im * c - value.re * s;
#else
  if (!rotate_ready) {
    rotate_init();
  }
  int k = phase >> (TDR_PHASE_W - ROTATE_TABLE_BITS);
  int64_t c = rotate_cos[k];
  int64_t s = rotate_sin[k];
  int64_t re = (int64_t)value.re * c + (int64_t)value.im * s;
  int64_t im = (int64_t)value.im * c - (int64_t)value.re * s;
  out.re = (tdr_num_t)tdr_sat(tdr_round_shift(re, ROTATE_FRACTION), TDR_SYM_W);
  out.im = (tdr_num_t)tdr_sat(tdr_round_shift(im, ROTATE_FRACTION), TDR_SYM_W);
#endif
  return out;
}

/* Delay line */
void tdr_pipe_init(tdr_pipe_t *pipe, size_t size, int depth)
{
  pipe->size = size;
  pipe->depth = depth;
  pipe->head = 0;
  pipe->slots = depth > 0 ? calloc((size_t)depth, size) : NULL;
  pipe->held = malloc(size);
}

void tdr_pipe_clear(tdr_pipe_t *pipe)
{
  if (pipe->depth > 0) {
    memset(pipe->slots, 0, (size_t)pipe->depth * pipe->size);
  }
  pipe->head = 0;
}

void tdr_pipe_step(tdr_pipe_t *pipe, const void *in, void *out)
{
  if (pipe->depth == 0) {
    memmove(out, in, pipe->size);
    return;
  }
  unsigned char *slot = pipe->slots + (size_t)pipe->head * pipe->size;
  memcpy(pipe->held, slot, pipe->size);
  memcpy(slot, in, pipe->size);
  memcpy(out, pipe->held, pipe->size);
  pipe->head = (pipe->head + 1) % pipe->depth;
}

void tdr_pipe_free(tdr_pipe_t *pipe)
{
  free(pipe->slots);
  free(pipe->held);
  pipe->slots = NULL;
  pipe->held = NULL;
}

void tdr_side_clear(tdr_side_t *side) { memset(side, 0, sizeof(*side)); }

/* Generation tracker */
void tdr_gen_track_reset(tdr_gen_track_t *track)
{
  memset(track, 0, sizeof(*track));
}

void tdr_gen_track_step(tdr_gen_track_t *track, const tdr_pend_t *pend, tdr_mark_t commit)
{
  track->format_old = track->active_format;
  track->cfg_old = track->active_cfg;
  if (pend->force || commit.valid) {
    track->format_new = pend->format;
    track->cfg_new = pend->cfg;
    track->active_format = pend->format;
    track->active_cfg = pend->cfg;
  } else {
    track->format_new = track->format_old;
    track->cfg_new = track->cfg_old;
  }
  track->bound_valid = pend->force || commit.valid;
  track->bound_lane = pend->force ? 0 : commit.lane;
}

tdr_format_t tdr_gen_format(const tdr_gen_track_t *track, int lane)
{
  return (track->bound_valid && lane < track->bound_lane) ? track->format_old : track->format_new;
}

const tdr_gen_cfg_t *tdr_gen_cfg(const tdr_gen_track_t *track, int lane)
{
  return (track->bound_valid && lane < track->bound_lane) ? &track->cfg_old : &track->cfg_new;
}

/* Random numbers */
static uint32_t rotl32(uint32_t x, int k) { return (x << k) | (x >> (32 - k)); }

void tdr_rng_seed(tdr_rng_t *rng, uint64_t seed)
{
  uint64_t z = seed;
  for (int i = 0; i < 4; i++) {
    z += 0x9e3779b97f4a7c15ull;
    uint64_t v = z;
    v = (v ^ (v >> 30)) * 0xbf58476d1ce4e5b9ull;
    v = (v ^ (v >> 27)) * 0x94d049bb133111ebull;
    rng->s[i] = (uint32_t)(v ^ (v >> 31));
  }
  if ((rng->s[0] | rng->s[1] | rng->s[2] | rng->s[3]) == 0) {
    rng->s[0] = 1;
  }
}

uint32_t tdr_rng_next(tdr_rng_t *rng)
{
  uint32_t *s = rng->s;
  uint32_t result = rotl32(s[1] * 5, 7) * 9;
  uint32_t t = s[1] << 9;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl32(s[3], 11);
  return result;
}

double tdr_rng_uniform(tdr_rng_t *rng)
{
  uint64_t high = tdr_rng_next(rng) >> 5;
  uint64_t low = tdr_rng_next(rng) >> 6;
  return ((double)(high * 67108864u + low) + 0.5) / 9007199254740992.0;
}

double tdr_rng_gauss(tdr_rng_t *rng)
{
  double u1 = tdr_rng_uniform(rng);
  double u2 = tdr_rng_uniform(rng);
  return sqrt(-2.0 * log(u1)) * cos(TDR_TWO_PI * u2);
}
