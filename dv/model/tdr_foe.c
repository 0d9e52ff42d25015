/* Model of the frequency offset estimator (tdr_foe) */
#include "tdr_model_int.h"

#define FOE_LIMIT 10240
#define FOE_LOCK_STEP 256
#define FOE_LOCK_BLOCKS 4
#define FOE_QUEUE 64

typedef struct {
  tdr_cplx_t x[TDR_MAX_SYM_PER_CLK];
  tdr_cplx_t y[TDR_MAX_SYM_PER_CLK];
  uint64_t erase;
  tdr_side_t side;
  uint16_t ramp_x[TDR_MAX_SYM_PER_CLK];
  uint16_t ramp_y[TDR_MAX_SYM_PER_CLK];
} foe_beat_t;

typedef struct {
  int valid;
  int64_t clock;
  tdr_acc_t estimate;
  int locked;
  /* The LO integrator takes the estimate, with this gain */
  int integrate;
  unsigned lo_shift;
} foe_update_t;

struct tdr_foe {
  int n;
  int log2n;
  int update_delay;
  int64_t clock;
  tdr_gen_track_t track;

  /* Estimate path */
  tdr_cplx_t last_v[2];
  int64_t block_count;
  unsigned block_log2;
  tdr_acc_t block_re;
  tdr_acc_t block_im;
  tdr_acc_t estimate;
  int lock_run;
  int locked;
  /* The block holds a valid beat from before acquisition */
  int block_held;
  /* Lock flag after the last block and the one before, for the update rule */
  int64_t lock_clock;
  int locked_before;
  foe_update_t queue[FOE_QUEUE];

  /* LO integrator L and the slewed word S, 16 fraction bits below the word LSB */
  int64_t lo;
  int64_t slewed;

  /* Visible registers */
  tdr_acc_t freq;
  int locked_out;
  /* F of this clock, chosen in the clock before */
  tdr_acc_t ramp_step;
  uint16_t base;

  tdr_pipe_t pipe;
  tdr_drop_t drop;
};

static void foe_clear_estimate(tdr_foe_t *foe)
{
  memset(foe->last_v, 0, sizeof(foe->last_v));
  foe->block_count = 0;
  foe->block_log2 = 0;
  foe->block_re = 0;
  foe->block_im = 0;
  foe->block_held = 0;
  foe->estimate = 0;
  foe->lock_run = 0;
  foe->locked = 0;
  foe->lock_clock = -2;
  foe->locked_before = 0;
  foe->lo = 0;
  memset(foe->queue, 0, sizeof(foe->queue));
  foe->freq = 0;
  foe->locked_out = 0;
  foe->ramp_step = 0;
  foe->base = 0;
}

void tdr_foe_reset(tdr_foe_t *foe)
{
  foe->clock = 0;
  tdr_gen_track_reset(&foe->track);
  foe_clear_estimate(foe);
  foe->slewed = 0;
  tdr_pipe_clear(&foe->pipe);
  foe->drop.left = 0;
}

tdr_foe_t *tdr_foe_new(int sym_per_clk)
{
  tdr_foe_t *foe = calloc(1, sizeof(*foe));
  foe->n = sym_per_clk;
  while ((1 << foe->log2n) < sym_per_clk) {
    foe->log2n++;
  }
  foe->update_delay = 26 + (foe->log2n + 2) / 2;
  tdr_pipe_init(&foe->pipe, sizeof(foe_beat_t), tdr_foe_latency(sym_per_clk) - 1);
  tdr_drop_init(&foe->drop, tdr_foe_latency(sym_per_clk));
  tdr_foe_reset(foe);
  return foe;
}

void tdr_foe_lo(const tdr_foe_t *foe, int64_t *integrator, int64_t *slewed)
{
  *integrator = foe->lo;
  *slewed = foe->slewed;
}

void tdr_foe_free(tdr_foe_t *foe)
{
  if (foe == NULL) {
    return;
  }
  tdr_pipe_free(&foe->pipe);
  free(foe);
}

static tdr_acc_t foe_wrap_signed(tdr_acc_t value)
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

static uint16_t foe_phase(tdr_acc_t value)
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

enum { BLOCK_NONE = 0, BLOCK_LOCK = 1, BLOCK_ESTIMATE = 2 };

/* What a block average changes: nothing, only the lock count, or the estimate */
static int foe_block(tdr_foe_t *foe, int64_t clock, tdr_acc_t mean_re, tdr_acc_t mean_im, int held)
{
  /*
   * A dropped block keeps e, F and L, but one from before acquisition still
   * restarts the lock, because outage residue can fill every such block.
   */
  if (mean_re == 0 && mean_im == 0) {
    if (!held) {
      return BLOCK_NONE;
    }
    foe->locked_before = foe->locked;
    foe->lock_clock = clock;
    foe->lock_run = 0;
    foe->locked = 0;
    return BLOCK_LOCK;
  }

  /*
   * The lock count of a block is registered one clock after its estimate, so
   * an update one clock after the previous one sees the flag from before it.
   */
  int locked = foe->lock_clock <= clock - 2 ? foe->locked : foe->locked_before;

  tdr_acc_t angle = tdr_cordic_angle(mean_re, mean_im);
  tdr_acc_t next;
  if (locked) {
    /* A quarter of the way to the nearest alias, rounded */
#ifdef TDR_MODEL_DOUBLE
    tdr_acc_t d = foe_wrap_signed(angle - 4 * foe->estimate);
#else
    tdr_acc_t d = foe_wrap_signed(angle + 8 - 4 * foe->estimate);
#endif
    next = foe->estimate + TDR_SHR(d, 4);
    next = next > FOE_LIMIT ? FOE_LIMIT : (next < -FOE_LIMIT ? -FOE_LIMIT : next);
  } else {
    next = TDR_SHR(foe_wrap_signed(angle), 2);
  }
  tdr_acc_t change = next - foe->estimate;
  foe->locked_before = foe->locked;
  foe->lock_clock = clock;
  if (!held && change <= FOE_LOCK_STEP && change >= -FOE_LOCK_STEP) {
    foe->lock_run = tdr_min(foe->lock_run + 1, FOE_LOCK_BLOCKS);
  } else {
    foe->lock_run = 0;
  }
  foe->locked = foe->lock_run >= FOE_LOCK_BLOCKS;
  foe->estimate = next;
  return BLOCK_ESTIMATE;
}

/* The slewed word's next value: L itself without a limit or within reach, else 4r closer */
static int64_t foe_slew(int64_t lo, int64_t slewed, unsigned limit)
{
  int64_t step = 4 * (int64_t)limit;
  int64_t distance = lo - slewed;
  if (limit == 0 || (distance <= step && distance >= -step)) {
    return lo;
  }
  return distance > 0 ? slewed + step : slewed - step;
}

void tdr_foe_step(tdr_foe_t *foe, const tdr_foe_in_t *in, tdr_foe_out_t *out)
{
  int n = foe->n;
  int64_t c = foe->clock;
  const tdr_sym_beat_t *beat = &in->data;

  /* F of the next clock: cpe's frequency while both units are locked, else e */
  tdr_acc_t next_step = foe->freq;
  if (in->cpe_freq_valid && foe->locked_out) {
#ifdef TDR_MODEL_DOUBLE
    next_step = in->cpe_freq;
#else
    next_step = (tdr_acc_t)llround(in->cpe_freq);
#endif
  }

  /* The limit of this clock is that of the last lane of the beat before */
  unsigned limit = foe->track.active_cfg.foe.lo_slew;
  tdr_gen_track_step(&foe->track, &in->pend, beat->side.commit_x);

  /* Scheduled results: e and the status one clock before F */
  foe_update_t *due = &foe->queue[(c + 2) % FOE_QUEUE];
  if (due->valid && due->clock == c + 2) {
    foe->freq = due->estimate;
  }

  /*
   * L takes the estimate that freq shows in this clock, unless the word is
   * still on its way to L, and S moves towards the L held in this clock
   */
  int64_t slewed = foe_slew(foe->lo, foe->slewed, limit);
  int settled = limit == 0 || foe->slewed == foe->lo;
  foe_update_t *follow = &foe->queue[(c + 1) % FOE_QUEUE];
  if (follow->valid && follow->clock == c + 1) {
    foe->locked_out = follow->locked;
    if (follow->integrate && settled) {
#ifdef TDR_MODEL_DOUBLE
      foe->lo += (int64_t)(follow->estimate * 65536.0 / (double)(1u << follow->lo_shift));
#else
      foe->lo = tdr_sat(foe->lo + tdr_floor_shift((int64_t)follow->estimate * 65536, (int)follow->lo_shift), 32);
#endif
    }
  }
  foe->slewed = slewed;
  foe_update_t *now = &foe->queue[c % FOE_QUEUE];
  if (now->valid && now->clock == c) {
    now->valid = 0;
  }

  /* Ramp of this beat */
  foe_beat_t result;
  memset(&result, 0, sizeof(result));
  result.erase = beat->erase;
  result.side = beat->side;
  tdr_acc_t step = foe->ramp_step;
  for (int k = 0; k < n; k++) {
    result.ramp_x[k] = foe_phase((tdr_acc_t)foe->base + k * step);
    result.ramp_y[k] = foe_phase((tdr_acc_t)foe->base + (k + (int)in->link.pol_delay) * step);
    result.x[k] = tdr_rotate(beat->x[k], result.ramp_x[k]);
    result.y[k] = tdr_rotate(beat->y[k], result.ramp_y[k]);
  }
  if (beat->side.valid) {
    foe->base = foe_phase((tdr_acc_t)foe->base + n * step);
  }

  /* Estimate: fourth powers, pair products, block sum */
  if (beat->side.valid) {
    tdr_acc_t sum_re = 0;
    tdr_acc_t sum_im = 0;
    for (int pol = 0; pol < 2; pol++) {
      const tdr_cplx_t *symbols = pol == 0 ? beat->x : beat->y;
      tdr_cplx_t previous = foe->last_v[pol];
      for (int k = 0; k < n; k++) {
        tdr_cplx_t v = {0, 0};
        tdr_format_t format = tdr_gen_format(&foe->track, k);
        if (!((beat->erase >> k) & 1) && tdr_fourth_selected(format, symbols[k])) {
          v = tdr_fourth_power(symbols[k]);
        }
        tdr_acc_t q_re = (tdr_acc_t)v.re * previous.re + (tdr_acc_t)v.im * previous.im;
        tdr_acc_t q_im = (tdr_acc_t)v.im * previous.re - (tdr_acc_t)v.re * previous.im;
        sum_re += (tdr_acc_t)TDR_SAT(TDR_SHR(q_re + 128, 8), 16);
        sum_im += (tdr_acc_t)TDR_SAT(TDR_SHR(q_im + 128, 8), 16);
        previous = v;
      }
      foe->last_v[pol] = previous;
    }

    /* Block length from the configuration of the beat that starts it */
    const tdr_gen_cfg_t *cfg = &foe->track.cfg_new;
    if (foe->block_count == 0) {
      foe->block_log2 = cfg->foe.block_log2;
    }
    foe->block_re += sum_re;
    foe->block_im += sum_im;
    foe->block_held |= beat->side.acq == TDR_ACQ_RESET || beat->side.acq == TDR_ACQ_TIMING;
    foe->block_count++;
    if (foe->block_count >= ((int64_t)1 << foe->block_log2)) {
      tdr_acc_t mean_re = TDR_SHR(foe->block_re, foe->block_log2);
      tdr_acc_t mean_im = TDR_SHR(foe->block_im, foe->block_log2);
      int result = foe_block(foe, c, mean_re, mean_im, foe->block_held);
      if (result != BLOCK_NONE) {
        foe_update_t *slot = &foe->queue[(c + foe->update_delay) % FOE_QUEUE];
        slot->valid = 1;
        slot->clock = c + foe->update_delay;
        slot->estimate = foe->estimate;
        slot->locked = foe->locked;
        slot->integrate = result == BLOCK_ESTIMATE && cfg->foe.lo_enable;
        slot->lo_shift = cfg->foe.lo_shift;
      }
      foe->block_re = 0;
      foe->block_im = 0;
      foe->block_count = 0;
      foe->block_held = 0;
    }
  }

  foe->ramp_step = next_step;

  /* A clear zeroes L and keeps S, which then slews to zero */
  if (in->clear) {
    foe_clear_estimate(foe);
  }

  /* Input register and rotator */
  foe_beat_t leaving;
  tdr_pipe_step(&foe->pipe, &result, &leaving);
  memset(out, 0, sizeof(*out));
  memcpy(out->data.x, leaving.x, sizeof(leaving.x));
  memcpy(out->data.y, leaving.y, sizeof(leaving.y));
  out->data.erase = leaving.erase;
  out->data.side = leaving.side;
  if (tdr_drop_step(&foe->drop, in->clear)) {
    out->data.side.valid = 0;
    out->data.erase = 0;
  }
  memcpy(out->ramp_x, leaving.ramp_x, sizeof(leaving.ramp_x));
  memcpy(out->ramp_y, leaving.ramp_y, sizeof(leaving.ramp_y));
  out->lo_offset = (int)(int16_t)(uint16_t)(((uint64_t)foe->slewed >> 16) & 0xffff);
  out->locked = foe->locked_out;
  out->freq = (int)foe->freq;

  foe->clock++;
}
