/* Model of the carrier phase estimator (tdr_cpe) */
#include "tdr_model_int.h"

#define CPE_RING 8192
#define CPE_BEATS 256
#define CPE_MAX_WINDOW 256
#define CPE_QUARTER 16384
#define CPE_EIGHTH 8192
#define CPE_LOCK_BEATS 256
#define CPE_UNWRAP_TO_OUT 4

typedef struct {
  tdr_cplx_t x[TDR_MAX_SYM_PER_CLK];
  tdr_cplx_t y[TDR_MAX_SYM_PER_CLK];
  uint64_t erase;
  tdr_side_t side;
  uint16_t ramp_x[TDR_MAX_SYM_PER_CLK];
  uint16_t ramp_y[TDR_MAX_SYM_PER_CLK];
  int slip[2];
} cpe_beat_t;

typedef struct {
  cpe_beat_t beat;
  int window;
  unsigned threshold;
  int stale;
  int64_t clock;
} cpe_entry_t;

struct tdr_cpe {
  int n;
  int latency;
  int return_delay;
  int pal_latency;
  int foe_latency;
  int64_t clock;
  int delay;
  tdr_gen_track_t track;

  /* Fourth powers and total phases by position, entries by clock */
  tdr_cplx_t v[2][CPE_RING];
  uint16_t total[2][CPE_RING];
  cpe_entry_t entry[CPE_BEATS];

  /* Unwrap state per polarization */
  tdr_acc_t last_e[2];
  int last_valid[2];
  int quarter[2];

  int lock_count;
  tdr_pipe_t pipe;
  tdr_drop_t drop;
  int64_t clear_clock;
};

void tdr_cpe_reset(tdr_cpe_t *cpe)
{
  cpe->clock = 0;
  cpe->delay = 0;
  tdr_gen_track_reset(&cpe->track);
  memset(cpe->v, 0, sizeof(cpe->v));
  memset(cpe->total, 0, sizeof(cpe->total));
  memset(cpe->entry, 0, sizeof(cpe->entry));
  for (int i = 0; i < CPE_BEATS; i++) {
    cpe->entry[i].clock = -1;
  }
  memset(cpe->last_e, 0, sizeof(cpe->last_e));
  memset(cpe->last_valid, 0, sizeof(cpe->last_valid));
  memset(cpe->quarter, 0, sizeof(cpe->quarter));
  cpe->lock_count = 0;
  tdr_pipe_clear(&cpe->pipe);
  cpe->drop.left = 0;
  cpe->clear_clock = -1;
}

tdr_cpe_t *tdr_cpe_new(int sym_per_clk)
{
  tdr_cpe_t *cpe = calloc(1, sizeof(*cpe));
  cpe->n = sym_per_clk;
  cpe->latency = tdr_cpe_latency(sym_per_clk);
  cpe->return_delay = tdr_return_delay(sym_per_clk);
  cpe->pal_latency = tdr_pal_latency(sym_per_clk);
  cpe->foe_latency = tdr_foe_latency(sym_per_clk);
  tdr_pipe_init(&cpe->pipe, sizeof(cpe_beat_t), CPE_UNWRAP_TO_OUT - 1);
  tdr_drop_init(&cpe->drop, cpe->latency);
  tdr_cpe_reset(cpe);
  return cpe;
}

void tdr_cpe_set_return_delay(tdr_cpe_t *cpe, int return_delay) { cpe->return_delay = return_delay; }

void tdr_cpe_free(tdr_cpe_t *cpe)
{
  if (cpe == NULL) {
    return;
  }
  tdr_pipe_free(&cpe->pipe);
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

/* Unwrap of the beat that entered in clock source */
static void cpe_unwrap(tdr_cpe_t *cpe, cpe_entry_t *entry, int64_t source, unsigned threshold)
{
  int n = cpe->n;
  cpe_beat_t *beat = &entry->beat;
  int window = entry->window;
  int half = window / 2;
  beat->slip[0] = 0;
  beat->slip[1] = 0;

  for (int pol = 0; pol < 2; pol++) {
    const uint16_t *ramp = pol == 0 ? beat->ramp_x : beat->ramp_y;
    tdr_cplx_t *data = pol == 0 ? beat->x : beat->y;
    for (int k = 0; k < n; k++) {
      int64_t position = (int64_t)n * source + k;
      uint16_t phi = 0;
      if (entry->stale) {
        cpe->last_valid[pol] = 0;
        cpe->last_e[pol] = 0;
        cpe->quarter[pol] = 0;
      } else {
        tdr_acc_t sum_re = 0;
        tdr_acc_t sum_im = 0;
        for (int64_t i = position - half; i < position - half + window; i++) {
          if (i >= 0) {
            sum_re += cpe->v[pol][cpe_slot(i)].re;
            sum_im += cpe->v[pol][cpe_slot(i)].im;
          }
        }
        int valid = !(sum_re == 0 && sum_im == 0);
        tdr_acc_t e = 0;
        if (valid) {
          tdr_acc_t theta = tdr_cordic_angle(sum_re, sum_im);
          e = TDR_SHR(cpe_signed(theta + 32768), 2);
        }
        int turn = 0;
        tdr_acc_t diff = e - cpe->last_e[pol];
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
        phi = cpe_phase(e + CPE_QUARTER * cpe->quarter[pol]);
        cpe->last_e[pol] = e;
        cpe->last_valid[pol] = valid;
      }
      data[k] = tdr_rotate(data[k], phi);
      cpe->total[pol][cpe_slot(position)] = (uint16_t)(ramp[k] + phi);
    }
  }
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
  /* The commit beat takes the pending window in every lane */
  entry->window = cpe_window(cpe->track.cfg_new.cpe.window);
  entry->threshold = cpe->track.cfg_new.cpe.slip_threshold;

  /* A force reaches beats already inside, at the window and the slip stages */
  if (in->pend.force) {
    for (int i = 0; i < CPE_BEATS; i++) {
      cpe_entry_t *stored = &cpe->entry[i];
      if (stored->clock >= 0 && stored->clock >= c - cpe->latency + 24) {
        stored->window = cpe_window(in->pend.cfg.cpe.window);
      }
      if (stored->clock >= 0 && stored->clock >= c - cpe->latency + 4) {
        stored->threshold = in->pend.cfg.cpe.slip_threshold;
      }
    }
  }
  for (int k = 0; k < n; k++) {
    int64_t position = (int64_t)n * c + k;
    tdr_format_t format = tdr_gen_format(&cpe->track, k);
    for (int pol = 0; pol < 2; pol++) {
      tdr_cplx_t s = pol == 0 ? beat->x[k] : beat->y[k];
      tdr_cplx_t v = {0, 0};
      if (beat->side.valid && !((beat->erase >> k) & 1) && tdr_fourth_selected(format, s)) {
        v = tdr_fourth_power(s);
      }
      cpe->v[pol][cpe_slot(position)] = v;
    }
  }

  /* Unwrap the beat that entered L-3 clocks ago */
  int64_t source = c - (cpe->latency - CPE_UNWRAP_TO_OUT);
  cpe_beat_t result;
  memset(&result, 0, sizeof(result));
  if (source >= 0 && cpe->entry[source % CPE_BEATS].clock == source) {
    cpe_entry_t *old = &cpe->entry[source % CPE_BEATS];
    cpe_unwrap(cpe, old, source, old->threshold);
    result = old->beat;
  }

  /* A clear turns every beat that has entered stale */
  if (in->clear) {
    cpe->clear_clock = c;
    memset(cpe->v, 0, sizeof(cpe->v));
    for (int i = 0; i < CPE_BEATS; i++) {
      cpe_entry_t *stored = &cpe->entry[i];
      if (stored->clock > source && stored->clock <= c) {
        stored->stale = 1;
      }
    }
  }

  /* Output three clocks after the unwrap */
  cpe_beat_t leaving;
  tdr_pipe_step(&cpe->pipe, &result, &leaving);
  if (tdr_drop_step(&cpe->drop, in->clear)) {
    leaving.side.valid = 0;
    leaving.erase = 0;
    leaving.slip[0] = 0;
    leaving.slip[1] = 0;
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
  out->slip_y = leaving.slip[1];
  out->locked = locked;

  /* Phase return for clock c+1 */
  int64_t eq_clock = c + 1 - cpe->return_delay + cpe->pal_latency + cpe->foe_latency;
  int lanes = tdr_eq_update_lanes(n);
  if (eq_clock >= 0 && cpe->entry[eq_clock % CPE_BEATS].clock == eq_clock) {
    for (int u = 0; u < lanes; u++) {
      int64_t position = (int64_t)n * eq_clock + u * n / lanes;
      int64_t position_y = position - cpe->delay;
      out->phase_x[u] = cpe->total[0][cpe_slot(position)];
      out->phase_y[u] = position_y >= 0 ? cpe->total[1][cpe_slot(position_y)] : 0;
    }
    out->phase_valid = cpe->entry[eq_clock % CPE_BEATS].beat.side.valid && eq_clock > cpe->clear_clock;
  }

  /* D through one register, clipped to the largest delay */
  cpe->delay = tdr_min((int)in->link.pol_delay, TDR_MAX_POL_DELAY);
  cpe->clock++;
}
