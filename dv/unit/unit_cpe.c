/* DPI-C side of the tdr_cpe unit testbench: stimulus, model, checker and phase error */
#include <stdio.h>
#include <string.h>

#include "phase_stim.h"

#define RESET_CYCLES 4
#define REPORT_LIMIT 10
#define SIDE_FIELDS 12
#define SIDE_RING 512

typedef struct {
  const char *name;
  /* Length in symbols, at least clocks clocks */
  long symbols;
  long clocks;
  double esn0_db;
  int window;
  int window_fine;
  /* Random traffic: format switches, windows, forces, clears, erasures, ramps, delay */
  int mixed;
  /* Read the phase error of the RTL on the phase return */
  int measure;
  /* Generation switches at fixed clocks */
  int directed;
  /* 128-SP-QAM with a quarter turn of y every so many clocks (0: PM-16-QAM) */
  int turn_every;
  /* Carrier held at pi/4, where neighbouring coarse estimates fall on either side */
  int edge;
  /* Beats at 2.5 and 6 times the symbol scale, which drive fourth powers to the rail */
  int loud;
  /* A clear at this clock after reset (0: none) */
  int64_t clear_at;
  /* Fine-stage cases that the run must reach */
  unsigned cases;
} cpe_test_t;

enum {
  CASE_MIDDLE = 1,
  CASE_RAIL = 2,
  CASE_STRADDLE = 4,
  CASE_FINE_COMMIT = 8,
  CASE_CLEAR = 16,
};

/* A commit (lane 0 to N-1) or a force (lane -1) at a clock after reset */
typedef struct {
  int64_t clock;
  int lane;
  tdr_format_t format;
  unsigned window;
  unsigned window_fine;
  unsigned slip_threshold;
} cpe_switch_t;

static const cpe_switch_t cpe_switches[] = {
    {300, 3, TDR_FMT_PM_16QAM, 64, 40, 6144},
    {700, 5, TDR_FMT_PM_16QAM, 64, 40, 1000},
    {1100, 0, TDR_FMT_PM_QPSK, 64, 40, 1000},
    {1500, 6, TDR_FMT_PM_16QAM, 20, 20, 6144},
    {1900, -1, TDR_FMT_PM_16QAM, 5, 7, 3000},
    {2300, 2, TDR_FMT_SP_128QAM, 31, 0, 6144},
    {2700, 7, TDR_FMT_PM_16QAM, 32, 20, 6144},
    {3100, 4, TDR_FMT_SP_128QAM, 48, 33, 6144},
};

static const cpe_test_t cpe_tests[] = {
    {"qam", 24000, 0, 16.0, 32, 20, 0, 0, 0, 0, 0, 0, 0, CASE_MIDDLE},
    {"qam_coarse", 24000, 0, 16.0, 32, 0, 0, 0, 0, 0, 0, 0, 0, CASE_MIDDLE},
    {"commit", 0, 3800, 14.0, 32, 20, 0, 0, 1, 0, 0, 0, 3400, CASE_MIDDLE | CASE_FINE_COMMIT | CASE_CLEAR},
    {"mixed", 0, 5000, 11.0, 32, 20, 1, 0, 0, 0, 0, 0, 0, CASE_MIDDLE | CASE_FINE_COMMIT | CASE_CLEAR},
    {"phase", 32000, 0, 16.0, 20, 20, 0, 1, 0, 0, 0, 0, 0, CASE_MIDDLE},
    {"sp128", 0, 3200, 18.0, 32, 20, 0, 0, 0, 700, 0, 0, 0, CASE_MIDDLE},
    {"sp128_coarse", 0, 3200, 18.0, 32, 0, 0, 0, 0, 700, 0, 0, 0, CASE_MIDDLE},
    {"edge", 0, 2400, 16.0, 32, 20, 0, 0, 0, 0, 1, 0, 1500, CASE_MIDDLE | CASE_STRADDLE | CASE_CLEAR},
    {"loud", 0, 2400, 20.0, 32, 20, 0, 0, 0, 0, 0, 1, 1200, CASE_MIDDLE | CASE_RAIL | CASE_CLEAR},
};

static struct {
  int n;
  int lanes;
  int latency;
  int back;
  cpe_test_t test;
  tdr_cpe_t *model;
  phase_stim_t stim;
  tdr_rng_t rng;
  int64_t cycle;
  int64_t clock;
  long beats;
  int reset_left;
  tdr_format_t format_pend;
  tdr_cpe_cfg_t cfg_pend;
  int64_t last_commit;
  unsigned pol_delay;
  int pair_phase[SIDE_RING];
  tdr_cpe_out_t expected;
  int have_expected;
  int64_t skip;
  phase_stats_t stats;
  long checked;
  long mismatched;
  long valid_beats;
  long phase_beats;
  long slips;
  long locked_beats;
  /* Turned lanes and changes of the returned frequency while valid */
  long turned;
  long freq_changes;
  long last_freq;
  long clears;
  long turns;
  long forces;
  long commits;
  long fine_commits;
  unsigned active_fine;
  int reported;
} tb;

int unit_cpe_init(int sym_per_clk, int seed, const char *test, int latency, int return_delay,
                  int pal_latency, int foe_latency, double esn0_db, int window, int window_fine,
                  int symbols)
{
  memset(&tb, 0, sizeof(tb));
  const cpe_test_t *found = NULL;
  for (size_t i = 0; i < sizeof(cpe_tests) / sizeof(cpe_tests[0]); i++) {
    if (strcmp(test, cpe_tests[i].name) == 0) {
      found = &cpe_tests[i];
    }
  }
  if (found == NULL) {
    return 1;
  }
  if (latency != tdr_cpe_latency(sym_per_clk) || return_delay != tdr_return_delay(sym_per_clk) ||
      pal_latency != tdr_pal_latency(sym_per_clk) || foe_latency != tdr_foe_latency(sym_per_clk)) {
    printf("unit cpe: package latencies cpe %d, return %d, pal %d, foe %d; the model's are %d, %d, "
           "%d, %d\n",
           latency, return_delay, pal_latency, foe_latency, tdr_cpe_latency(sym_per_clk),
           tdr_return_delay(sym_per_clk), tdr_pal_latency(sym_per_clk), tdr_foe_latency(sym_per_clk));
    return 1;
  }
  tb.test = *found;
  if (esn0_db >= 0.0) {
    tb.test.esn0_db = esn0_db;
  }
  if (window >= 0) {
    tb.test.window = window;
  }
  if (window_fine >= 0) {
    tb.test.window_fine = window_fine;
  }
  if (symbols > 0) {
    tb.test.symbols = symbols;
  }
  tb.n = sym_per_clk;
  tb.lanes = tdr_eq_update_lanes(sym_per_clk);
  tb.latency = latency;
  tb.back = return_delay - pal_latency - foe_latency;
  tb.beats = tb.test.symbols / sym_per_clk;
  if (tb.beats < tb.test.clocks) {
    tb.beats = tb.test.clocks;
    tb.test.symbols = tb.beats * sym_per_clk;
  }
  tb.model = tdr_cpe_new(sym_per_clk);
  phase_stim_init(&tb.stim, (uint64_t)seed, tb.test.esn0_db, 1e-5);
  if (tb.test.edge) {
    phase_stim_hold(&tb.stim, TDR_TWO_PI / 8.0);
  }
  tdr_rng_seed(&tb.rng, (uint64_t)seed * 7919u + 5u);
  tb.reset_left = RESET_CYCLES;
  tb.last_commit = -(int64_t)1000000;
  tb.format_pend = tb.test.turn_every ? TDR_FMT_SP_128QAM : TDR_FMT_PM_16QAM;
  tb.stim.even_parity = tb.test.turn_every != 0;
  tb.cfg_pend.window = (unsigned)tb.test.window;
  tb.cfg_pend.window_fine = (unsigned)tb.test.window_fine;
  tb.cfg_pend.slip_threshold = 6144;
  tb.active_fine = tb.cfg_pend.window_fine;
  tb.skip = 2 * (tb.test.window + tb.test.window_fine) + 256;
  printf("unit cpe: test %s, N = %d, seed %d, Es/N0 %.1f dB, window %d, fine window %d, %ld symbols\n",
         test, sym_per_clk, seed, tb.test.esn0_db, tb.test.window, tb.test.window_fine,
         tb.test.symbols);
  return 0;
}

static int cpe_chance(int one_in) { return (int)(tdr_rng_next(&tb.rng) % (uint32_t)one_in) == 0; }

static int cpe_random_lane(void) { return (int)(tdr_rng_next(&tb.rng) % (uint32_t)tb.n); }

/* A commit takes the pending set, so count those that change the fine window */
static void cpe_commit_taken(void)
{
  if (tb.cfg_pend.window_fine != tb.active_fine) {
    tb.fine_commits++;
  }
  tb.active_fine = tb.cfg_pend.window_fine;
  tb.commits++;
}

static unsigned cpe_random_window(void)
{
  static const unsigned choices[] = {0, 1, 2, 5, 16, 20, 31, 64, 200, 256, 300, 511};
  return choices[tdr_rng_next(&tb.rng) % (sizeof(choices) / sizeof(choices[0]))];
}

static void cpe_pack_side(const tdr_side_t *side, int pair_phase, int *fields)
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
  fields[11] = side->slip_drop | (pair_phase << 1) | ((int)side->acq << 2);
}

int unit_cpe_drive(int *rst_n, int *clear, int *x_re, int *x_im, int *y_re, int *y_im, int *erase,
                   int *side, int *ramp_x, int *ramp_y, int *format, int *cfg, int *force_load,
                   int *pol_delay)
{
  static tdr_cpe_in_t in;
  memset(&in, 0, sizeof(in));
  tdr_gen_cfg_default(&in.pend.cfg);

  /* Run on until the return of the last beat has been read */
  if (tb.cycle >= RESET_CYCLES + tb.beats + tb.back + 2) {
    return 0;
  }

  int in_reset = tb.reset_left > 0;
  if (in_reset) {
    tb.reset_left--;
  }

  int pair_phase = 0;
  if (!in_reset) {
    int64_t age = tb.clock;
    /* The reset force comes before the first valid beat, as from ctl */
    in.data.side.valid = age >= 2;
    in.data.side.acq = TDR_ACQ_UP;
    in.pend.force = age == 0;
    if (tb.test.turn_every && age > 0 && age % tb.test.turn_every == 0) {
      tb.stim.y_turn += TDR_TWO_PI / 4.0;
      tb.turns++;
    }
    double gain = 1.0;
    if (tb.test.loud && age % 64 == 9) {
      gain = 6.0;
    } else if (tb.test.loud && age % 16 == 5) {
      gain = 2.5;
    }
    for (int k = 0; k < tb.n; k++) {
      double x[2];
      double y[2];
      phase_stim_symbol(&tb.stim, x, y);
      in.data.x[k].re = phase_stim_quantize(gain * x[0]);
      in.data.x[k].im = phase_stim_quantize(gain * x[1]);
      in.data.y[k].re = phase_stim_quantize(gain * y[0]);
      in.data.y[k].im = phase_stim_quantize(gain * y[1]);
    }

    if (tb.test.directed) {
      for (size_t i = 0; i < sizeof(cpe_switches) / sizeof(cpe_switches[0]); i++) {
        const cpe_switch_t *change = &cpe_switches[i];
        if (change->clock != age) {
          continue;
        }
        tb.format_pend = change->format;
        tb.cfg_pend.window = change->window;
        tb.cfg_pend.window_fine = change->window_fine;
        tb.cfg_pend.slip_threshold = change->slip_threshold;
        if (change->lane < 0) {
          in.pend.force = 1;
          tb.active_fine = change->window_fine;
          tb.forces++;
        } else {
          in.data.side.commit_x.valid = 1;
          in.data.side.commit_x.lane = change->lane;
          cpe_commit_taken();
        }
      }
    }

    if (tb.test.mixed) {
      in.data.side.valid = age >= 2 && !cpe_chance(40);
      in.data.side.acq = (tdr_acq_t)(tdr_rng_next(&tb.rng) % 6);
      for (int k = 0; k < tb.n; k++) {
        if (cpe_chance(50)) {
          in.data.erase |= 1ull << k;
        }
        in.ramp_x[k] = (uint16_t)(age * 37 * tb.n + k * 37);
        in.ramp_y[k] = (uint16_t)(age * 37 * tb.n + (k + (int)tb.pol_delay) * 37);
      }
      if (cpe_chance(30)) {
        in.data.side.frame_x.valid = 1;
        in.data.side.frame_x.lane = cpe_random_lane();
      }
      if (cpe_chance(30)) {
        in.data.side.frame_y.valid = 1;
        in.data.side.frame_y.lane = cpe_random_lane();
      }
      if (cpe_chance(90)) {
        in.data.side.commit_y.valid = 1;
        in.data.side.commit_y.lane = cpe_random_lane();
      }
      if (cpe_chance(150)) {
        in.data.side.slip.valid = 1;
        in.data.side.slip.lane = cpe_random_lane();
        in.data.side.slip_drop = tdr_rng_next(&tb.rng) & 1;
      }
      pair_phase = (int)(tdr_rng_next(&tb.rng) & 1);

      /*
       * A new generation at a commit mark, or forced. The pending set stays
       * put while a commit is inside the unit, because ctl refuses arms until
       * the token has left the datapath. A force in flight reloads that set.
       */
      int quiet = age - tb.last_commit > tb.latency + 8;
      int commit = age > 8 && quiet && cpe_chance(200);
      int force = age > 8 && !commit && cpe_chance(400);
      if (quiet && (commit || force || cpe_chance(100))) {
        tb.format_pend = (tdr_format_t)(tdr_rng_next(&tb.rng) % 5);
        tb.cfg_pend.window = cpe_random_window();
        tb.cfg_pend.window_fine = cpe_random_window();
        tb.cfg_pend.slip_threshold = 512u + (tdr_rng_next(&tb.rng) % 9000u);
      }
      if (commit) {
        in.data.side.commit_x.valid = 1;
        in.data.side.commit_x.lane = cpe_random_lane();
        tb.last_commit = age;
        cpe_commit_taken();
      }
      if (force) {
        tb.active_fine = tb.cfg_pend.window_fine;
      }
      in.pend.force |= force;
      tb.forces += force;
      in.clear = age > 8 && cpe_chance(700);
      /* Link settings change only with a clear, as at a reacquisition */
      if (in.clear && cpe_chance(2)) {
        tb.pol_delay = tdr_rng_next(&tb.rng) % 41u;
      }
    }
    if (tb.test.clear_at > 0 && age == tb.test.clear_at) {
      in.clear = 1;
    }
    tb.clears += in.clear;
    tb.clock++;
  }
  tb.pair_phase[tb.cycle % SIDE_RING] = pair_phase;

  in.pend.format = tb.format_pend;
  in.pend.cfg.format = tb.format_pend;
  in.pend.cfg.cpe = tb.cfg_pend;
  in.link.pol_delay = tb.pol_delay;

  *rst_n = !in_reset;
  *clear = in.clear;
  for (int k = 0; k < tb.n; k++) {
    x_re[k] = (int)in.data.x[k].re;
    x_im[k] = (int)in.data.x[k].im;
    y_re[k] = (int)in.data.y[k].re;
    y_im[k] = (int)in.data.y[k].im;
    erase[k] = (int)((in.data.erase >> k) & 1);
    ramp_x[k] = in.ramp_x[k];
    ramp_y[k] = in.ramp_y[k];
  }
  cpe_pack_side(&in.data.side, pair_phase, side);
  *format = (int)in.pend.format;
  cfg[0] = (int)tb.cfg_pend.window;
  cfg[1] = (int)tb.cfg_pend.window_fine;
  cfg[2] = (int)tb.cfg_pend.slip_threshold;
  *force_load = in.pend.force;
  *pol_delay = (int)tb.pol_delay;

  if (in_reset) {
    tdr_cpe_reset(tb.model);
    tb.have_expected = 0;
  } else {
    tdr_cpe_step(tb.model, &in, &tb.expected);
    tb.have_expected = 1;
  }
  tb.cycle++;
  return 1;
}

static void cpe_report(const char *field, int index, long expected, long seen)
{
  if (tb.reported < REPORT_LIMIT) {
    printf("unit cpe: cycle %ld %s[%d] expected %ld seen %ld\n", (long)tb.cycle, field, index, expected,
           seen);
  }
  tb.reported++;
}

void unit_cpe_check(const int *x_re, const int *x_im, const int *y_re, const int *y_im,
                    const int *erase, const int *side, const int *phase_x, const int *phase_y,
                    int phase_valid, const int *turn, const int *stat)
{
  if (!tb.have_expected) {
    return;
  }
  const tdr_cpe_out_t *e = &tb.expected;
  int bad = 0;

  /* The pair phase passes unchanged, latency clocks after it entered */
  int64_t entered = tb.cycle - tb.latency;
  int want_pair = entered >= RESET_CYCLES ? tb.pair_phase[entered % SIDE_RING] : 0;
  int want_side[SIDE_FIELDS];
  cpe_pack_side(&e->data.side, want_pair, want_side);
  static const char *side_names[SIDE_FIELDS] = {
      "side.valid",         "side.commit_x.valid", "side.commit_x.lane", "side.commit_y.valid",
      "side.commit_y.lane", "side.frame_x.valid",  "side.frame_x.lane",  "side.frame_y.valid",
      "side.frame_y.lane",  "side.slip.valid",     "side.slip.lane",     "side.slip_drop+pair+acq"};
  for (int i = 0; i < SIDE_FIELDS; i++) {
    if (side[i] != want_side[i]) {
      cpe_report(side_names[i], 0, want_side[i], side[i]);
      bad = 1;
    }
  }

  for (int k = 0; k < tb.n; k++) {
    int want_erase = (int)((e->data.erase >> k) & 1);
    if (erase[k] != want_erase) {
      cpe_report("erase", k, want_erase, erase[k]);
      bad = 1;
    }
  }
  if (e->data.side.valid) {
    tb.valid_beats++;
    for (int k = 0; k < tb.n; k++) {
      int want_turn = (int)((e->turn >> k) & 1);
      if (turn[k] != want_turn) {
        cpe_report("turn", k, want_turn, turn[k]);
        bad = 1;
      }
      tb.turned += want_turn;
      long want[4] = {(long)e->data.x[k].re, (long)e->data.x[k].im, (long)e->data.y[k].re,
                      (long)e->data.y[k].im};
      long seen[4] = {x_re[k], x_im[k], y_re[k], y_im[k]};
      static const char *names[4] = {"x.re", "x.im", "y.re", "y.im"};
      for (int part = 0; part < 4; part++) {
        if (want[part] != seen[part]) {
          cpe_report(names[part], k, want[part], seen[part]);
          bad = 1;
        }
      }
    }
  }

  if (phase_valid != e->phase_valid) {
    cpe_report("phase_valid", 0, e->phase_valid, phase_valid);
    bad = 1;
  }
  if (e->phase_valid) {
    tb.phase_beats++;
    for (int u = 0; u < tb.lanes; u++) {
      if (phase_x[u] != e->phase_x[u]) {
        cpe_report("phase_x", u, e->phase_x[u], phase_x[u]);
        bad = 1;
      }
      if (phase_y[u] != e->phase_y[u]) {
        cpe_report("phase_y", u, e->phase_y[u], phase_y[u]);
        bad = 1;
      }
    }
  }

  long want_stat[5] = {e->locked, e->slip_x, e->slip_y, e->freq_valid, (long)e->freq};
  static const char *stat_names[5] = {"stat.locked", "stat.slip_x", "stat.slip_y", "freq_valid",
                                      "freq"};
  for (int i = 0; i < 5; i++) {
    if (stat[i] != want_stat[i]) {
      cpe_report(stat_names[i], 0, want_stat[i], stat[i]);
      bad = 1;
    }
  }
  tb.slips += e->slip_x + e->slip_y;
  tb.locked_beats += e->locked;
  if (e->freq_valid && (long)e->freq != tb.last_freq) {
    tb.freq_changes++;
  }
  tb.last_freq = (long)e->freq;

  /*
   * Phase error of the RTL's own estimate. The return in this clock belongs
   * to the beat that entered back clocks earlier, counted from the first
   * clock after reset.
   */
  if (tb.test.measure && phase_valid) {
    int64_t source = tb.cycle - RESET_CYCLES - tb.back;
    if (source >= 0 && source < tb.beats) {
      for (int u = 0; u < tb.lanes; u++) {
        int64_t position = (int64_t)tb.n * source + u * tb.n / tb.lanes;
        if (position >= tb.skip) {
          phase_stats_add(&tb.stats, (uint16_t)phase_x[u], phase_stim_applied(&tb.stim, 0, position));
          phase_stats_add(&tb.stats, (uint16_t)phase_y[u], phase_stim_applied(&tb.stim, 1, position));
        }
      }
    }
  }

  tb.checked++;
  tb.mismatched += bad;
}

int unit_cpe_finish(void)
{
  long matched = tb.checked - tb.mismatched;
  printf("unit cpe: %s: %ld beats matched, %ld mismatched (%ld valid, %ld phase returns, %ld slips, "
         "%ld locked, %ld commits, %ld forces, %ld clears, %ld turned lanes, %ld changes of the "
         "returned frequency)\n",
         tb.test.name, matched, tb.mismatched, tb.valid_beats, tb.phase_beats, tb.slips,
         tb.locked_beats, tb.commits, tb.forces, tb.clears, tb.turned, tb.freq_changes);
  int failed = tb.mismatched != 0 || tb.valid_beats == 0 || tb.phase_beats == 0;
  if (tb.test.mixed && (tb.commits == 0 || tb.forces == 0 || tb.clears == 0 || tb.slips == 0)) {
    printf("unit cpe: %s reached no commit, force, clear or slip\n", tb.test.name);
    failed = 1;
  }
  tdr_cpe_cases_t cases;
  tdr_cpe_cases(tb.model, &cases);
  printf("unit cpe: %s: %ld middle-ring symbols turned by s = +1 and %ld by s = -1, %ld fine inputs at "
         "the rail, %ld coarse estimates across +/-pi/4 from their neighbour, %ld commits that change "
         "the fine window\n",
         tb.test.name, cases.middle[0], cases.middle[1], cases.rail, cases.straddle, tb.fine_commits);
  static const struct {
    unsigned mask;
    const char *what;
  } wanted[] = {
      {CASE_MIDDLE, "middle-ring symbols turned both ways"},
      {CASE_RAIL, "a fine input at the rail"},
      {CASE_STRADDLE, "neighbouring coarse estimates across +/-pi/4"},
      {CASE_FINE_COMMIT, "a commit that changes the fine window"},
      {CASE_CLEAR, "a clear"},
  };
  long both_ways = cases.middle[0] < cases.middle[1] ? cases.middle[0] : cases.middle[1];
  long reached[] = {both_ways, cases.rail, cases.straddle, tb.fine_commits,
                    tb.clears};
  for (size_t i = 0; i < sizeof(wanted) / sizeof(wanted[0]); i++) {
    if ((tb.test.cases & wanted[i].mask) && reached[i] == 0) {
      printf("unit cpe: %s reached no case of %s\n", tb.test.name, wanted[i].what);
      failed = 1;
    }
  }
  if (tb.test.turn_every && (tb.turns == 0 || tb.slips == 0)) {
    printf("unit cpe: %s turned y %ld times and the model counted %ld slips\n", tb.test.name, tb.turns,
           tb.slips);
    failed = 1;
  }
  if (tb.test.measure) {
    printf("unit cpe: phase std %.5f mean %.5f estimates %ld (Es/N0 %.1f dB, window %d, fine %d)\n",
           phase_stats_std(&tb.stats), phase_stats_mean(&tb.stats), tb.stats.count, tb.test.esn0_db,
           tb.test.window, tb.test.window_fine);
    if (tb.stats.count == 0) {
      printf("unit cpe: no phase estimate was read\n");
      failed = 1;
    }
  }
  tdr_cpe_free(tb.model);
  return failed;
}
