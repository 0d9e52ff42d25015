/* DPI-C side of the tdr_tr unit testbench: stimulus, model and checker */
#include <stdio.h>
#include <string.h>

#include "unit_stim.h"

#define RESET_CYCLES 4
#define REPORT_LIMIT 10
#define WORD_NOMINAL (1u << 23)
#define WORD_HISTORY 128
#define STAT_FIELDS 7

typedef struct {
  const char *name;
  int cycles;
  double ppm;
  double start_phase;
  double noise;
  int events;
  int min_slips;
  int closed;
} tr_test_t;

/*
 * A closed test samples each beat at the rate of the word written
 * tr_synth_delay clocks before it reaches tr, as the synthesizer, fe and cdc
 * do. The open ones hold the rate, so that they slip as often at every N.
 */
static const tr_test_t tr_tests[] = {
    {"steady", 3000, 150.0, 0.31, 4.0, 0, 0, 1},
    {"late", 4000, 600.0, 0.0, 4.0, 0, 2, 0},
    {"early", 4000, -600.0, 0.7, 4.0, 0, 2, 0},
    {"events", 6000, 150.0, 0.45, 8.0, 1, 0, 1},
    {"beyond", 4000, 3000.0, 0.2, 4.0, 0, 4, 0},
};

static struct {
  int n;
  int log2n;
  const tr_test_t *test;
  tdr_tr_t *model;
  stim_t stim;
  tdr_rng_t rng;
  int64_t cycle;
  int reset_left;
  int synth_delay;
  double rate_period;
  uint32_t words[WORD_HISTORY];
  int64_t since_restart;
  int64_t since_reset;
  int first_valid;
  int fe_marks[WORD_HISTORY];
  int gap_left;
  tdr_tr_cfg_t pend;
  tdr_tr_out_t expected;
  int have_expected;
  long beats;
  long mismatched;
  long valid_beats;
  long slips;
  int reported;
} tb;

int unit_tr_init(int sym_per_clk, int seed, const char *test, int latency, int synth_delay)
{
  memset(&tb, 0, sizeof(tb));
  for (size_t i = 0; i < sizeof(tr_tests) / sizeof(tr_tests[0]); i++) {
    if (strcmp(test, tr_tests[i].name) == 0) {
      tb.test = &tr_tests[i];
    }
  }
  if (tb.test == NULL) {
    return 1;
  }
  if (latency != tdr_tr_latency(sym_per_clk)) {
    printf("unit tr: package tr_latency is %d, the model's is %d\n", latency,
           tdr_tr_latency(sym_per_clk));
    return 1;
  }
  if (synth_delay != tdr_tr_synth_delay(sym_per_clk)) {
    printf("unit tr: package tr_synth_delay is %d, the model's is %d\n", synth_delay,
           tdr_tr_synth_delay(sym_per_clk));
    return 1;
  }
  tb.n = sym_per_clk;
  while ((1 << tb.log2n) < sym_per_clk) {
    tb.log2n++;
  }
  tb.model = tdr_tr_new(sym_per_clk);
  stim_init(&tb.stim, (uint64_t)seed * 7919u + 17u);
  tdr_rng_seed(&tb.rng, (uint64_t)seed);
  tb.stim.sample_time = tb.test->start_phase;
  tb.stim.noise_rms = tb.test->noise;
  /* Same drift per beat at every N, so the open loop slips as often */
  stim_set_ppm(&tb.stim, tb.test->ppm * (sym_per_clk > 8 ? 8.0 / sym_per_clk : 1.0));
  tb.rate_period = tb.stim.sample_period;
  tb.synth_delay = synth_delay;
  for (int i = 0; i < WORD_HISTORY; i++) {
    tb.words[i] = WORD_NOMINAL;
  }
  stim_set_jones(&tb.stim, 0.4, 0.9);
  tb.reset_left = RESET_CYCLES;
  tb.pend.kp_shift = 2;
  tb.pend.ki_shift = 4 + (unsigned)tb.log2n;
  tb.pend.kc_shift = 3 + (unsigned)tb.log2n;
  tb.pend.preset_enable = 1;
  printf("unit tr: test %s, N = %d, seed %d\n", test, sym_per_clk, seed);
  return 0;
}

static int tr_chance(int one_in) { return (int)(tdr_rng_next(&tb.rng) % (uint32_t)one_in) == 0; }

/*
 * Valid marks as fe and cdc give them. fe marks its output from
 * fe_latency clocks after a reset or clear on, and cdc marks a beat once
 * both fe beats of its block were marked. A clear does not reach cdc, so the
 * beats it holds then keep their marks, valid or not. The events test adds
 * short gaps.
 */
static void tr_restart_marks(int reset)
{
  tb.since_restart = 0;
  tb.first_valid = tdr_fe_latency(tb.n) + tdr_cdc_latency(tb.n) + 1;
  if (reset) {
    memset(tb.fe_marks, 0, sizeof(tb.fe_marks));
  }
}

static int tr_valid_mark(void)
{
  int64_t cdc = tdr_cdc_latency(tb.n);
  tb.fe_marks[tb.cycle % WORD_HISTORY] = tb.since_restart >= tdr_fe_latency(tb.n);
  int valid = tb.cycle > cdc && tb.fe_marks[(tb.cycle - cdc) % WORD_HISTORY] &&
              tb.fe_marks[(tb.cycle - cdc - 1) % WORD_HISTORY];
  if (tb.gap_left > 0) {
    tb.gap_left--;
    valid = 0;
  } else if (tb.test->events && tr_chance(700)) {
    tb.gap_left = 1 + (int)(tdr_rng_next(&tb.rng) % 40u);
  }
  return valid;
}

/* Sampling rate of the beat on tr's input, from the word that set it */
static void tr_set_rate(void)
{
  if (!tb.test->closed) {
    return;
  }
  uint32_t word = tb.words[(tb.cycle - tb.synth_delay + WORD_HISTORY) % WORD_HISTORY];
  if (tb.cycle < tb.synth_delay) {
    word = WORD_NOMINAL;
  }
  double factor = 1.0 + ((double)word - (double)WORD_NOMINAL) * (1.0 / 4294967296.0);
  tb.stim.sample_period = tb.rate_period / factor;
}

int unit_tr_drive(int *rst_n, int *clear, int *acquire, int *valid, int *cfg_load, int *cfg, int *x_re,
                  int *x_im, int *y_re, int *y_im)
{
  tdr_tr_in_t in;
  memset(&in, 0, sizeof(in));

  if (tb.cycle >= tb.test->cycles) {
    return 0;
  }

  /* Reset at the start, and once in mid-traffic in the event test */
  if (tb.test->events && tb.cycle == tb.test->cycles / 2) {
    tb.reset_left = 2;
  }
  int in_reset = tb.reset_left > 0;
  if (in_reset) {
    tb.reset_left--;
  }

  tr_set_rate();
  stim_beat(&tb.stim, 2 * tb.n, &in.data);
  if (in_reset) {
    tr_restart_marks(1);
    tb.since_reset = 0;
  } else {
    /* Acquire in the clock after the first valid output beat, as ctl does */
    in.valid = tr_valid_mark();
    in.acquire = tb.since_restart == tb.first_valid + tdr_tr_latency(tb.n) + 1 ||
                 (tb.test->events && tr_chance(900));
    /* One clear soon after each reset, while cdc still holds beats from
       before fe's first valid one */
    in.clear = tb.test->events && (tb.since_reset == 26 || tr_chance(1500));
    if (tb.test->events && tr_chance(400)) {
      tb.pend.kp_shift = 1 + tdr_rng_next(&tb.rng) % 6;
      tb.pend.ki_shift = (unsigned)tb.log2n + 1 + tdr_rng_next(&tb.rng) % 6;
      tb.pend.kc_shift = (unsigned)tb.log2n + tdr_rng_next(&tb.rng) % 6;
      tb.pend.preset_enable = tdr_rng_next(&tb.rng) & 1;
      in.cfg_load = 1;
    }
  }
  in.cfg_pend = tb.pend;

  *rst_n = !in_reset;
  *clear = in.clear;
  *acquire = in.acquire;
  *valid = in.valid;
  *cfg_load = in.cfg_load;
  cfg[0] = (int)tb.pend.kp_shift;
  cfg[1] = (int)tb.pend.ki_shift;
  cfg[2] = (int)tb.pend.kc_shift;
  cfg[3] = (int)tb.pend.preset_enable;
  for (int i = 0; i < 2 * tb.n; i++) {
    x_re[i] = (int)in.data.x[i].re;
    x_im[i] = (int)in.data.x[i].im;
    y_re[i] = (int)in.data.y[i].re;
    y_im[i] = (int)in.data.y[i].im;
  }

  if (in_reset) {
    tdr_tr_reset(tb.model);
    tb.have_expected = 0;
  } else {
    tdr_tr_step(tb.model, &in, &tb.expected);
    tb.have_expected = 1;
    tb.since_restart++;
    tb.since_reset++;
    if (in.clear) {
      tr_restart_marks(0);
    }
  }

  /* The word written at the end of this cycle; the synthesizer path keeps
     its words through a reset of tr */
  tb.words[tb.cycle % WORD_HISTORY] = tb.have_expected ? tb.expected.synth_word : WORD_NOMINAL;
  tb.cycle++;
  return 1;
}

static void tr_report(const char *field, int lane, long expected, long seen)
{
  if (tb.reported < REPORT_LIMIT) {
    printf("unit tr: cycle %ld %s[%d] expected %ld seen %ld\n", (long)tb.cycle, field, lane, expected,
           seen);
  }
  tb.reported++;
}

void unit_tr_check(int valid, const int *x_re, const int *x_im, const int *y_re, const int *y_im,
                   const int *erase, int slip_valid, int slip_drop, int slip_lane, int synth_word,
                   const int *stat)
{
  if (!tb.have_expected) {
    return;
  }
  const tdr_tr_out_t *e = &tb.expected;
  int bad = 0;
  if (valid != e->valid) {
    tr_report("valid", 0, e->valid, valid);
    bad = 1;
  }
  if (e->valid) {
    tb.valid_beats++;
  }
  {
    for (int i = 0; i < 2 * tb.n; i++) {
      long want[4] = {(long)e->data.x[i].re, (long)e->data.x[i].im, (long)e->data.y[i].re,
                      (long)e->data.y[i].im};
      long seen[4] = {x_re[i], x_im[i], y_re[i], y_im[i]};
      static const char *names[4] = {"x.re", "x.im", "y.re", "y.im"};
      for (int part = 0; part < 4; part++) {
        if (want[part] != seen[part]) {
          tr_report(names[part], i, want[part], seen[part]);
          bad = 1;
        }
      }
    }
    for (int k = 0; k < tb.n; k++) {
      int want = (int)((e->erase >> k) & 1);
      if (erase[k] != want) {
        tr_report("erase", k, want, erase[k]);
        bad = 1;
      }
    }
  }
  if (slip_valid != e->slip.valid) {
    tr_report("slip.valid", 0, e->slip.valid, slip_valid);
    bad = 1;
  } else if (e->slip.valid) {
    tb.slips++;
    if (slip_drop != e->slip.drop || slip_lane != e->slip.lane) {
      tr_report("slip.drop", slip_lane, e->slip.drop, slip_drop);
      bad = 1;
    }
  }
  long stat_want[STAT_FIELDS] = {e->locked,          e->slip_drop,  e->slip_insert, e->timing_error,
                                 (long)e->synth_word, e->track_lost, (long)e->phase};
  static const char *stat_names[STAT_FIELDS] = {
      "stat.locked",     "stat.slip_drop",  "stat.slip_insert", "stat.timing_error",
      "stat.synth_word", "stat.track_lost", "stat.phase"};
  for (int i = 0; i < STAT_FIELDS; i++) {
    if (stat[i] != stat_want[i]) {
      tr_report(stat_names[i], 0, stat_want[i], stat[i]);
      bad = 1;
    }
  }
  if ((long)(unsigned)synth_word != (long)e->synth_word) {
    tr_report("synth_word", 0, (long)e->synth_word, synth_word);
    bad = 1;
  }
  tb.beats++;
  tb.mismatched += bad;
}

int unit_tr_finish(void)
{
  long matched = tb.beats - tb.mismatched;
  printf("unit tr: %s seed: %ld beats matched, %ld mismatched (%ld valid, %ld slips)\n",
         tb.test->name, matched, tb.mismatched, tb.valid_beats, tb.slips);
  int failed = tb.mismatched != 0 || tb.valid_beats == 0;
  if (tb.slips < tb.test->min_slips) {
    printf("unit tr: %s expected at least %d slips in the model, saw %ld\n", tb.test->name,
           tb.test->min_slips, tb.slips);
    failed = 1;
  }
  tdr_tr_free(tb.model);
  return failed;
}
