/* Model of the polarization aligner (tdr_pal) */
#include "tdr_model_int.h"

#define PAL_BEATS 64
#define PAL_LEAD_BLOCK 1024
/* The lead test reads the beat on x_o, and its pulse comes 8 clocks later */
#define PAL_LEAD_DELAY 7
#define PAL_REACH 4

typedef struct {
  int64_t clock;
  tdr_cplx_t lead[TDR_MAX_SYM_PER_CLK];
  tdr_cplx_t lag[TDR_MAX_SYM_PER_CLK];
  uint64_t erase;
  tdr_side_t side;
  int slip_valid;
  int slip_drop;
  int slip_lane;
} pal_entry_t;

/* The beat on the output in the current clock */
typedef struct {
  int present;
  int64_t clock;
  tdr_cplx_t x0;
  tdr_cplx_t y0;
  uint64_t erase;
  tdr_side_t side;
} pal_visible_t;

/* Violation counts of an output beat for the pair phase check */
typedef struct {
  int counted;
  int phase;
  int violations[2];
  unsigned hold;
} pal_check_t;

struct tdr_pal {
  int n;
  int latency;
  int delay;
  int64_t clock;
  tdr_gen_track_t track;
  /* Generations at the output, where a force acts on the beat then leaving */
  tdr_gen_track_t out_track;
  pal_visible_t visible;
  pal_entry_t entry[PAL_BEATS];

  /* PS-QPSK lead test */
  int last_swap;
  int lead_count;
  int64_t lead_sum[2][2];
  int lead_pulse[PAL_LEAD_DELAY + 1];

  /* PPM pair phase of the next beat to leave, and its check */
  int pair_phase;
  unsigned hold_count;
  int fix;
  pal_check_t shown;
  pal_check_t compared;

  tdr_drop_t drop;
};

void tdr_pal_reset(tdr_pal_t *pal)
{
  pal->clock = 0;
  pal->delay = 0;
  tdr_gen_track_reset(&pal->track);
  tdr_gen_track_reset(&pal->out_track);
  memset(&pal->visible, 0, sizeof(pal->visible));
  pal->last_swap = 0;
  pal->lead_count = 0;
  memset(pal->lead_sum, 0, sizeof(pal->lead_sum));
  memset(pal->lead_pulse, 0, sizeof(pal->lead_pulse));
  pal->pair_phase = 0;
  pal->hold_count = 0;
  pal->fix = 0;
  memset(&pal->shown, 0, sizeof(pal->shown));
  memset(&pal->compared, 0, sizeof(pal->compared));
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

/* Transmitted symbols that position p advances: 0 at an insert, 2 at a drop */
static int pal_advance(const tdr_pal_t *pal, int64_t position)
{
  int n = pal->n;
  const pal_entry_t *mark = pal_entry(pal, position / n);
  if (mark != NULL && mark->slip_valid && mark->slip_lane == (int)(position % n)) {
    return mark->slip_drop ? 2 : 0;
  }
  return 1;
}

/* Read offset o(n) and erasure z(n) of the y half of pair n */
static void pal_offset(const tdr_pal_t *pal, int64_t position, int delay, int *offset, int *erase)
{
  *offset = 0;
  *erase = 0;
  if (delay == 0) {
    return;
  }
  int f[2 * PAL_REACH + 2];
  int sum = -delay;
  for (int64_t p = position + 1; p <= position + delay - PAL_REACH - 1; p++) {
    sum += pal_advance(pal, p);
  }
  f[0] = sum;
  for (int o = -PAL_REACH; o <= PAL_REACH; o++) {
    sum += pal_advance(pal, position + delay + o);
    f[o + PAL_REACH + 1] = sum;
  }
  int chosen = PAL_REACH;
  for (int o = -PAL_REACH; o <= PAL_REACH; o++) {
    if (f[o + PAL_REACH + 1] >= 0) {
      chosen = o;
      break;
    }
  }
  *offset = chosen;
  *erase = f[chosen + PAL_REACH + 1] != 0 || f[0] >= 0;
}

/* Violations of a beat for both hypotheses of where the pairs start */
static void pal_violations(const tdr_sym_beat_t *beat, int n, int *violations)
{
  for (int h = 0; h < 2; h++) {
    violations[h] = 0;
    for (int k = h; k + 2 < n; k += 2) {
      for (int pol = 0; pol < 2; pol++) {
        const tdr_cplx_t *data = pol == 0 ? beat->x : beat->y;
        int first = abs((int)data[k].re) + abs((int)data[k].im) >= TDR_QPSK_AMPLITUDE;
        int second = abs((int)data[k + 1].re) + abs((int)data[k + 1].im) >= TDR_QPSK_AMPLITUDE;
        violations[h] += first == second;
      }
    }
  }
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

  /* The output's generation follows the commit mark of the beat on the output */
  tdr_mark_t shown_commit = {0, 0};
  if (pal->visible.present) {
    shown_commit = pal->visible.side.commit_x;
  }
  tdr_gen_track_step(&pal->out_track, &in->pend, shown_commit);

  /*
   * Pair phase check of the beat that left one clock ago. When a correction
   * was taken in the last clock, that beat still had the old phase.
   */
  int fix = 0;
  if (pal->compared.counted) {
    int h = pal->compared.phase ^ pal->fix;
    int other = pal->compared.violations[1 - h];
    int own = pal->compared.violations[h];
    if (other < own) {
      pal->hold_count++;
    } else if (other > own && pal->hold_count > 0) {
      pal->hold_count--;
    }
    if (pal->compared.hold != 0 && pal->hold_count >= pal->compared.hold) {
      pal->hold_count = 0;
      fix = 1;
      pal->pair_phase ^= 1;
    }
  }
  if (in->pend.force) {
    pal->pair_phase = 0;
  }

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

      /* Count transmitted symbols over the slip marks up to the y half */
      int shift;
      int drop_pair;
      pal_offset(pal, position, delay, &shift, &drop_pair);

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

  /* Pair phase of the leaving beat, then of its last lane for the next one */
  const tdr_side_t *side = &out->data.side;
  out->data.side.pair_phase = pal->pair_phase;
  if (side->valid) {
    int phase = pal->pair_phase;
    int commit = side->commit_x.valid;
    int commit_lane = side->commit_x.lane;
    if (commit) {
      phase = commit_lane & 1;
    }
    if (side->slip.valid && (!commit || side->slip.lane >= commit_lane)) {
      phase ^= 1;
    }
    pal->pair_phase = phase;
  }
  /*
   * The beat on the output in this clock is counted when every lane is PPM in
   * the output's generation and no force falls in this clock.
   */
  pal->compared = pal->shown;
  for (int k = 0; k < n; k++) {
    if (tdr_gen_format(&pal->out_track, k) != TDR_FMT_PPM_QPSK) {
      pal->compared.counted = 0;
    }
  }
  pal->compared.hold = tdr_gen_cfg(&pal->out_track, 0)->pal.ppm_hold;
  if (in->pend.force) {
    pal->compared.counted = 0;
  }
  memset(&pal->shown, 0, sizeof(pal->shown));
  if (now != NULL && side->valid && out->data.erase == 0 && !side->slip.valid && !side->commit_x.valid) {
    pal->shown.counted = 1;
    pal->shown.phase = side->pair_phase;
    pal_violations(&out->data, n, pal->shown.violations);
  }
  pal->fix = fix;

  /* Lead test on lane 0 of the beat on x_o: the square of conj(u) * v for both hypotheses */
  int swap_changed = in->pol_swap != pal->last_swap;
  pal->last_swap = in->pol_swap;
  memmove(&pal->lead_pulse[0], &pal->lead_pulse[1], sizeof(int) * PAL_LEAD_DELAY);
  pal->lead_pulse[PAL_LEAD_DELAY] = 0;
  const pal_visible_t *shown = &pal->visible;
  if (shown->present && shown->side.valid && !(shown->erase & 1) && delay != 0 &&
      tdr_gen_format(&pal->out_track, 0) == TDR_FMT_PS_QPSK) {
    int64_t position = (int64_t)n * shown->clock;
    const pal_entry_t *lag_at = pal_entry(pal, position / n);
    int64_t ahead = position + delay;
    const pal_entry_t *lead_at = pal_entry(pal, ahead / n);
    tdr_cplx_t pair[2][2] = {{shown->x0, shown->y0}, {{0, 0}, {0, 0}}};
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

  /* A clear empties the slip and erase histories and the phase check, and keeps the data */
  out->ppm_fix = fix;
  if (in->clear) {
    pal->pair_phase = 0;
    pal->hold_count = 0;
    pal->fix = 0;
    memset(&pal->shown, 0, sizeof(pal->shown));
    memset(&pal->compared, 0, sizeof(pal->compared));
    for (int i = 0; i < PAL_BEATS; i++) {
      pal->entry[i].erase = 0;
      pal->entry[i].slip_valid = 0;
    }
  }

  out->ppm_phase = pal->pair_phase;
  pal->visible.present = now != NULL;
  pal->visible.clock = c;
  pal->visible.x0 = out->data.x[0];
  pal->visible.y0 = out->data.y[0];
  pal->visible.erase = out->data.erase;
  pal->visible.side = out->data.side;
  pal->clock++;
}
