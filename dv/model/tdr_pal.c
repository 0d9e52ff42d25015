/* Model of the polarization aligner (tdr_pal) */
#include "tdr_model_int.h"

#define PAL_BEATS 64
#define PAL_LEAD_BLOCK 1024
#define PAL_LEAD_DELAY 8

typedef struct {
  int64_t clock;
  tdr_cplx_t lead[TDR_MAX_SYM_PER_CLK];
  tdr_cplx_t lag[TDR_MAX_SYM_PER_CLK];
  uint64_t erase;
  tdr_side_t side;
  int slip_valid;
  int slip_drop;
  int slip_lane;
  tdr_format_t format_lane0;
} pal_entry_t;

struct tdr_pal {
  int n;
  int latency;
  int delay;
  int64_t clock;
  tdr_gen_track_t track;
  pal_entry_t entry[PAL_BEATS];

  /* PS-QPSK lead test */
  int last_swap;
  int lead_count;
  int64_t lead_sum[2][2];
  int lead_pulse[PAL_LEAD_DELAY + 1];

  tdr_drop_t drop;
};

void tdr_pal_reset(tdr_pal_t *pal)
{
  pal->clock = 0;
  pal->delay = 0;
  tdr_gen_track_reset(&pal->track);
  pal->last_swap = 0;
  pal->lead_count = 0;
  memset(pal->lead_sum, 0, sizeof(pal->lead_sum));
  memset(pal->lead_pulse, 0, sizeof(pal->lead_pulse));
  memset(pal->entry, 0, sizeof(pal->entry));
  for (int i = 0; i < PAL_BEATS; i++) {
    pal->entry[i].clock = -1;
  }
  pal->drop.left = 0;
}

tdr_pal_t *tdr_pal_new(int sym_per_clk)
{
  tdr_pal_t *pal = calloc(1, sizeof(*pal));
  pal->n = sym_per_clk;
  pal->latency = tdr_pal_latency(sym_per_clk);
  tdr_drop_init(&pal->drop, pal->latency);
  tdr_pal_reset(pal);
  return pal;
}

void tdr_pal_free(tdr_pal_t *pal) { free(pal); }

static const pal_entry_t *pal_entry(const tdr_pal_t *pal, int64_t clock)
{
  if (clock < 0) {
    return NULL;
  }
  const pal_entry_t *entry = &pal->entry[clock % PAL_BEATS];
  return entry->clock == clock ? entry : NULL;
}

void tdr_pal_step(tdr_pal_t *pal, const tdr_pal_in_t *in, tdr_pal_out_t *out)
{
  int n = pal->n;
  int64_t t = pal->clock;
  int delay = pal->delay;
  pal->delay = tdr_min((int)in->link.pol_delay, TDR_MAX_POL_DELAY);

  tdr_gen_track_step(&pal->track, &in->pend, in->data.side.commit_x);

  /* Store this beat as leading and lagging streams */
  pal_entry_t *entry = &pal->entry[t % PAL_BEATS];
  entry->clock = t;
  for (int k = 0; k < n; k++) {
    entry->lead[k] = in->pol_swap ? in->data.y[k] : in->data.x[k];
    entry->lag[k] = in->pol_swap ? in->data.x[k] : in->data.y[k];
  }
  entry->erase = in->data.erase;
  entry->side = in->data.side;
  entry->slip_valid = in->data.side.valid && in->data.side.slip.valid;
  entry->slip_drop = in->data.side.slip_drop;
  entry->slip_lane = in->data.side.slip.lane;
  entry->format_lane0 = tdr_gen_format(&pal->track, 0);

  /* Output of the beat that entered L-1 clocks ago */
  int64_t c = t - (pal->latency - 1);
  memset(out, 0, sizeof(*out));
  const pal_entry_t *now = pal_entry(pal, c);
  if (now != NULL) {
    out->data.side = now->side;
    out->data.side.commit_y.valid = 0;
    out->data.side.commit_y.lane = 0;
    out->data.side.frame_y.valid = 0;
    out->data.side.frame_y.lane = 0;
    for (int k = 0; k < n; k++) {
      int64_t position = (int64_t)n * c + k;

      /* Nearest slip mark 1 to D positions ahead */
      int shift = 0;
      int drop_pair = 0;
      for (int ahead = 1; ahead <= delay; ahead++) {
        int64_t s = position + ahead;
        const pal_entry_t *mark = pal_entry(pal, s / n);
        if (mark != NULL && mark->slip_valid && mark->slip_lane == (int)(s % n)) {
          if (!mark->slip_drop) {
            shift = 1;
          } else if (ahead < delay) {
            shift = -1;
          } else {
            drop_pair = 1;
          }
          break;
        }
      }

      int64_t read = position + delay + shift;
      const pal_entry_t *partner = pal_entry(pal, read / n);
      int lane = (int)(read % n);
      out->data.x[k] = now->lead[k];
      if (partner != NULL) {
        out->data.y[k] = partner->lag[lane];
      }
      int erased = (int)((now->erase >> k) & 1) | drop_pair;
      if (partner != NULL) {
        erased |= (int)((partner->erase >> lane) & 1);
      }
      out->data.erase |= (uint64_t)erased << k;
    }
  }

  if (tdr_drop_step(&pal->drop, in->clear)) {
    out->data.side.valid = 0;
    out->data.erase = 0;
  }

  /* Lead test on lane 0: the square of conj(u) * v for both hypotheses */
  int swap_changed = in->pol_swap != pal->last_swap;
  pal->last_swap = in->pol_swap;
  memmove(&pal->lead_pulse[0], &pal->lead_pulse[1], sizeof(int) * PAL_LEAD_DELAY);
  pal->lead_pulse[PAL_LEAD_DELAY] = 0;
  if (now != NULL && out->data.side.valid && !(out->data.erase & 1) && delay != 0 &&
      now->format_lane0 == TDR_FMT_PS_QPSK) {
    int64_t position = (int64_t)n * c;
    const pal_entry_t *lag_at = pal_entry(pal, position / n);
    int64_t ahead = position + delay;
    const pal_entry_t *lead_at = pal_entry(pal, ahead / n);
    tdr_cplx_t pair[2][2] = {{out->data.x[0], out->data.y[0]}, {{0, 0}, {0, 0}}};
    if (lag_at != NULL && lead_at != NULL) {
      pair[1][0] = lag_at->lag[0];
      pair[1][1] = lead_at->lead[ahead % n];
    }
    for (int h = 0; h < 2; h++) {
      int64_t ur = (int64_t)pair[h][0].re;
      int64_t ui = (int64_t)pair[h][0].im;
      int64_t vr = (int64_t)pair[h][1].re;
      int64_t vi = (int64_t)pair[h][1].im;
      int64_t sr = tdr_floor_shift(ur * vr + ui * vi, 12);
      int64_t si = tdr_floor_shift(ur * vi - ui * vr, 12);
      pal->lead_sum[h][0] += sr * sr - si * si;
      pal->lead_sum[h][1] += 2 * sr * si;
    }
    pal->lead_count++;
    if (pal->lead_count == PAL_LEAD_BLOCK) {
      int64_t measure[2];
      for (int h = 0; h < 2; h++) {
        int64_t re = tdr_floor_shift(pal->lead_sum[h][0], 10);
        int64_t im = tdr_floor_shift(pal->lead_sum[h][1], 10);
        measure[h] = (re < 0 ? -re : re) + (im < 0 ? -im : im);
      }
      pal->lead_pulse[PAL_LEAD_DELAY] = measure[1] > 2 * measure[0];
      pal->lead_count = 0;
      memset(pal->lead_sum, 0, sizeof(pal->lead_sum));
    }
  }
  if (swap_changed || in->clear) {
    pal->lead_count = 0;
    memset(pal->lead_sum, 0, sizeof(pal->lead_sum));
  }
  out->lead_swap = pal->lead_pulse[0];

  /* A clear empties the slip and erase histories, and keeps the data */
  if (in->clear) {
    for (int i = 0; i < PAL_BEATS; i++) {
      pal->entry[i].erase = 0;
      pal->entry[i].slip_valid = 0;
    }
  }

  pal->clock++;
}
