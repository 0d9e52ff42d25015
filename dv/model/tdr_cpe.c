/* Model of the carrier phase estimator (tdr_cpe) */
#include "tdr_model_int.h"

#define CPE_RING 8192
#define CPE_BEATS 256
#define CPE_MAX_WINDOW 256
#define CPE_QUARTER 16384
#define CPE_EIGHTH 8192
#define CPE_LOCK_BEATS 256
#define CPE_LOCK_HALF 16
#define CPE_LARGE_LEVEL 229
#define CPE_PAIR_BEATS 256
#define CPE_FREQ_FRACTION 16
#define CPE_FREQ_LIMIT 10240
#define CPE_FREQ_SAMPLE_DELAY 3

/* Middle ring of 16-QAM, and the turn exp(j*4*atan(1/2)) in 2^-10 */
#define CPE_MIDDLE_LOW 78643
#define CPE_MIDDLE_HIGH 183501
#define CPE_TURN_COS (-287)
#define CPE_TURN_SIN 983
#define CPE_TURN_SHIFT 10
#define CPE_ROTATE_DROP 6

typedef struct {
  tdr_cplx_t x[TDR_MAX_SYM_PER_CLK];
  tdr_cplx_t y[TDR_MAX_SYM_PER_CLK];
  uint64_t erase;
  tdr_side_t side;
  uint16_t ramp_x[TDR_MAX_SYM_PER_CLK];
  uint16_t ramp_y[TDR_MAX_SYM_PER_CLK];
  /* Unwrap slips, and a change of the joint lock, which the lock flag ignores */
  int slip[2];
  int turn_slip;
  /* Joint turn J of each lane */
  uint64_t turn;
} cpe_beat_t;

typedef struct {
  cpe_beat_t beat;
  int window;
  int window_fine;
  unsigned threshold;
  /* Lanes that feed the fine stage and the joint lock */
  uint64_t fine;
  uint64_t joint;
  /* Lanes in 128-SP-QAM or PS-QPSK, used or not, and the format of lane 0 */
  uint64_t joint_format;
  tdr_format_t format0;
  /* PS-QPSK lanes: the joint lock takes sign bits only, and x returns D back */
  uint64_t signs;
  int stale;
  int64_t clock;
  /* phi of x at lane 0, for the frequency return */
  uint16_t phase_x0;
} cpe_entry_t;

struct tdr_cpe {
  int n;
  int latency;
  /* Stage offsets from the input clock */
  int coarse_read;
  int coarse_done;
  int fine_read;
  int unwrap;
  int return_delay;
  int pal_latency;
  int foe_latency;
  int64_t clock;
  int delay;
  tdr_gen_track_t track;

  /* Window inputs, coarse estimates and total phases by position, entries by clock */
  tdr_cplx_t v[2][CPE_RING];
  tdr_cplx_t q[2][CPE_RING];
  tdr_acc_t e[2][CPE_RING];
  unsigned char e_valid[2][CPE_RING];
  uint16_t total[2][CPE_RING];
  unsigned char lock_used[CPE_RING];
  unsigned char lock_odd[CPE_RING];
  int last_turn;
  int last_joint;
  cpe_entry_t entry[CPE_BEATS];

  /* Unwrap state per polarization */
  tdr_acc_t last_e[2];
  int last_valid[2];
  int quarter[2];

  int lock_count;
  /* stat_o.locked as shown in this clock */
  int locked_shown;
  /* Frequency return G, 16 fraction bits (exact in the double build) */
  tdr_acc_t freq_g;
  int log2n;
  /* Clears by clock, for the clocks that stop a frequency sample */
  unsigned char clear_at[CPE_BEATS];
  tdr_drop_t drop;
  int64_t clear_clock;

  /* Pair test: the open block, the level, and updates two and one clocks away */
  int pair_beats;
  int64_t pair_minority;
  int64_t pair_used;
  int pair_random;
  int pair_due[2];
  int pair_value[2];

  tdr_cpe_cases_t cases;
};

static void cpe_lock_window(const tdr_cpe_t *cpe, int64_t position, int *odd, int *used);

static void cpe_pair_restart(tdr_cpe_t *cpe)
{
  cpe->pair_beats = 0;
  cpe->pair_minority = 0;
  cpe->pair_used = 0;
}

/*
 * Pair test of the beat leaving now, which entered in clock source: the
 * minority of lane 0's joint lock window over blocks of 256 beats.
 */
static void cpe_pair_test(tdr_cpe_t *cpe, const cpe_entry_t *entry, int64_t source)
{
  if (entry->format0 != TDR_FMT_SP_128QAM) {
    cpe_pair_restart(cpe);
    cpe->pair_due[1] = 1;
    cpe->pair_value[1] = 0;
    return;
  }
  int odd;
  int used;
  cpe_lock_window(cpe, (int64_t)cpe->n * source, &odd, &used);
  if (used == 0) {
    return;
  }
  cpe->pair_minority += tdr_min(odd, used - odd);
  cpe->pair_used += used;
  cpe->pair_beats++;
  if (cpe->pair_beats == CPE_PAIR_BEATS) {
    cpe->pair_due[1] = 1;
    cpe->pair_value[1] = 4 * cpe->pair_minority > cpe->pair_used;
    cpe_pair_restart(cpe);
  }
}

void tdr_cpe_reset(tdr_cpe_t *cpe)
{
  cpe->clock = 0;
  cpe->delay = 0;
  tdr_gen_track_reset(&cpe->track);
  memset(cpe->v, 0, sizeof(cpe->v));
  memset(cpe->q, 0, sizeof(cpe->q));
  memset(cpe->e, 0, sizeof(cpe->e));
  memset(cpe->e_valid, 0, sizeof(cpe->e_valid));
  memset(cpe->total, 0, sizeof(cpe->total));
  memset(cpe->lock_used, 0, sizeof(cpe->lock_used));
  memset(cpe->lock_odd, 0, sizeof(cpe->lock_odd));
  cpe->last_turn = 0;
  cpe->last_joint = 0;
  cpe_pair_restart(cpe);
  cpe->pair_random = 0;
  memset(cpe->entry, 0, sizeof(cpe->entry));
  for (int i = 0; i < CPE_BEATS; i++) {
    cpe->entry[i].clock = -1;
  }
  memset(cpe->last_e, 0, sizeof(cpe->last_e));
  memset(cpe->last_valid, 0, sizeof(cpe->last_valid));
  memset(cpe->quarter, 0, sizeof(cpe->quarter));
  cpe->lock_count = 0;
  cpe->locked_shown = 0;
  cpe->freq_g = 0;
  memset(cpe->clear_at, 0, sizeof(cpe->clear_at));
  cpe->drop.left = 0;
  cpe->clear_clock = -1;
  memset(&cpe->cases, 0, sizeof(cpe->cases));
}

tdr_cpe_t *tdr_cpe_new(int sym_per_clk)
{
  tdr_cpe_t *cpe = calloc(1, sizeof(*cpe));
  cpe->n = sym_per_clk;
  cpe->latency = tdr_cpe_latency(sym_per_clk);
  cpe->coarse_read = tdr_cpe_coarse_read(sym_per_clk);
  cpe->coarse_done = tdr_cpe_coarse_done(sym_per_clk);
  cpe->fine_read = tdr_cpe_fine_read(sym_per_clk);
  cpe->unwrap = tdr_cpe_unwrap(sym_per_clk);
  cpe->return_delay = tdr_return_delay(sym_per_clk);
  cpe->pal_latency = tdr_pal_latency(sym_per_clk);
  cpe->foe_latency = tdr_foe_latency(sym_per_clk);
  while ((1 << cpe->log2n) < sym_per_clk) {
    cpe->log2n++;
  }
  tdr_drop_init(&cpe->drop, cpe->latency);
  tdr_cpe_reset(cpe);
  return cpe;
}

void tdr_cpe_set_return_delay(tdr_cpe_t *cpe, int return_delay) { cpe->return_delay = return_delay; }

void tdr_cpe_cases(const tdr_cpe_t *cpe, tdr_cpe_cases_t *cases) { *cases = cpe->cases; }

void tdr_cpe_free(tdr_cpe_t *cpe)
{
  if (cpe == NULL) {
    return;
  }
  free(cpe);
}

static int64_t cpe_slot(int64_t position) { return ((position % CPE_RING) + CPE_RING) % CPE_RING; }

static tdr_acc_t cpe_signed(tdr_acc_t value)
{
#ifdef TDR_MODEL_DOUBLE
  double wrapped = fmod(value, 65536.0);
  if (wrapped >= 32768.0) {
    wrapped -= 65536.0;
  } else if (wrapped < -32768.0) {
    wrapped += 65536.0;
  }
  return wrapped;
#else
  return (tdr_acc_t)tdr_phase_signed(value);
#endif
}

static uint16_t cpe_phase(tdr_acc_t value)
{
#ifdef TDR_MODEL_DOUBLE
  double wrapped = fmod(value, 65536.0);
  if (wrapped < 0) {
    wrapped += 65536.0;
  }
  return (uint16_t)((int64_t)llround(wrapped) & 0xffff);
#else
  return tdr_phase_wrap(value);
#endif
}

static int cpe_window(unsigned setting)
{
  if (setting == 0) {
    return 1;
  }
  return setting > CPE_MAX_WINDOW ? CPE_MAX_WINDOW : (int)setting;
}

/* 0 keeps the fine stage off */
static int cpe_window_fine(unsigned setting)
{
  return setting > CPE_MAX_WINDOW ? CPE_MAX_WINDOW : (int)setting;
}

/* Derotation, exact in the double build */
static tdr_cplx_t cpe_derotate(tdr_cplx_t value, tdr_acc_t angle)
{
#ifdef TDR_MODEL_DOUBLE
  double radians = TDR_TWO_PI * angle / 65536.0;
  double c = cos(radians);
  double s = sin(radians);
  tdr_cplx_t out;
  out.re = value.re * c + value.im * s;
  out.im = value.im * c - value.re * s;
  return out;
#else
  return tdr_rotate(value, tdr_phase_wrap(angle));
#endif
}

/* Fourth power of a derotated symbol, exact in the double build */
static tdr_cplx_t cpe_fourth_power(tdr_cplx_t z)
{
#ifdef TDR_MODEL_DOUBLE
  double a = (z.re * z.re - z.im * z.im) / 512.0;
  double b = 2.0 * z.re * z.im / 512.0;
  tdr_cplx_t w;
  w.re = (a * a - b * b) / 256.0;
  w.im = 2.0 * a * b / 256.0;
  return w;
#else
  return tdr_fourth_power(z);
#endif
}

/*
 * Angle that the coarse derotation applied. The rotator drops the low 6 bits
 * of its phase, and the turn back must use the same angle, or the two
 * truncations leave a bias in the fine estimate.
 */
static tdr_acc_t cpe_applied(tdr_acc_t angle)
{
#ifdef TDR_MODEL_DOUBLE
  return angle;
#else
  return TDR_SHR(angle, CPE_ROTATE_DROP) * (1 << CPE_ROTATE_DROP);
#endif
}

static int cpe_at_rail(tdr_num_t value) { return value >= 2047 || value <= -2048; }

/*
 * Fine-stage input of a derotated symbol: its fourth power, with a middle-ring
 * symbol turned by exp(+/-j*4*atan(1/2)) onto the fourth powers of the other
 * two rings. The sign of w.im is the hard decision between 3+j and 1+3j.
 */
static tdr_cplx_t cpe_fine_input(tdr_cpe_t *cpe, tdr_cplx_t z)
{
  tdr_cplx_t w = cpe_fourth_power(z);
  tdr_acc_t power = (tdr_acc_t)z.re * z.re + (tdr_acc_t)z.im * z.im;
  tdr_cplx_t r = w;
  if (power >= CPE_MIDDLE_LOW && power <= CPE_MIDDLE_HIGH) {
    int sign = w.im >= 0 ? 1 : -1;
#ifdef TDR_MODEL_DOUBLE
    r.re = (-7.0 * w.re - sign * 24.0 * w.im) / 25.0;
    r.im = (sign * 24.0 * w.re - 7.0 * w.im) / 25.0;
#else
    tdr_acc_t re = CPE_TURN_COS * (tdr_acc_t)w.re - sign * CPE_TURN_SIN * (tdr_acc_t)w.im;
    tdr_acc_t im = sign * CPE_TURN_SIN * (tdr_acc_t)w.re + CPE_TURN_COS * (tdr_acc_t)w.im;
    r.re = (tdr_num_t)TDR_SAT(TDR_SHR(re + (1 << (CPE_TURN_SHIFT - 1)), CPE_TURN_SHIFT), TDR_SYM_W);
    r.im = (tdr_num_t)TDR_SAT(TDR_SHR(im + (1 << (CPE_TURN_SHIFT - 1)), CPE_TURN_SHIFT), TDR_SYM_W);
#endif
    cpe->cases.middle[sign > 0 ? 0 : 1]++;
  }
  if (cpe_at_rail(r.re) || cpe_at_rail(r.im)) {
    cpe->cases.rail++;
  }
  return r;
}

/* Sum of a window input over the window around position */
static void cpe_window_sum(const tdr_cplx_t *ring, int64_t position, int window, tdr_acc_t *re,
                           tdr_acc_t *im)
{
  int half = window / 2;
  *re = 0;
  *im = 0;
  for (int64_t i = position - half; i < position - half + window; i++) {
    if (i >= 0) {
      *re += ring[cpe_slot(i)].re;
      *im += ring[cpe_slot(i)].im;
    }
  }
}

/* Coarse estimate and fine-stage input of the beat that entered in clock source */
static void cpe_coarse(tdr_cpe_t *cpe, const cpe_entry_t *entry, int64_t source)
{
  int n = cpe->n;
  const cpe_beat_t *beat = &entry->beat;
  for (int pol = 0; pol < 2; pol++) {
    const tdr_cplx_t *data = pol == 0 ? beat->x : beat->y;
    for (int k = 0; k < n; k++) {
      int64_t position = (int64_t)n * source + k;
      int64_t slot = cpe_slot(position);
      tdr_acc_t sum_re;
      tdr_acc_t sum_im;
      cpe_window_sum(cpe->v[pol], position, entry->window, &sum_re, &sum_im);
      int valid = !entry->stale && !(sum_re == 0 && sum_im == 0);
      tdr_acc_t e = 0;
      if (valid) {
        tdr_acc_t theta = tdr_cordic_angle(sum_re, sum_im);
        e = TDR_SHR(cpe_signed(theta + 32768), 2);
      }
      cpe->e[pol][slot] = e;
      cpe->e_valid[pol][slot] = (unsigned char)valid;

      /* Neighbours on either side of +/-pi/4 */
      int64_t before = cpe_slot(position - 1);
      if (valid && cpe->e_valid[pol][before] && ((entry->fine >> k) & 1)) {
        tdr_acc_t step = e - cpe->e[pol][before];
        if (step > CPE_EIGHTH || step < -CPE_EIGHTH) {
          cpe->cases.straddle++;
        }
      }

      /* Back in the input's frame, so that the fine window sums against e[n] */
      tdr_cplx_t q = {0, 0};
      if (!entry->stale && ((entry->fine >> k) & 1)) {
        tdr_acc_t applied = cpe_applied(e);
        tdr_cplx_t r = cpe_fine_input(cpe, cpe_derotate(data[k], applied));
        q = cpe_derotate(r, -4 * applied);
      }
      cpe->q[pol][slot] = q;
    }
  }
}

/* D4 parity bit of one component, as in det */
static int cpe_parity(tdr_num_t value, int signs_only)
{
  int negative = value < 0;
  int large = !signs_only && (value < 0 ? -value : value) >= CPE_LARGE_LEVEL;
  return negative ^ large;
}

/* Quarter turn of y by the joint lock, j*u with the negation saturated */
static tdr_cplx_t cpe_quarter_turn(tdr_cplx_t value)
{
  tdr_cplx_t out;
  out.re = (tdr_num_t)TDR_SAT(-(tdr_acc_t)value.im, TDR_SYM_W);
  out.im = value.re;
  return out;
}

/* Fine estimate, unwrap and derotation of the beat that entered in clock source */
static void cpe_unwrap(tdr_cpe_t *cpe, cpe_entry_t *entry, int64_t source, unsigned threshold)
{
  int n = cpe->n;
  cpe_beat_t *beat = &entry->beat;
  beat->slip[0] = 0;
  beat->slip[1] = 0;

  for (int pol = 0; pol < 2; pol++) {
    const uint16_t *ramp = pol == 0 ? beat->ramp_x : beat->ramp_y;
    tdr_cplx_t *data = pol == 0 ? beat->x : beat->y;
    for (int k = 0; k < n; k++) {
      int64_t position = (int64_t)n * source + k;
      int64_t slot = cpe_slot(position);
      uint16_t phi = 0;
      if (entry->stale) {
        cpe->last_valid[pol] = 0;
        cpe->last_e[pol] = 0;
        cpe->quarter[pol] = 0;
      } else {
        tdr_acc_t f = cpe->e[pol][slot];
        int fine_valid = 0;
        if (entry->window_fine > 0) {
          tdr_acc_t sum_re;
          tdr_acc_t sum_im;
          cpe_window_sum(cpe->q[pol], position, entry->window_fine, &sum_re, &sum_im);
          if (!(sum_re == 0 && sum_im == 0)) {
            f = TDR_SHR(cpe_signed(tdr_cordic_angle(sum_re, sum_im) + 32768), 2);
            fine_valid = 1;
          }
        }
        int valid = cpe->e_valid[pol][slot] || fine_valid;
        if (!valid) {
          f = 0;
        }

        int turn = 0;
        tdr_acc_t diff = f - cpe->last_e[pol];
        if (valid && cpe->last_valid[pol]) {
          turn = diff >= CPE_EIGHTH ? -1 : (diff < -CPE_EIGHTH ? 1 : 0);
        }
        tdr_acc_t step = diff + CPE_QUARTER * turn;
        if (valid && cpe->last_valid[pol] && beat->side.valid) {
          tdr_acc_t size = step < 0 ? -step : step;
          if (size > (tdr_acc_t)threshold) {
            beat->slip[pol] = 1;
          }
        }
        cpe->quarter[pol] = (cpe->quarter[pol] + turn) & 3;
        phi = cpe_phase(f + CPE_QUARTER * cpe->quarter[pol]);
        cpe->last_e[pol] = f;
        cpe->last_valid[pol] = valid;
      }
      data[k] = tdr_rotate(data[k], phi);
      cpe->total[pol][slot] = (uint16_t)(ramp[k] + phi);
      if (pol == 0 && k == 0) {
        entry->phase_x0 = phi;
      }
    }
  }

  /* Parity of the derotated pair for the joint lock */
  for (int k = 0; k < n; k++) {
    int64_t slot = cpe_slot((int64_t)n * source + k);
    int used = !entry->stale && ((entry->joint >> k) & 1);
    int signs = (int)((entry->signs >> k) & 1);
    cpe->lock_used[slot] = (unsigned char)used;
    cpe->lock_odd[slot] =
        (unsigned char)(used && (cpe_parity(beat->x[k].re, signs) ^ cpe_parity(beat->x[k].im, signs) ^
                                 cpe_parity(beat->y[k].re, signs) ^ cpe_parity(beat->y[k].im, signs)));
  }
}

/* Odd and used positions of the joint lock window around position */
static void cpe_lock_window(const tdr_cpe_t *cpe, int64_t position, int *odd, int *used)
{
  *odd = 0;
  *used = 0;
  for (int64_t m = position - CPE_LOCK_HALF; m < position + CPE_LOCK_HALF; m++) {
    if (m >= 0) {
      *used += cpe->lock_used[cpe_slot(m)];
      *odd += cpe->lock_odd[cpe_slot(m)];
    }
  }
}

/*
 * Joint lock of the beat that entered in clock source: turn y where odd
 * parity dominates, in the joint formats only. A change counts as a slip of y
 * only between two positions in a joint format.
 */
static void cpe_joint_lock(tdr_cpe_t *cpe, cpe_beat_t *beat, int64_t source, int dropped,
                           uint64_t joint_format)
{
  int n = cpe->n;
  for (int k = 0; k < n; k++) {
    int64_t position = (int64_t)n * source + k;
    int joint = !dropped && ((joint_format >> k) & 1);
    int turn = 0;
    if (joint) {
      int odd;
      int used;
      cpe_lock_window(cpe, position, &odd, &used);
      turn = 2 * odd > used;
    }
    if (turn) {
      beat->y[k] = cpe_quarter_turn(beat->y[k]);
      beat->turn |= 1ull << k;
    }
    if (turn != cpe->last_turn && beat->side.valid && joint && cpe->last_joint) {
      beat->turn_slip = 1;
    }
    cpe->last_turn = turn;
    cpe->last_joint = joint;
  }
}

/* Frequency that foe's ramp used for a beat: the step between its lanes 0 and 1 */
static int cpe_ramp_step(const cpe_entry_t *entry)
{
  return (int)(int16_t)(uint16_t)(entry->beat.ramp_x[1] - entry->beat.ramp_x[0]);
}

/*
 * Frequency return: one sample from the beat that entered A_u + 3 clocks ago
 * and the one before it, the advance of the total phase of x over N symbols,
 * unless a clear came from the earlier beat to the later one's unwrap.
 * Unlocked, G restarts from foe's own frequency.
 */
static void cpe_frequency(tdr_cpe_t *cpe, int64_t source, int locked)
{
  if (source < 1) {
    return;
  }
  const cpe_entry_t *now = &cpe->entry[source % CPE_BEATS];
  const cpe_entry_t *before = &cpe->entry[(source - 1) % CPE_BEATS];
  if (now->clock != source || before->clock != source - 1 || !now->beat.side.valid ||
      !before->beat.side.valid) {
    return;
  }
  for (int64_t t = source - 1; t <= source + cpe->unwrap; t++) {
    if (cpe->clear_at[t % CPE_BEATS]) {
      return;
    }
  }
  int ramp = cpe_ramp_step(before);
  int advance = (int)(int16_t)(uint16_t)(now->phase_x0 - before->phase_x0);
  int64_t sample = (int64_t)cpe->n * ramp + advance;
  if (!locked) {
    cpe->freq_g = (tdr_acc_t)ramp * (1 << CPE_FREQ_FRACTION);
    return;
  }
  tdr_acc_t target = (tdr_acc_t)sample * (1 << (CPE_FREQ_FRACTION - cpe->log2n));
  cpe->freq_g += TDR_SHR(target - cpe->freq_g, 10 - cpe->log2n);
}

/* freq_o from G, rounded to whole units and clamped to foe's range */
static double cpe_frequency_out(const tdr_cpe_t *cpe)
{
#ifdef TDR_MODEL_DOUBLE
  double value = cpe->freq_g / 65536.0;
#else
  double value = (double)TDR_SHR(cpe->freq_g + (1 << (CPE_FREQ_FRACTION - 1)), CPE_FREQ_FRACTION);
#endif
  return value > CPE_FREQ_LIMIT ? CPE_FREQ_LIMIT : (value < -CPE_FREQ_LIMIT ? -CPE_FREQ_LIMIT : value);
}

void tdr_cpe_step(tdr_cpe_t *cpe, const tdr_cpe_in_t *in, tdr_cpe_out_t *out)
{
  int n = cpe->n;
  int64_t c = cpe->clock;
  const tdr_sym_beat_t *beat = &in->data;

  tdr_gen_track_step(&cpe->track, &in->pend, beat->side.commit_x);

  /* Store the beat and its fourth powers */
  cpe_entry_t *entry = &cpe->entry[c % CPE_BEATS];
  memset(entry, 0, sizeof(*entry));
  entry->clock = c;
  memcpy(entry->beat.x, beat->x, sizeof(beat->x));
  memcpy(entry->beat.y, beat->y, sizeof(beat->y));
  entry->beat.erase = beat->erase;
  entry->beat.side = beat->side;
  memcpy(entry->beat.ramp_x, in->ramp_x, sizeof(in->ramp_x));
  memcpy(entry->beat.ramp_y, in->ramp_y, sizeof(in->ramp_y));
  /* The commit beat takes the pending windows in every lane */
  entry->window = cpe_window(cpe->track.cfg_new.cpe.window);
  entry->window_fine = cpe_window_fine(cpe->track.cfg_new.cpe.window_fine);
  entry->threshold = cpe->track.cfg_new.cpe.slip_threshold;

  /* A force reaches beats already inside, at the stage that reads each field */
  if (in->pend.force) {
    for (int i = 0; i < CPE_BEATS; i++) {
      cpe_entry_t *stored = &cpe->entry[i];
      if (stored->clock < 0) {
        continue;
      }
      if (stored->clock >= c - cpe->coarse_read) {
        stored->window = cpe_window(in->pend.cfg.cpe.window);
      }
      if (stored->clock >= c - cpe->fine_read) {
        stored->window_fine = cpe_window_fine(in->pend.cfg.cpe.window_fine);
      }
      if (stored->clock >= c - cpe->unwrap) {
        stored->threshold = in->pend.cfg.cpe.slip_threshold;
      }
    }
  }
  for (int k = 0; k < n; k++) {
    int64_t position = (int64_t)n * c + k;
    tdr_format_t format = tdr_gen_format(&cpe->track, k);
    int used = beat->side.valid && !((beat->erase >> k) & 1);
    if (used && (format == TDR_FMT_PM_16QAM || format == TDR_FMT_SP_128QAM)) {
      entry->fine |= 1ull << k;
    }
    if (used && (format == TDR_FMT_SP_128QAM || format == TDR_FMT_PS_QPSK)) {
      entry->joint |= 1ull << k;
    }
    if (format == TDR_FMT_PS_QPSK) {
      entry->signs |= 1ull << k;
    }
    if (format == TDR_FMT_SP_128QAM || format == TDR_FMT_PS_QPSK) {
      entry->joint_format |= 1ull << k;
    }
    if (k == 0) {
      entry->format0 = format;
    }
    for (int pol = 0; pol < 2; pol++) {
      tdr_cplx_t s = pol == 0 ? beat->x[k] : beat->y[k];
      tdr_cplx_t v = {0, 0};
      if (used && tdr_fourth_selected(format, s)) {
        v = tdr_fourth_power(s);
      }
      cpe->v[pol][cpe_slot(position)] = v;
    }
  }

  /* Coarse estimate of the beat that entered A_e clocks ago */
  int64_t coarse = c - cpe->coarse_done;
  if (coarse >= 0 && cpe->entry[coarse % CPE_BEATS].clock == coarse) {
    cpe_coarse(cpe, &cpe->entry[coarse % CPE_BEATS], coarse);
  }

  /* Unwrap the beat that entered A_u clocks ago */
  int64_t source = c - cpe->unwrap;
  if (source >= 0 && cpe->entry[source % CPE_BEATS].clock == source) {
    cpe_entry_t *old = &cpe->entry[source % CPE_BEATS];
    cpe_unwrap(cpe, old, source, old->threshold);
  }

  /* freq_o shows G as held in this clock, then the sample of this clock updates G */
  double freq = cpe_frequency_out(cpe);
  cpe_frequency(cpe, c - cpe->unwrap - CPE_FREQ_SAMPLE_DELAY, cpe->locked_shown);

  /* A clear turns every beat that has entered stale */
  cpe->clear_at[c % CPE_BEATS] = (unsigned char)in->clear;
  if (in->clear) {
    cpe->clear_clock = c;
    memset(cpe->v, 0, sizeof(cpe->v));
    memset(cpe->q, 0, sizeof(cpe->q));
    memset(cpe->lock_used, 0, sizeof(cpe->lock_used));
    memset(cpe->lock_odd, 0, sizeof(cpe->lock_odd));
    for (int i = 0; i < CPE_BEATS; i++) {
      cpe_entry_t *stored = &cpe->entry[i];
      if (stored->clock > source && stored->clock <= c) {
        stored->stale = 1;
      }
    }
  }
  /* Joint lock and output of the beat that entered L-1 clocks ago */
  int64_t finish = c - (cpe->latency - 1);
  cpe_beat_t leaving;
  memset(&leaving, 0, sizeof(leaving));
  if (finish >= 0 && cpe->entry[finish % CPE_BEATS].clock == finish) {
    leaving = cpe->entry[finish % CPE_BEATS].beat;
    cpe_joint_lock(cpe, &leaving, finish, finish <= cpe->clear_clock,
                   cpe->entry[finish % CPE_BEATS].joint_format);
  }

  /* Pair test: a result shows in the second clock after its beat leaves */
  if (cpe->pair_due[0]) {
    cpe->pair_random = cpe->pair_value[0];
  }
  cpe->pair_due[0] = cpe->pair_due[1];
  cpe->pair_value[0] = cpe->pair_value[1];
  cpe->pair_due[1] = 0;
  cpe->pair_value[1] = 0;
  if (finish >= 0 && cpe->entry[finish % CPE_BEATS].clock == finish && finish > cpe->clear_clock) {
    cpe_pair_test(cpe, &cpe->entry[finish % CPE_BEATS], finish);
  }
  if (in->clear || cpe->delay == 0) {
    cpe_pair_restart(cpe);
    memset(cpe->pair_due, 0, sizeof(cpe->pair_due));
    cpe->pair_random = 0;
  }

  if (tdr_drop_step(&cpe->drop, in->clear)) {
    leaving.side.valid = 0;
    leaving.erase = 0;
    leaving.slip[0] = 0;
    leaving.slip[1] = 0;
    leaving.turn_slip = 0;
    leaving.turn = 0;
  }
  /* The lock flag is registered from the beats that left before this one */
  if (in->clear) {
    cpe->lock_count = 0;
  }
  int locked = cpe->lock_count >= CPE_LOCK_BEATS;
  if (leaving.side.valid) {
    cpe->lock_count = (leaving.slip[0] || leaving.slip[1]) ? 0 : tdr_min(cpe->lock_count + 1, CPE_LOCK_BEATS);
  }

  memset(out, 0, sizeof(*out));
  memcpy(out->data.x, leaving.x, sizeof(leaving.x));
  memcpy(out->data.y, leaving.y, sizeof(leaving.y));
  out->data.erase = leaving.erase;
  out->data.side = leaving.side;
  out->slip_x = leaving.slip[0];
  out->slip_y = leaving.slip[1] || leaving.turn_slip;
  out->locked = locked;
  out->pair_random = cpe->pair_random;
  out->turn = leaving.turn;
  out->freq = freq;
  out->freq_valid = locked;
  cpe->locked_shown = locked;

  /* Phase return for clock c+1 */
  int64_t eq_clock = c + 1 - cpe->return_delay + cpe->pal_latency + cpe->foe_latency;
  int lanes = tdr_eq_update_lanes(n);
  if (eq_clock >= 0 && cpe->entry[eq_clock % CPE_BEATS].clock == eq_clock) {
    for (int u = 0; u < lanes; u++) {
      int lane = u * n / lanes;
      int64_t position = (int64_t)n * eq_clock + lane;
      int64_t position_y = position - cpe->delay;
      /* PS-QPSK returns both phases of the aligned pair */
      int64_t position_x = ((cpe->entry[eq_clock % CPE_BEATS].signs >> lane) & 1) ? position_y : position;
      out->phase_x[u] = position_x >= 0 ? cpe->total[0][cpe_slot(position_x)] : 0;
      out->phase_y[u] = position_y >= 0 ? cpe->total[1][cpe_slot(position_y)] : 0;
    }
    out->phase_valid = cpe->entry[eq_clock % CPE_BEATS].beat.side.valid && eq_clock > cpe->clear_clock;
  }

  /* D through one register, clipped to the largest delay */
  cpe->delay = tdr_min((int)in->link.pol_delay, TDR_MAX_POL_DELAY);
  cpe->clock++;
}
