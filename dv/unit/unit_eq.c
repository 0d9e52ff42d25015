/* DPI-C side of the tdr_eq unit testbench: stimulus, model and checker */
#include <stdio.h>
#include <string.h>

#include "unit_stim.h"

#define RESET_CYCLES 4
#define REPORT_LIMIT 10
#define SIDE_FIELDS 12

typedef struct {
  const char *name;
  int cycles;
  double theta;
  double phi;
  int switches;
  int clears;
  int min_converged;
  unsigned mu_shift;
  unsigned block_log2;
  int min_singular;
} eq_test_t;

static const eq_test_t eq_tests[] = {
    {"cma", 4000, 0.5, 0.8, 0, 0, 1, 7, 1, 0},
    {"switch", 5000, 0.3, -0.6, 1, 0, 0, 7, 1, 0},
    {"clear", 5000, 0.9, 0.2, 0, 1, 0, 7, 1, 0},
    {"mixed", 4000, 0.785, 1.3, 0, 0, 0, 7, 1, 0},
    /* A large step on a 41-degree rotation keeps driving the determinant small */
    {"singular", 4000, 0.725, 1.2, 0, 0, 0, 4, 0, 1},
};

static struct {
  int n;
  int lanes;
  const eq_test_t *test;
  tdr_eq_t *model;
  stim_t stim;
  tdr_rng_t rng;
  int64_t cycle;
  int64_t since_start;
  int reset_left;
  tdr_acq_t acq;
  int pol_swap;
  int pending_y;
  int pending_y_beats;
  int pending_y_lane;
  tdr_format_t format_pend;
  tdr_eq_cfg_t cfg_pend;
  tdr_eq_out_t expected;
  int have_expected;
  long beats;
  long mismatched;
  long valid_beats;
  long converged_beats;
  long singular_events;
  long snapshots;
  int reported;
} tb;

int unit_eq_init(int sym_per_clk, int seed, const char *test, int latency, int return_delay)
{
  memset(&tb, 0, sizeof(tb));
  for (size_t i = 0; i < sizeof(eq_tests) / sizeof(eq_tests[0]); i++) {
    if (strcmp(test, eq_tests[i].name) == 0) {
      tb.test = &eq_tests[i];
    }
  }
  if (tb.test == NULL) {
    return 1;
  }
  if (latency != tdr_eq_latency(sym_per_clk)) {
    printf("unit eq: package eq_latency is %d, the model's is %d\n", latency,
           tdr_eq_latency(sym_per_clk));
    return 1;
  }
  tb.n = sym_per_clk;
  tb.lanes = tdr_eq_update_lanes(sym_per_clk);
  tb.model = tdr_eq_new(sym_per_clk);
  /* The history depth follows the package latencies of pal, foe and cpe */
  tdr_eq_set_return_delay(tb.model, return_delay);
  if (return_delay != tdr_return_delay(sym_per_clk)) {
    printf("unit eq: package return_delay is %d, the model's unit latencies give %d\n",
           return_delay, tdr_return_delay(sym_per_clk));
  }
  stim_init(&tb.stim, (uint64_t)seed * 104729u + 3u);
  tdr_rng_seed(&tb.rng, (uint64_t)seed + 1000u);
  tb.stim.noise_rms = 6.0;
  stim_set_jones(&tb.stim, tb.test->theta + 0.05 * (seed % 7), tb.test->phi);
  tb.reset_left = RESET_CYCLES;
  tb.format_pend = TDR_FMT_PM_QPSK;
  tb.cfg_pend.mu_shift = tb.test->mu_shift;
  tb.cfg_pend.block_log2 = tb.test->block_log2;
  tb.cfg_pend.radius = 32768;
  tb.cfg_pend.converge_threshold = 3000;
  printf("unit eq: test %s, N = %d, seed %d\n", test, sym_per_clk, seed);
  return 0;
}

static int eq_chance(int one_in) { return (int)(tdr_rng_next(&tb.rng) % (uint32_t)one_in) == 0; }

static int eq_random_lane(void) { return (int)(tdr_rng_next(&tb.rng) % (uint32_t)tb.n); }

static void eq_pack_side(const tdr_side_t *side, int *fields)
{
  fields[0] = side->valid;
  fields[1] = side->commit_x.valid;
  fields[2] = side->commit_x.lane;
  fields[3] = side->commit_y.valid;
  fields[4] = side->commit_y.lane;
  fields[5] = side->frame_x.valid;
  fields[6] = side->frame_x.lane;
  fields[7] = side->frame_y.valid;
  fields[8] = side->frame_y.lane;
  fields[9] = side->slip.valid;
  fields[10] = side->slip.lane;
  fields[11] = side->slip_drop | ((int)side->acq << 1);
}

int unit_eq_drive(int *rst_n, int *clear, int *x_re, int *x_im, int *y_re, int *y_im, int *erase,
                  int *side, int *format, int *cfg, int *force_load, int *pol_swap, int *phase_x,
                  int *phase_y, int *phase_valid, int *snapshot)
{
  tdr_eq_in_t in;
  memset(&in, 0, sizeof(in));
  tdr_gen_cfg_default(&in.pend.cfg);

  if (tb.cycle >= tb.test->cycles) {
    return 0;
  }

  if (tb.test->clears && tb.cycle == tb.test->cycles / 2) {
    tb.reset_left = 2;
  }
  int in_reset = tb.reset_left > 0;
  if (in_reset) {
    tb.reset_left--;
    tb.since_start = 0;
    tb.acq = TDR_ACQ_RESET;
  }

  stim_beat(&tb.stim, 2 * tb.n, &in.data);

  if (!in_reset) {
    int64_t age = tb.since_start++;

    /* Acquisition: timing, then equalize, then carrier and later */
    if (age < 6) {
      tb.acq = TDR_ACQ_RESET;
    } else if (age < 30) {
      tb.acq = TDR_ACQ_TIMING;
    } else if (age < 1600) {
      tb.acq = TDR_ACQ_EQUALIZE;
    } else if (tb.acq < TDR_ACQ_CARRIER) {
      tb.acq = TDR_ACQ_CARRIER;
    }
    if (tb.test->clears && tdr_rng_next(&tb.rng) % 700 == 0) {
      tb.acq = TDR_ACQ_TIMING;
      tb.since_start = 20;
    }
    if (tb.acq >= TDR_ACQ_CARRIER && eq_chance(300)) {
      tb.acq = (tdr_acq_t)(TDR_ACQ_CARRIER + tdr_rng_next(&tb.rng) % 3);
    }

    in.side.valid = age >= 4;
    in.side.acq = tb.acq;
    in.pend.force = age == 2;
    if (in.side.valid) {
      for (int k = 0; k < tb.n; k++) {
        if (eq_chance(60)) {
          in.erase |= 1ull << k;
        }
      }
      if (eq_chance(40)) {
        in.side.frame_x.valid = 1;
        in.side.frame_x.lane = eq_random_lane();
      }
      if (eq_chance(40)) {
        in.side.frame_y.valid = 1;
        in.side.frame_y.lane = eq_random_lane();
      }
      if (eq_chance(200)) {
        in.side.slip.valid = 1;
        in.side.slip.lane = eq_random_lane();
        in.side.slip_drop = tdr_rng_next(&tb.rng) & 1;
      }
    }

    /* Generation switches: x boundary, then the y boundary D symbols later */
    if (tb.test->switches && in.side.valid && !tb.pending_y && age > 40 && eq_chance(250)) {
      tb.format_pend = tb.format_pend == TDR_FMT_PM_QPSK ? TDR_FMT_PM_16QAM : TDR_FMT_PM_QPSK;
      tb.cfg_pend.radius = tb.format_pend == TDR_FMT_PM_QPSK ? 32768 : 43254;
      tb.cfg_pend.mu_shift = 6 + tdr_rng_next(&tb.rng) % 3;
      tb.cfg_pend.block_log2 = tdr_rng_next(&tb.rng) % 3;
      in.side.commit_x.valid = 1;
      in.side.commit_x.lane = eq_random_lane();
      int delay = in.side.commit_x.lane + 8 + (int)(tdr_rng_next(&tb.rng) % 25);
      tb.pending_y = 1;
      tb.pending_y_beats = delay / tb.n;
      tb.pending_y_lane = delay % tb.n;
    } else if (tb.pending_y) {
      if (tb.pending_y_beats == 0) {
        in.side.commit_y.valid = 1;
        in.side.commit_y.lane = tb.pending_y_lane;
        tb.pending_y = 0;
      } else {
        tb.pending_y_beats--;
      }
    }
    if (tb.test->switches && eq_chance(900)) {
      tb.pol_swap ^= 1;
    }

    in.clear = tb.test->clears && eq_chance(800);
    in.snapshot = eq_chance(150);
    for (int u = 0; u < tb.lanes; u++) {
      in.phase_x[u] = (uint16_t)tdr_rng_next(&tb.rng);
      in.phase_y[u] = (uint16_t)tdr_rng_next(&tb.rng);
    }
    in.phase_valid = eq_chance(2);
  }

  in.pol_swap = tb.pol_swap;
  in.pend.format = tb.format_pend;
  in.pend.cfg.format = tb.format_pend;
  in.pend.cfg.eq = tb.cfg_pend;

  *rst_n = !in_reset;
  *clear = in.clear;
  for (int i = 0; i < 2 * tb.n; i++) {
    x_re[i] = (int)in.data.x[i].re;
    x_im[i] = (int)in.data.x[i].im;
    y_re[i] = (int)in.data.y[i].re;
    y_im[i] = (int)in.data.y[i].im;
  }
  for (int k = 0; k < tb.n; k++) {
    erase[k] = (int)((in.erase >> k) & 1);
  }
  eq_pack_side(&in.side, side);
  *format = (int)in.pend.format;
  cfg[0] = (int)tb.cfg_pend.mu_shift;
  cfg[1] = (int)tb.cfg_pend.block_log2;
  cfg[2] = (int)tb.cfg_pend.radius;
  cfg[3] = (int)tb.cfg_pend.converge_threshold;
  *force_load = in.pend.force;
  *pol_swap = in.pol_swap;
  for (int u = 0; u < tb.lanes; u++) {
    phase_x[u] = in.phase_x[u];
    phase_y[u] = in.phase_y[u];
  }
  *phase_valid = in.phase_valid;
  *snapshot = in.snapshot;

  if (in_reset) {
    tdr_eq_reset(tb.model);
    tb.have_expected = 0;
  } else {
    tdr_eq_step(tb.model, &in, &tb.expected);
    tb.have_expected = 1;
  }
  tb.cycle++;
  return 1;
}

static void eq_report(const char *field, int index, long expected, long seen)
{
  if (tb.reported < REPORT_LIMIT) {
    printf("unit eq: cycle %ld %s[%d] expected %ld seen %ld\n", (long)tb.cycle, field, index,
           expected, seen);
  }
  tb.reported++;
}

void unit_eq_check(const int *x_re, const int *x_im, const int *y_re, const int *y_im,
                   const int *erase, const int *side, const int *taps, const int *stat)
{
  if (!tb.have_expected) {
    return;
  }
  const tdr_eq_out_t *e = &tb.expected;
  int bad = 0;

  int want_side[SIDE_FIELDS];
  eq_pack_side(&e->data.side, want_side);
  static const char *side_names[SIDE_FIELDS] = {
      "side.valid",       "side.commit_x.valid", "side.commit_x.lane", "side.commit_y.valid",
      "side.commit_y.lane", "side.frame_x.valid", "side.frame_x.lane", "side.frame_y.valid",
      "side.frame_y.lane", "side.slip.valid",     "side.slip.lane",    "side.slip_drop+acq"};
  for (int i = 0; i < SIDE_FIELDS; i++) {
    if (side[i] != want_side[i]) {
      eq_report(side_names[i], 0, want_side[i], side[i]);
      bad = 1;
    }
  }

  if (e->data.side.valid) {
    tb.valid_beats++;
    for (int k = 0; k < tb.n; k++) {
      long want[4] = {(long)e->data.x[k].re, (long)e->data.x[k].im, (long)e->data.y[k].re,
                      (long)e->data.y[k].im};
      long seen[4] = {x_re[k], x_im[k], y_re[k], y_im[k]};
      static const char *names[4] = {"x.re", "x.im", "y.re", "y.im"};
      for (int part = 0; part < 4; part++) {
        if (want[part] != seen[part]) {
          eq_report(names[part], k, want[part], seen[part]);
          bad = 1;
        }
      }
      int want_erase = (int)((e->data.erase >> k) & 1);
      if (erase[k] != want_erase) {
        eq_report("erase", k, want_erase, erase[k]);
        bad = 1;
      }
    }
  }

  for (int f = 0; f < TDR_FILTERS; f++) {
    for (int j = 0; j < TDR_TAPS; j++) {
      int index = f * TDR_TAPS + j;
      if (taps[2 * index] != (int)e->taps[f][j].re || taps[2 * index + 1] != (int)e->taps[f][j].im) {
        eq_report("taps.re", index, (long)e->taps[f][j].re, taps[2 * index]);
        eq_report("taps.im", index, (long)e->taps[f][j].im, taps[2 * index + 1]);
        bad = 1;
      }
    }
  }

  long want_stat[3] = {e->converged, e->singular, e->snapshot_done};
  static const char *stat_names[3] = {"stat.converged", "stat.singular", "stat.snapshot_done"};
  for (int i = 0; i < 3; i++) {
    if (stat[i] != want_stat[i]) {
      eq_report(stat_names[i], 0, want_stat[i], stat[i]);
      bad = 1;
    }
  }
  tb.converged_beats += e->converged;
  tb.singular_events += e->singular;
  tb.snapshots += e->snapshot_done;
  tb.beats++;
  tb.mismatched += bad;
}

int unit_eq_finish(void)
{
  long matched = tb.beats - tb.mismatched;
  printf("unit eq: %s: %ld beats matched, %ld mismatched (%ld valid, %ld converged, %ld rebuilds, "
         "%ld snapshots)\n",
         tb.test->name, matched, tb.mismatched, tb.valid_beats, tb.converged_beats,
         tb.singular_events, tb.snapshots);
  int failed = tb.mismatched != 0 || tb.valid_beats == 0;
  if (tb.converged_beats < tb.test->min_converged) {
    printf("unit eq: %s never converged in the model\n", tb.test->name);
    failed = 1;
  }
  if (tb.singular_events < tb.test->min_singular) {
    printf("unit eq: %s reached no singularity rebuild in the model\n", tb.test->name);
    failed = 1;
  }
  tdr_eq_free(tb.model);
  return failed;
}
