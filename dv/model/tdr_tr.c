/* Model of timing recovery (tdr_tr) */
#include "tdr_model_int.h"

#define TR_LATENCY 6
#define TR_TAU_ONE (1 << 18)
#define TR_TAU_WRAP (1 << 19)
/* Wraps at 1.5 samples either side, which leaves a sample of hysteresis */
#define TR_TAU_EDGE (3 << 17)
#define TR_STEP_MAX 65536
#define TR_FARROW_STEPS 128
#define TR_WORD_CENTER (1 << 23)
#define TR_WORD_MAX ((1 << 24) - 1)
#define TR_ACC_W 41
#define TR_GARDNER_DELAY 12
#define TR_PRESET_BEATS 32
#define TR_PRESET_READY 48
#define TR_PRESET_LAG 6
#define TR_CORDIC_STEPS 14
#define TR_LOCK_BEATS 32
#define TR_HOLD_CYCLES 58
#define TR_BOOST_CYCLES 512
#define TR_HISTORY 16
#define TR_TRACK_QUIET 63
/* Words of the predictor, and the words left to the loop */
#define TR_WORD_HISTORY 64
#define TR_LOOP_WORDS 15
#define TR_LEAD_MAX 32768

enum { SLIP_NONE = 0, SLIP_INSERT = 1, SLIP_DROP = 2 };

/* Sectors of the averaged timing vector, and no side yet */
enum { SECTOR_ON_TIME = 0, SECTOR_LATE = 1, SECTOR_HALF = 2, SECTOR_EARLY = 3, SIDE_NONE = -1 };

/* Confidence factor c of the slide detector at N = 4, 8, 16, 32 and 64 */
static const int tr_confidence[5] = {3, 4, 6, 8, 11};

#ifndef TDR_MODEL_DOUBLE
static const int tr_cordic_angle[TR_CORDIC_STEPS] = {8192, 4836, 2555, 1297, 651, 326, 163,
                                                     81,   41,   20,   10,   5,   3,   1};
#endif

typedef struct {
  unsigned kp_shift;
  unsigned ki_shift;
  unsigned kc_shift;
  unsigned preset_enable;
} tr_settings_t;

struct tdr_tr {
  int n;
  int log2n;
  tr_settings_t active;

  /* Cycles since reset or clear */
  int64_t cycle;

  /* First cycle after reset or clear whose beat can be valid */
  int64_t first_valid;

  /* Input beats, their valid marks and Farrow phases by cycle */
  tdr_smp_beat_t input[TR_HISTORY];
  int valid_hist[TR_HISTORY];
  tdr_acc_t tau_hist[TR_HISTORY];
  int flag_hist[TR_HISTORY];
  tdr_acc_t gardner[TR_HISTORY];
  tdr_acc_t vector_re[TR_HISTORY];
  tdr_acc_t vector_im[TR_HISTORY];
  tdr_acc_t preset_re[TR_HISTORY];
  tdr_acc_t preset_im[TR_HISTORY];
  tdr_smp_beat_t last_out;

  /* Predictor: u(t) - 2^23 of the word written at the end of cycle t */
  int synth_delay;
  tdr_acc_t word_hist[TR_WORD_HISTORY];

  /* Loop registers */
  tdr_acc_t tau;
  int flag;
  /* tau stood at the window edge in its last update */
  int stop;
  tdr_acc_t pstep;
  tdr_acc_t istep;
  tdr_acc_t fstep;
  tdr_acc_t avg;
  tdr_acc_t fsum;
  tdr_acc_t centre;
  tdr_acc_t acc;
  int64_t word;
  int lock_count;
  int locked;
  int hold;
  int hold_count;
  /* Acquisition boost of the loop gains */
  int boost;
  int boost_count;

  /* Slide detector and track loss */
  tdr_acc_t average_re;
  tdr_acc_t average_im;
  int previous;
  int side;
  int armed;
  int settle;
  int on_time;
  tdr_acc_t step;
  tdr_acc_t spread;
  int slide;
  int slide_pending;
  int track_lost;
  int quiet_count;

  /* Preset */
  int preset_active;
  int64_t preset_start;
  tdr_acc_t preset_acc_re;
  tdr_acc_t preset_acc_im;
  tdr_acc_t preset_tau;
};

static int64_t floor_div(int64_t a, int64_t b)
{
  int64_t q = a / b;
  return (a % b != 0 && ((a < 0) != (b < 0))) ? q - 1 : q;
}

#ifdef TDR_MODEL_DOUBLE
/* Cubic Lagrange weight i at u / steps */
static double tr_weight(int i, double u, double steps)
{
  double numerator;
  switch (i) {
    case 0:
      numerator = -u * (u - steps) * (u - 2 * steps);
      break;
    case 1:
      numerator = 3 * (u + steps) * (u - steps) * (u - 2 * steps);
      break;
    case 2:
      numerator = -3 * (u + steps) * u * (u - 2 * steps);
      break;
    default:
      numerator = (u + steps) * u * (u - steps);
      break;
  }
  return numerator / (6.0 * steps * steps * steps);
}
#endif

/* Cubic Lagrange weight i at u / steps in Q14, the fe and tr table formula */
int tdr_lagrange_weight(int i, int u, int steps)
{
  int64_t U = steps;
  int64_t numerator;
  switch (i) {
    case 0:
      numerator = -(int64_t)u * (u - U) * (u - 2 * U);
      break;
    case 1:
      numerator = 3 * (u + U) * (u - U) * (u - 2 * U);
      break;
    case 2:
      numerator = -3 * (u + U) * (int64_t)u * (u - 2 * U);
      break;
    default:
      numerator = (u + U) * (int64_t)u * (u - U);
      break;
  }
  return (int)floor_div(numerator * 16384 + 3 * U * U * U, 6 * U * U * U);
}

static void tr_default_settings(tdr_tr_t *tr)
{
  tr->active.kp_shift = 2;
  tr->active.ki_shift = 4 + (unsigned)tr->log2n;
  tr->active.kc_shift = 3 + (unsigned)tr->log2n;
  tr->active.preset_enable = 1;
}

/* Every register except the active settings */
static void tr_clear_state(tdr_tr_t *tr)
{
  tr->cycle = 0;
  memset(tr->input, 0, sizeof(tr->input));
  memset(tr->valid_hist, 0, sizeof(tr->valid_hist));
  memset(tr->word_hist, 0, sizeof(tr->word_hist));
  memset(tr->tau_hist, 0, sizeof(tr->tau_hist));
  memset(tr->flag_hist, 0, sizeof(tr->flag_hist));
  memset(tr->gardner, 0, sizeof(tr->gardner));
  memset(tr->vector_re, 0, sizeof(tr->vector_re));
  memset(tr->vector_im, 0, sizeof(tr->vector_im));
  memset(tr->preset_re, 0, sizeof(tr->preset_re));
  memset(tr->preset_im, 0, sizeof(tr->preset_im));
  memset(&tr->last_out, 0, sizeof(tr->last_out));
  tr->tau = 0;
  tr->flag = SLIP_NONE;
  tr->stop = 0;
  tr->pstep = 0;
  tr->istep = 0;
  tr->fstep = 0;
  tr->avg = 0;
  tr->fsum = 0;
  tr->centre = 0;
  tr->acc = 0;
  tr->word = TR_WORD_CENTER;
  tr->lock_count = 0;
  tr->locked = 0;
  tr->hold = 0;
  tr->hold_count = 0;
  tr->boost = 0;
  tr->boost_count = 0;
  tr->average_re = 0;
  tr->average_im = 0;
  tr->previous = SECTOR_ON_TIME;
  tr->side = SIDE_NONE;
  tr->armed = 0;
  tr->settle = 0;
  tr->on_time = 0;
  tr->step = 0;
  tr->spread = 0;
  tr->slide = SLIP_NONE;
  tr->slide_pending = SLIP_NONE;
  tr->track_lost = 0;
  tr->quiet_count = 0;
  tr->preset_active = 0;
  tr->preset_start = 0;
  tr->preset_acc_re = 0;
  tr->preset_acc_im = 0;
  tr->preset_tau = 0;
}

void tdr_tr_reset(tdr_tr_t *tr)
{
  tr_default_settings(tr);
  tr_clear_state(tr);
}

tdr_tr_t *tdr_tr_new(int sym_per_clk)
{
  tdr_tr_t *tr = calloc(1, sizeof(*tr));
  tr->n = sym_per_clk;
  while ((1 << tr->log2n) < sym_per_clk) {
    tr->log2n++;
  }
  tr->synth_delay = tdr_tr_synth_delay(sym_per_clk);
  tr->first_valid = tdr_fe_latency(sym_per_clk) + tdr_cdc_latency(sym_per_clk) + 1;
  tdr_tr_reset(tr);
  return tr;
}

void tdr_tr_free(tdr_tr_t *tr) { free(tr); }

static const tdr_smp_beat_t *tr_beat(const tdr_tr_t *tr, int64_t cycle)
{
  static const tdr_smp_beat_t zero;
  if (cycle < 0 || cycle <= tr->cycle - TR_HISTORY) {
    return &zero;
  }
  return &tr->input[cycle % TR_HISTORY];
}

/* Input sample at position index of beat b, reaching into b-1 and b+1 */
static tdr_cplx_t tr_sample(const tdr_tr_t *tr, int64_t beat, int pol, int index)
{
  int samples = 2 * tr->n;
  int64_t which = beat;
  if (index < 0) {
    which = beat - 1;
    index += samples;
  } else if (index >= samples) {
    which = beat + 1;
    index -= samples;
  }
  const tdr_smp_beat_t *source = tr_beat(tr, which);
  return pol == 0 ? source->x[index] : source->y[index];
}

static void tr_farrow(const tdr_tr_t *tr, int64_t beat, tdr_acc_t tau, tdr_smp_beat_t *out)
{
  int samples = 2 * tr->n;
  memset(out, 0, sizeof(*out));
#ifdef TDR_MODEL_DOUBLE
  double position = tau / (double)TR_TAU_ONE;
  int f = (int)floor(position);
  double mu = position - f;
  double weight[4];
  for (int i = 0; i < 4; i++) {
    weight[i] = tr_weight(i, mu, 1.0);
  }
#else
  int f = (int)(tau >> 18);
  int u = (int)((tau >> 11) & (TR_FARROW_STEPS - 1));
  int64_t weight[4];
  for (int i = 0; i < 4; i++) {
    weight[i] = tdr_lagrange_weight(i, u, TR_FARROW_STEPS);
  }
#endif
  for (int pol = 0; pol < 2; pol++) {
    tdr_cplx_t *dest = pol == 0 ? out->x : out->y;
    for (int j = 0; j < samples; j++) {
      tdr_acc_t sum_re = 0;
      tdr_acc_t sum_im = 0;
      for (int i = 0; i < 4; i++) {
        tdr_cplx_t s = tr_sample(tr, beat, pol, j + f - 1 + i);
        sum_re += (tdr_acc_t)s.re * weight[i];
        sum_im += (tdr_acc_t)s.im * weight[i];
      }
#ifdef TDR_MODEL_DOUBLE
      dest[j].re = sum_re;
      dest[j].im = sum_im;
#else
      dest[j].re = (tdr_num_t)tdr_sat(tdr_round_shift(sum_re, 14), TDR_SMP_W);
      dest[j].im = (tdr_num_t)tdr_sat(tdr_round_shift(sum_im, 14), TDR_SMP_W);
#endif
    }
  }
}

/* Gardner sum of one output beat, lane 0 left out on a slip */
static tdr_acc_t tr_gardner(const tdr_tr_t *tr, const tdr_smp_beat_t *o, int slip)
{
  int samples = 2 * tr->n;
  tdr_acc_t sum = 0;
  for (int pol = 0; pol < 2; pol++) {
    const tdr_cplx_t *now = pol == 0 ? o->x : o->y;
    const tdr_cplx_t *before = pol == 0 ? tr->last_out.x : tr->last_out.y;
    for (int k = slip ? 1 : 0; k < tr->n; k++) {
      tdr_cplx_t centre = now[2 * k];
      tdr_cplx_t previous = k == 0 ? before[samples - 2] : now[2 * k - 2];
      tdr_cplx_t middle = k == 0 ? before[samples - 1] : now[2 * k - 1];
      sum += (tdr_acc_t)(centre.re - previous.re) * middle.re;
      sum += (tdr_acc_t)(centre.im - previous.im) * middle.im;
    }
  }
  return TDR_SHR(sum, tr->log2n);
}

/* Square-law timing vector of one output beat, both polarizations. The
   neighbour term of sample 0 takes the last sample of the beat before, so
   that Vi has as many positive terms as negative ones. */
static void tr_vector(const tdr_tr_t *tr, const tdr_smp_beat_t *o, tdr_acc_t *vr, tdr_acc_t *vi)
{
  int samples = 2 * tr->n;
  tdr_acc_t sum_re = 0;
  tdr_acc_t sum_im = 0;
  for (int pol = 0; pol < 2; pol++) {
    const tdr_cplx_t *s = pol == 0 ? o->x : o->y;
    const tdr_cplx_t *before = pol == 0 ? tr->last_out.x : tr->last_out.y;
    for (int j = 0; j < samples; j++) {
      tdr_cplx_t neighbour = j > 0 ? s[j - 1] : before[samples - 1];
      tdr_acc_t power = (tdr_acc_t)s[j].re * s[j].re + (tdr_acc_t)s[j].im * s[j].im;
      tdr_acc_t cross = (tdr_acc_t)s[j].re * neighbour.re + (tdr_acc_t)s[j].im * neighbour.im;
      sum_re += (j & 1) ? -power : power;
      sum_im += (j & 1) ? -cross : cross;
    }
  }
  *vr = TDR_SHR(sum_re, tr->log2n);
  *vi = TDR_SHR(sum_im, tr->log2n);
}

static int tr_sector(tdr_acc_t re, tdr_acc_t im)
{
  tdr_acc_t magnitude = im < 0 ? -im : im;
  if (re > magnitude) {
    return SECTOR_ON_TIME;
  }
  if (-re > magnitude) {
    return SECTOR_HALF;
  }
  return im >= 0 ? SECTOR_LATE : SECTOR_EARLY;
}

/* Feed-forward timing estimate terms of one input beat */
static void tr_preset_terms(const tdr_tr_t *tr, const tdr_smp_beat_t *beat, tdr_acc_t *xr, tdr_acc_t *xi)
{
  int count = tdr_min(2 * tr->n, 32);
  *xr = 0;
  *xi = 0;
  for (int pol = 0; pol < 2; pol++) {
    const tdr_cplx_t *s = pol == 0 ? beat->x : beat->y;
    for (int j = 0; j < count; j++) {
      tdr_acc_t power = (tdr_acc_t)s[j].re * s[j].re + (tdr_acc_t)s[j].im * s[j].im;
      *xr += (j & 1) ? -power : power;
      if (j > 0) {
        tdr_acc_t cross = (tdr_acc_t)s[j].re * s[j - 1].re + (tdr_acc_t)s[j].im * s[j - 1].im;
        *xi += (j & 1) ? -cross : cross;
      }
    }
  }
}

/* Vectoring CORDIC, angle of (xr, xi) in 2^16 per turn */
static tdr_acc_t tr_cordic(tdr_acc_t xr, tdr_acc_t xi)
{
#ifdef TDR_MODEL_DOUBLE
  double angle = atan2(xi, xr) / TDR_TWO_PI * 65536.0;
  return angle < 0 ? angle + 65536.0 : angle;
#else
  int64_t x = xr;
  int64_t y = xi;
  int64_t z = 0;
  if (xr < 0) {
    x = -xr;
    y = -xi;
    z = 32768;
  }
  for (int k = 0; k < TR_CORDIC_STEPS; k++) {
    int64_t x_next;
    int64_t y_next;
    if (y < 0) {
      x_next = x - (y >> k);
      y_next = y + (x >> k);
      z -= tr_cordic_angle[k];
    } else {
      x_next = x + (y >> k);
      y_next = y - (x >> k);
      z += tr_cordic_angle[k];
    }
    x = x_next;
    y = y_next;
  }
  return z & 0xffff;
#endif
}

static tdr_acc_t tr_abs(tdr_acc_t value) { return value < 0 ? -value : value; }

static tdr_acc_t tr_clip(tdr_acc_t value, tdr_acc_t low, tdr_acc_t high)
{
  return value < low ? low : (value > high ? high : value);
}

static int tr_valid(const tdr_tr_t *tr, int64_t beat)
{
  if (beat < 0 || beat <= tr->cycle - TR_HISTORY) {
    return 0;
  }
  return tr->valid_hist[beat % TR_HISTORY];
}

/* Phase P(b) of the words that cdc holds for beat b, in units of tau */
static tdr_acc_t tr_predicted(const tdr_tr_t *tr, int64_t beat)
{
  tdr_acc_t sum = 0;
  for (int64_t t = beat - tr->synth_delay; t <= beat - TR_LOOP_WORDS; t++) {
    if (t >= 0) {
      sum += tr->word_hist[t % TR_WORD_HISTORY];
    }
  }
  return TDR_SHR(sum * (tdr_acc_t)tr->n, 13);
}

void tdr_tr_step(tdr_tr_t *tr, const tdr_tr_in_t *in, tdr_tr_out_t *out)
{
  int64_t t = tr->cycle;
  tr_settings_t cfg = tr->active;

  /* Register this cycle's input, zero for an invalid beat, Farrow phase and preset terms.
     Marks before first_valid are ignored because those beats can still hold
     samples that fe took before the reset or clear. */
  int beat_valid = in->valid && t >= tr->first_valid;
  if (beat_valid) {
    tr->input[t % TR_HISTORY] = in->data;
  } else {
    memset(&tr->input[t % TR_HISTORY], 0, sizeof(tr->input[0]));
  }
  tr->valid_hist[t % TR_HISTORY] = beat_valid;
  tr->tau_hist[t % TR_HISTORY] = tr->tau;
  tr->flag_hist[t % TR_HISTORY] = tr->flag;
  tr_preset_terms(tr, &tr->input[t % TR_HISTORY], &tr->preset_re[t % TR_HISTORY],
                  &tr->preset_im[t % TR_HISTORY]);

  /*
   * Output beat b = t-5, on the outputs in cycle t+1 with the phase of cycle
   * b+2. The output register of an invalid beat holds zeros, and the
   * detectors read that register.
   */
  int64_t b = t - (TR_LATENCY - 1);
  int valid = tr_valid(tr, b);
  tdr_acc_t tau_b = b + 2 >= 0 ? tr->tau_hist[(b + 2) % TR_HISTORY] : 0;
  int flag_b = b + 2 >= 0 ? tr->flag_hist[(b + 2) % TR_HISTORY] : SLIP_NONE;
  int slip = valid ? flag_b : SLIP_NONE;
  tdr_smp_beat_t o;
  tr_farrow(tr, b, tau_b, &o);
  if (!valid) {
    memset(&o, 0, sizeof(o));
  }
  tr->gardner[(t + 1) % TR_HISTORY] = tr_gardner(tr, &o, slip != SLIP_NONE);
  tr_vector(tr, &o, &tr->vector_re[(t + 1) % TR_HISTORY], &tr->vector_im[(t + 1) % TR_HISTORY]);
  tr->last_out = o;

  /* Loop registers written at the end of cycle t */
  int64_t e_beat_cycle = t - TR_GARDNER_DELAY + 6;
  tdr_acc_t error = e_beat_cycle >= 1 ? tr->gardner[e_beat_cycle % TR_HISTORY] : 0;
  int kp = tr->boost ? tdr_max((int)cfg.kp_shift - 1, 0) : (int)cfg.kp_shift;
  /* At the window edge the integrator alone closes the loop, so it keeps its tracking gain */
  int ki = tr->boost && !tr->stop ? tdr_max((int)cfg.ki_shift - 2, 0) : (int)cfg.ki_shift;
  tdr_acc_t pstep = tr_clip(TDR_SHR(error, kp), -65536, 65536);
  tdr_acc_t istep = TDR_SHR(error * (tdr_acc_t)(1 << 24), ki);
  /* The loop stands still in the preset hold, while fe reports a loss of signal and for an invalid beat */
  int error_valid = tr_valid(tr, t - TR_GARDNER_DELAY);
  tdr_acc_t avg = error_valid ? tr->avg + TDR_SHR(error - tr->avg, 4) : tr->avg;
  int loop_held = tr->hold || in->los || !error_valid;
  if (loop_held) {
    pstep = 0;
    istep = 0;
  }

  /* The predictor's lead of beat t-1, from the words that cdc holds for it */
  tdr_acc_t lead = tr_clip(tr_predicted(tr, t - 1) - tr_predicted(tr, t - 2), -TR_LEAD_MAX, TR_LEAD_MAX);
  tdr_acc_t moved = tr->tau - tr_clip(tr->pstep + tr->fstep, -TR_STEP_MAX, TR_STEP_MAX) - lead;
  /* The part of the integrator beyond the word's range steps the Farrow phase */
  tdr_acc_t excess = TDR_SHR(tr->acc, 16);
  int beyond = excess > TR_WORD_CENTER - 1 || excess < -TR_WORD_CENTER;

  /* During the acquisition boost, and inside the word's range, tau stops at
     the window edge instead of wrapping, so the pull-in cannot slip */
  int edge = tr->boost && !beyond;
  int flag = SLIP_NONE;
  int stop = edge && (moved >= TR_TAU_EDGE || moved < -TR_TAU_EDGE);
  tdr_acc_t tau = moved;
  if (moved >= TR_TAU_EDGE) {
    tau = edge ? TR_TAU_EDGE - 1 : moved - TR_TAU_WRAP;
    flag = edge ? SLIP_NONE : SLIP_INSERT;
  } else if (moved < -TR_TAU_EDGE) {
    tau = edge ? -TR_TAU_EDGE : moved + TR_TAU_WRAP;
    flag = edge ? SLIP_NONE : SLIP_DROP;
  }
  /* The recentring term is registered from the phase of the cycle before,
     and a slide kicks the integrator by a symbol per 256 beats instead */
  tdr_acc_t fsum = loop_held ? 0 : tr->istep - tr->centre;
  if (!loop_held && tr->slide != SLIP_NONE) {
    tdr_acc_t kick = (tdr_acc_t)((int64_t)1 << (40 - tr->log2n));
    fsum = tr->slide == SLIP_DROP ? kick : -kick;
  }
  tdr_acc_t acc = (tdr_acc_t)TDR_SAT(tr->acc + tr->fsum, TR_ACC_W);

  if (excess > TR_WORD_CENTER - 1) {
    excess -= TR_WORD_CENTER - 1;
  } else if (excess < -TR_WORD_CENTER) {
    excess += TR_WORD_CENTER;
  } else {
    excess = 0;
  }

  /* Beyond the word's range the phase sweeps the window from wrap to wrap,
     and recentring it would wind the integrator past the line rate. It is
     kept while the track is lost, where the slide count needs it. */
  tdr_acc_t centre = beyond && !tr->track_lost ? 0 : TDR_SHR(tr->tau * (tdr_acc_t)65536, cfg.kc_shift);
  tdr_acc_t fstep = loop_held ? 0 : TDR_SHR(excess * (tdr_acc_t)tr->n, 13);
  int64_t word = (int64_t)tr_clip(TR_WORD_CENTER + TDR_SHR(tr->acc, 16), 0, TR_WORD_MAX);

  /* Timing vector averages, from the vector of beat t-12 */
  int average_shift = tdr_max(9 - tr->log2n, 0);
  tdr_acc_t vector_re = e_beat_cycle >= 1 ? tr->vector_re[e_beat_cycle % TR_HISTORY] : 0;
  tdr_acc_t vector_im = e_beat_cycle >= 1 ? tr->vector_im[e_beat_cycle % TR_HISTORY] : 0;
  tdr_acc_t average_re = loop_held ? 0 : tr->average_re + TDR_SHR(vector_re - tr->average_re, average_shift);
  tdr_acc_t average_im = loop_held ? 0 : tr->average_im + TDR_SHR(vector_im - tr->average_im, average_shift);

  /* Step between the vectors read one and two cycles back, and its spread */
  int64_t last_cycle = e_beat_cycle - 1;
  int64_t earlier_cycle = e_beat_cycle - 2;
  tdr_acc_t last_re = last_cycle >= 1 ? tr->vector_re[last_cycle % TR_HISTORY] : 0;
  tdr_acc_t last_im = last_cycle >= 1 ? tr->vector_im[last_cycle % TR_HISTORY] : 0;
  tdr_acc_t earlier_re = earlier_cycle >= 1 ? tr->vector_re[earlier_cycle % TR_HISTORY] : 0;
  tdr_acc_t earlier_im = earlier_cycle >= 1 ? tr->vector_im[earlier_cycle % TR_HISTORY] : 0;
  tdr_acc_t step = tr_abs(last_re - earlier_re) + tr_abs(last_im - earlier_im);
  tdr_acc_t spread = loop_held ? 0 : tr->spread + TDR_SHR(tr->step - tr->spread, average_shift + 2);

  /* Only a vector well above the noise of the averages may set or clear a side */
  int confidence = tr_confidence[tdr_min(tdr_max(tr->log2n - 2, 0), 4)];
  tdr_acc_t average_size = tr_abs(tr->average_re) + tr_abs(tr->average_im);
  int confident = tr->track_lost || 64 * average_size >= confidence * tr->spread;

  /* Slide test on the averages held in this cycle */
  int sector = tr_sector(tr->average_re, tr->average_im);
  int side = tr->side;
  int slide = SLIP_NONE;
  int testing = tr->armed && tr->on_time && !loop_held;
  if (in->acquire) {
    side = SIDE_NONE;
  } else if (testing && (sector == SECTOR_LATE || sector == SECTOR_EARLY)) {
    if (tr->previous == SECTOR_HALF && tr->side != SIDE_NONE && tr->side != sector) {
      slide = sector == SECTOR_EARLY ? SLIP_DROP : SLIP_INSERT;
    }
    if (confident || slide != SLIP_NONE) {
      side = sector;
    } else if (tr->side != sector) {
      side = SIDE_NONE;
    }
  } else if (testing && sector == SECTOR_ON_TIME && confident) {
    side = SIDE_NONE;
  }
  int armed = in->acquire ? 0 : (tr->armed || tr->locked);

  /* Settling of the averages since the last hold */
  int settle_full = (1 << (average_shift + 2)) - 1;
  int settled = tr->settle == settle_full;
  int settle = loop_held ? 0 : tdr_min(tr->settle + 1, settle_full);
  int on_time = in->acquire ? 0
                            : (tr->on_time || (tr->armed && !loop_held && settled && sector == SECTOR_ON_TIME));

  /* Track loss on a slide, a clipped Farrow step or the integrator at either
     end of its range, until 64 quiet cycles. The double build never
     saturates, so its integrator never reaches an end. */
  tdr_acc_t step_sum = tr->pstep + tr->fstep;
  tdr_acc_t acc_end = (tdr_acc_t)(((int64_t)1 << (TR_ACC_W - 1)) - 1);
  int at_limit = step_sum > TR_STEP_MAX || step_sum < -TR_STEP_MAX || tr->acc == acc_end ||
                tr->acc == -acc_end - 1;
  int track_lost = tr->track_lost;
  int quiet_count = tr->quiet_count;
  if (in->acquire) {
    track_lost = 0;
    quiet_count = 0;
  } else if (tr->armed && (tr->slide != SLIP_NONE || at_limit)) {
    track_lost = 1;
    quiet_count = 0;
  } else if (tr->track_lost) {
    track_lost = tr->quiet_count != TR_TRACK_QUIET;
    quiet_count = (tr->quiet_count + 1) & TR_TRACK_QUIET;
  }

  /* Lock from the average of beat t-13, never while the track is lost, held over an invalid beat */
  int lock_valid = tr_valid(tr, t - TR_GARDNER_DELAY - 1);
  tdr_acc_t magnitude = tr->avg < 0 ? -tr->avg : tr->avg;
  int in_range = magnitude < 4096;
  int lock_count = tr->lock_count;
  int locked = tr->locked;
  if (in->acquire || track_lost) {
    lock_count = 0;
    locked = 0;
  } else if (lock_valid) {
    lock_count = in_range ? tdr_min(tr->lock_count + 1, TR_LOCK_BEATS) : 0;
    if (magnitude >= 8192) {
      locked = 0;
    } else if (in_range && tr->lock_count == TR_LOCK_BEATS - 1) {
      locked = 1;
    }
  }

  /* The loop is held for 58 cycles after an acquire with the preset enabled */
  int hold = tr->hold;
  int hold_count = tr->hold_count;
  if (tr->hold) {
    hold = tr->hold_count != 1;
    hold_count = tr->hold_count - 1;
  }
  int boost = tr->boost;
  int boost_count = tr->boost_count;
  if (tr->boost) {
    boost = tr->boost_count != 1;
    boost_count = tr->boost_count - 1;
  }

  /* Preset window, CORDIC and the tau write */
  if (tr->preset_active) {
    int64_t age = t - tr->preset_start;
    if (age >= 1 && age <= TR_PRESET_BEATS) {
      int64_t source = t - TR_PRESET_LAG;
      if (source >= 0) {
        tr->preset_acc_re += tr->preset_re[source % TR_HISTORY];
        tr->preset_acc_im += tr->preset_im[source % TR_HISTORY];
      }
    } else if (age == TR_PRESET_BEATS + 1) {
      tdr_acc_t xr = (tdr_acc_t)TDR_SAT(TDR_SHR(tr->preset_acc_re, 9), 22);
      tdr_acc_t xi = (tdr_acc_t)TDR_SAT(TDR_SHR(tr->preset_acc_im, 9), 22);
      tdr_acc_t z = tr_cordic(xr, xi);
#ifdef TDR_MODEL_DOUBLE
      double turn = -z;
      if (turn < -32768.0) {
        turn += 65536.0;
      }
      tr->preset_tau = turn * 8.0;
#else
      tr->preset_tau = (tdr_acc_t)((int16_t)(uint16_t)((-z) & 0xffff)) * 8;
#endif
    } else if (age == TR_PRESET_READY) {
      if (cfg.preset_enable) {
        tau = tr->preset_tau;
        flag = SLIP_NONE;
        stop = 0;
      }
      tr->preset_active = 0;
    }
  }
  if (in->acquire) {
    if (cfg.preset_enable) {
      hold = 1;
      hold_count = TR_HOLD_CYCLES;
    }
    boost = 1;
    boost_count = TR_BOOST_CYCLES;
    tr->preset_active = 1;
    tr->preset_start = t;
    tr->preset_acc_re = 0;
    tr->preset_acc_im = 0;
  }

  tr->tau = tau;
  tr->flag = flag;
  tr->stop = stop;
  tr->word_hist[t % TR_WORD_HISTORY] = (tdr_acc_t)(word - TR_WORD_CENTER);
  tr->pstep = pstep;
  tr->istep = istep;
  tr->fstep = fstep;
  tr->avg = avg;
  tr->fsum = fsum;
  tr->centre = centre;
  tr->acc = acc;
  tr->word = word;
  tr->lock_count = lock_count;
  tr->locked = locked;
  tr->hold = hold;
  tr->hold_count = hold_count;
  tr->boost = boost;
  tr->boost_count = boost_count;
  tr->average_re = average_re;
  tr->average_im = average_im;
  tr->previous = sector;
  tr->side = side;
  tr->armed = armed;
  tr->settle = settle;
  tr->on_time = on_time;
  tr->step = step;
  tr->spread = spread;
  tr->slide = slide;
  tr->track_lost = track_lost;
  tr->quiet_count = quiet_count;

  if (in->cfg_load) {
    tr->active.kp_shift = in->cfg_pend.kp_shift;
    tr->active.ki_shift = in->cfg_pend.ki_shift;
    tr->active.kc_shift = in->cfg_pend.kc_shift;
    tr->active.preset_enable = in->cfg_pend.preset_enable;
  }

  /* A slide goes with the beat of the cycle in which its flag is held, or the
     next one if that beat carries a wrap */
  if (slip == SLIP_NONE && valid) {
    slip = tr->slide_pending != SLIP_NONE ? tr->slide_pending : tr->slide;
    tr->slide_pending = SLIP_NONE;
  } else if (valid) {
    tr->slide_pending = tr->slide;
  } else {
    tr->slide_pending = SLIP_NONE;
  }

  /* Outputs in cycle t+1 */
  memset(out, 0, sizeof(*out));
  out->valid = valid;
  out->data = o;
  if (slip == SLIP_INSERT) {
    out->erase = 1;
  }
  out->slip.valid = slip != SLIP_NONE;
  out->slip.drop = slip == SLIP_DROP;
  out->slip.lane = 0;
  out->slip_drop = slip == SLIP_DROP;
  out->slip_insert = slip == SLIP_INSERT;
  out->synth_word = (uint32_t)tr->word;
  out->locked = tr->locked;
  out->track_lost = tr->track_lost;
  out->timing_error = (int)tdr_sat((int64_t)tr->avg, 16);
  out->phase = valid ? (tdr_num_t)tau_b : 0;

  tr->cycle++;
  if (in->clear) {
    tr_clear_state(tr);
    memset(out, 0, sizeof(*out));
    out->synth_word = TR_WORD_CENTER;
  }
}
