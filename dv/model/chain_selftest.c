/* Checks of the chain model around cdc, in either build */
#include <stdio.h>

#include "tdr_channel.h"
#include "tdr_model_int.h"

#ifdef TDR_MODEL_DOUBLE
#define BUILD " double"
/* Both transforms in double precision differ from a pure delay by far less than an LSB */
#define DELAY_WORST 1e-9
#define DELAY_MS 1e-18
#else
#define BUILD ""
#define DELAY_WORST 1.0
/* Rounding of the zero-dispersion table, mean square per component */
#define DELAY_MS 0.07
#endif

#define ADC_RMS 32.0
#define HISTORY 2048

static int passed;
static int failed;

static void check(int ok, const char *name, const char *detail)
{
  if (ok) {
    passed++;
  } else {
    failed++;
  }
  printf("%s %s%s: %s\n", ok ? "pass" : "FAIL", name, BUILD, detail);
}

/* The chain with its ports logged by cycle, cycle 0 being the first after reset */
typedef struct {
  int n;
  tdr_model_t *model;
  tdr_model_ctl_t ctl;
  tdr_rng_t rng;
  int64_t cycle;
  int fe_valid[HISTORY];
  int tr_valid[HISTORY];
  tdr_smp_beat_t *fe_data;
  tdr_cdc_out_t *cdc;
} run_t;

static void run_new(run_t *run, int n, uint64_t seed)
{
  memset(run, 0, sizeof(*run));
  run->n = n;
  run->model = tdr_model_new(n, NULL);
  tdr_gen_cfg_reset(&run->ctl.shadow, n);
  tdr_link_cfg_default(&run->ctl.link);
  tdr_rng_seed(&run->rng, seed);
  run->fe_data = calloc(HISTORY, sizeof(tdr_smp_beat_t));
  run->cdc = calloc(HISTORY, sizeof(tdr_cdc_out_t));
}

static void run_free(run_t *run)
{
  tdr_model_free(run->model);
  free(run->fe_data);
  free(run->cdc);
}

/* One clock with the command cmd; the ports of the next cycle are logged */
static void run_step(run_t *run, const tdr_model_cmd_t *cmd)
{
  static int8_t adc[TDR_ADC_LANES][TDR_MAX_SAMPLES];
  tdr_model_out_t out;
  for (int lane = 0; lane < TDR_ADC_LANES; lane++) {
    for (int j = 0; j < 2 * run->n; j++) {
      double value = round(ADC_RMS * tdr_rng_gauss(&run->rng));
      adc[lane][j] = (int8_t)(value > 127 ? 127 : (value < -128 ? -128 : value));
    }
  }
  if (cmd != NULL) {
    run->ctl.cmd = *cmd;
  } else {
    memset(&run->ctl.cmd, 0, sizeof(run->ctl.cmd));
  }
  tdr_model_set_ctl(run->model, &run->ctl);
  tdr_model_step(run->model, (const int8_t(*)[TDR_MAX_SAMPLES])adc, &out);
  run->cycle++;
  int64_t slot = run->cycle % HISTORY;
  run->fe_valid[slot] = tdr_model_fe_out(run->model)->valid;
  run->tr_valid[slot] = tdr_model_tr_out(run->model)->valid;
  run->fe_data[slot] = tdr_model_fe_out(run->model)->data;
  run->cdc[slot] = *tdr_model_cdc_out(run->model);
}

static void run_idle(run_t *run, int clocks)
{
  for (int i = 0; i < clocks; i++) {
    run_step(run, NULL);
  }
}

/* fe's sample at block position p of the block that leaves cdc in cycle u */
static tdr_cplx_t block_sample(const run_t *run, int64_t u, int p)
{
  int64_t beat = u - tdr_cdc_latency(run->n);
  int samples = 2 * run->n;
  if (p < samples) {
    beat--;
  } else {
    p -= samples;
  }
  static const tdr_cplx_t zero;
  if (beat < 1) {
    return zero;
  }
  return run->fe_data[beat % HISTORY].x[p];
}

/* Whether cdc's valid mark in cycle u is that of fe's beats c and c - 1 */
static int valid_follows(const run_t *run, int64_t u)
{
  int64_t beat = u - tdr_cdc_latency(run->n);
  int expected = beat >= 1 && run->fe_valid[beat % HISTORY] && run->fe_valid[(beat - 1) % HISTORY];
  return run->cdc[u % HISTORY].valid == expected;
}

/*
 * Distance of cdc's x output in cycle u from sign times the delayed input:
 * sample m is block position N + m
 */
static void delay_error(const run_t *run, int64_t u, int sign, double *worst, double *square)
{
  const tdr_cdc_out_t *out = &run->cdc[u % HISTORY];
  *worst = 0.0;
  *square = 0.0;
  for (int m = 0; m < 2 * run->n; m++) {
    tdr_cplx_t want = block_sample(run, u, run->n + m);
    double re = (double)out->data.x[m].re - sign * (double)want.re;
    double im = (double)out->data.x[m].im - sign * (double)want.im;
    *worst = fmax(*worst, fmax(fabs(re), fabs(im)));
    *square += re * re + im * im;
  }
  *square /= 4.0 * run->n;
}

/* Both table entries of bin k at gain (-j)^k times scale */
static void zero_entry(int k, double scale, int *re, int *im)
{
  static const int quarter_re[4] = {16384, 0, -16384, 0};
  static const int quarter_im[4] = {0, -16384, 0, 16384};
  *re = (int)lround(scale * quarter_re[k % 4]);
  *im = (int)lround(scale * quarter_im[k % 4]);
}

static tdr_model_cmd_t write_cmd(int index, int re, int im)
{
  tdr_model_cmd_t cmd;
  memset(&cmd, 0, sizeof(cmd));
  cmd.cdc_req.write = 1;
  cmd.cdc_req.index = (unsigned)index;
  cmd.cdc_req.re = re;
  cmd.cdc_req.im = im;
  return cmd;
}

/*
 * From reset the zero-dispersion table makes cdc a pure delay of
 * cdc_latency(N) clocks and N samples between fe and tr, with the valid mark
 * of both beats of the block, and tr reads cdc's output.
 */
static void test_zero_delay(int n)
{
  run_t run;
  run_new(&run, n, 11 + (uint64_t)n);
  int clocks = 200 + 4 * tdr_cdc_latency(n);
  int valid_wrong = 0;
  int64_t first_valid = -1;
  long beats = 0;
  double worst = 0.0;
  double square = 0.0;
  for (int i = 0; i < clocks; i++) {
    run_step(&run, NULL);
    int64_t u = run.cycle;
    const tdr_cdc_out_t *out = &run.cdc[u % HISTORY];
    valid_wrong += !valid_follows(&run, u);
    if (out->valid && first_valid < 0) {
      first_valid = u;
    }
    if (out->valid) {
      double beat_worst;
      double beat_square;
      delay_error(&run, u, 1, &beat_worst, &beat_square);
      worst = fmax(worst, beat_worst);
      square += beat_square;
      beats++;
    }
  }
  square /= beats > 0 ? (double)beats : 1.0;

  /* fe's first valid beat leaves in cycle fe_latency, and cdc's first is fe's second */
  int64_t expected_first = tdr_fe_latency(n) + 1 + tdr_cdc_latency(n);
  char detail[200];
  snprintf(detail, sizeof(detail), "valid_o from cycle %lld (expected %lld), %d cycles with the wrong mark",
           (long long)first_valid, (long long)expected_first, valid_wrong);
  char name[64];
  snprintf(name, sizeof(name), "chain_cdc_valid N=%d", n);
  check(first_valid == expected_first && valid_wrong == 0, name, detail);

  snprintf(detail, sizeof(detail), "%ld beats, largest error %.3g LSB, mean square %.4g LSB^2 per component",
           beats, worst, square);
  snprintf(name, sizeof(name), "chain_zero_table_delay N=%d", n);
#ifdef TDR_MODEL_DOUBLE
  check(beats > 100 && worst < DELAY_WORST && square < DELAY_MS, name, detail);
#else
  check(beats > 100 && worst <= DELAY_WORST && square <= DELAY_MS && (n != 4 || worst == 0.0), name, detail);
#endif
  run_free(&run);
}

/*
 * A negated zero-dispersion table is loaded through the table port and
 * swapped in. Every valid output beat before cycle t + F + 5 of a swap
 * command in cycle t must be the delayed input, and every one from then on
 * its negative. Writes and reads meet the swap as cdc's contention table
 * says, and a soft restart leaves tables, data and marks alone.
 */
static void test_swap(int n)
{
  run_t run;
  run_new(&run, n, 23 + (uint64_t)n);
  int bins = 4 * n;
  int stages = tdr_cdc_stages(n);
  char detail[240];
  char name[64];
  run_idle(&run, 40);

  /* Load the standby table, bin 1 with the wrong sign for now */
  for (int k = 0; k < bins; k++) {
    int re;
    int im;
    zero_entry(k, k == 1 ? 1.0 : -1.0, &re, &im);
    tdr_model_cmd_t cmd = write_cmd(k, re, im);
    run_step(&run, &cmd);
  }

  /* Read it back, each entry in the cycle after its request */
  int read_wrong = 0;
  for (int k = 0; k < bins; k++) {
    tdr_model_cmd_t cmd;
    memset(&cmd, 0, sizeof(cmd));
    cmd.cdc_req.read_standby = 1;
    cmd.cdc_req.index = (unsigned)k;
    run_step(&run, &cmd);
    int re;
    int im;
    zero_entry(k, k == 1 ? 1.0 : -1.0, &re, &im);
    const tdr_cdc_out_t *out = &run.cdc[run.cycle % HISTORY];
    read_wrong += out->coef_re != re || out->coef_im != im;
  }
  snprintf(name, sizeof(name), "chain_cdc_table_read N=%d", n);
  snprintf(detail, sizeof(detail), "%d of %d standby entries read back wrong", read_wrong, bins);
  check(read_wrong == 0, name, detail);
  run_idle(&run, 3);

  /* Swap in cycle t with bin 1 corrected in the same cycle */
  int64_t t = run.cycle;
  int re;
  int im;
  zero_entry(1, -1.0, &re, &im);
  tdr_model_cmd_t cmd = write_cmd(1, re, im);
  cmd.cdc_req.swap = 1;
  run_step(&run, &cmd);
  int pending_right = run.cdc[(t + 1) % HISTORY].swap_pending && !run.cdc[(t + 1) % HISTORY].swap_done;

  /* While pending: a second swap, and a write and a read of the active table at bin 2 */
  memset(&cmd, 0, sizeof(cmd));
  cmd.cdc_req.swap = 1;
  cmd.cdc_req.write = 1;
  cmd.cdc_req.index = 2;
  cmd.cdc_req.re = 1234;
  cmd.cdc_req.im = -4321;
  run_step(&run, &cmd);
  const tdr_cdc_out_t *done = &run.cdc[(t + 2) % HISTORY];
  int old_re;
  int old_im;
  zero_entry(2, 1.0, &old_re, &old_im);
  int done_right = done->swap_done && !done->swap_pending;
  int read_old = done->coef_re == old_re && done->coef_im == old_im;
  run_idle(&run, 2 * stages + 40);

  int swaps_once = 0;
  for (int64_t u = t + 1; u <= run.cycle; u++) {
    swaps_once += run.cdc[u % HISTORY].swap_done;
  }
  snprintf(name, sizeof(name), "chain_cdc_swap_port N=%d", n);
  snprintf(detail, sizeof(detail),
           "pending in t+1 %d, done in t+2 %d, active read in t+1 old %d, swap_done pulses %d, swap count %u",
           pending_right, done_right, read_old, swaps_once, tdr_model_cdc_swaps(run.model));
  check(pending_right && done_right && read_old && swaps_once == 1 && tdr_model_cdc_swaps(run.model) == 1, name,
        detail);

  /* Tables after the exchange */
  int table_wrong = 0;
  for (int k = 0; k < bins; k++) {
    int active_re;
    int active_im;
    int standby_re;
    int standby_im;
    tdr_model_cdc_entry(run.model, 0, k, &active_re, &active_im);
    tdr_model_cdc_entry(run.model, 1, k, &standby_re, &standby_im);
    zero_entry(k, -1.0, &re, &im);
    table_wrong += active_re != re || active_im != im;
    zero_entry(k, 1.0, &re, &im);
    if (k == 2) {
      re = 1234;
      im = -4321;
    }
    table_wrong += standby_re != re || standby_im != im;
  }
  snprintf(name, sizeof(name), "chain_cdc_swap_contention N=%d", n);
  snprintf(detail, sizeof(detail), "%d entries differ from the write in the swap cycle and the one while pending",
           table_wrong);
  check(table_wrong == 0, name, detail);

  /* A soft restart in the middle of the new table's run */
  memset(&cmd, 0, sizeof(cmd));
  cmd.soft_restart = 1;
  run_step(&run, &cmd);
  run_idle(&run, 3 * tdr_cdc_latency(n) + 40);
  int restart_wrong = 0;
  for (int k = 0; k < bins; k++) {
    tdr_model_cdc_entry(run.model, 0, k, &re, &im);
    int want_re;
    int want_im;
    zero_entry(k, -1.0, &want_re, &want_im);
    restart_wrong += re != want_re || im != want_im;
  }

  /* Every valid beat on the right side of the swap, and the marks through the restart */
  int64_t first_new = t + stages + 5;
  int wrong_side = 0;
  int valid_wrong = 0;
  long before = 0;
  long after = 0;
  int gap = 0;
  double worst = 0.0;
  for (int64_t u = 40; u <= run.cycle; u++) {
    valid_wrong += !valid_follows(&run, u);
    const tdr_cdc_out_t *out = &run.cdc[u % HISTORY];
    if (!out->valid) {
      gap += u > first_new;
      continue;
    }
    double plus_worst;
    double plus_square;
    double minus_worst;
    double minus_square;
    delay_error(&run, u, 1, &plus_worst, &plus_square);
    delay_error(&run, u, -1, &minus_worst, &minus_square);
    int is_new = minus_square < plus_square;
    wrong_side += is_new != (u >= first_new);
    worst = fmax(worst, is_new ? minus_worst : plus_worst);
    before += u < first_new;
    after += u >= first_new;
  }
  snprintf(name, sizeof(name), "chain_cdc_swap_block N=%d", n);
  snprintf(detail, sizeof(detail),
           "first new beat expected in cycle t+F+5 = t+%d: %ld beats before, %ld after, %d on the wrong side, "
           "largest error %.3g LSB",
           stages + 5, before, after, wrong_side, worst);
  check(before > 30 && after > 30 && wrong_side == 0 && worst <= DELAY_WORST + 1.0, name, detail);

  snprintf(name, sizeof(name), "chain_cdc_soft_restart N=%d", n);
  snprintf(detail, sizeof(detail),
           "%d table entries changed, %d cycles with the wrong valid mark, %d invalid cycles after the swap, swap "
           "count %u",
           restart_wrong, valid_wrong, gap, tdr_model_cdc_swaps(run.model));
  check(restart_wrong == 0 && valid_wrong == 0 && gap > 0 && tdr_model_cdc_swaps(run.model) == 1, name, detail);
  run_free(&run);
}

/*
 * A soft restart with the clear in cycle k: tr drops the beats that cdc
 * still holds, and its output is not valid from k + 1 to
 * k + fe_latency + cdc_latency + 7 and valid from then on, as after reset.
 * Clears 12 to fe_latency + cdc_latency - 1 clocks after reset or after an
 * earlier clear catch cdc with both invalid and valid beats inside. With
 * earlier > 0 a first clear in that cycle comes before the one checked.
 */
static void test_restart_valid(int n, int64_t earlier, int64_t clear)
{
  run_t run;
  run_new(&run, n, 41 + (uint64_t)n);
  int64_t command = clear - 1;
  int64_t first = clear + tdr_fe_latency(n) + tdr_cdc_latency(n) + 8;
  int64_t end = first + 300;
  for (int64_t c = 0; c < end; c++) {
    tdr_model_cmd_t cmd;
    memset(&cmd, 0, sizeof(cmd));
    cmd.soft_restart = c == command || c == earlier - 1;
    run_step(&run, &cmd);
  }
  int wrong = 0;
  int64_t rise = -1;
  int runs = 0;
  for (int64_t u = clear + 1; u <= run.cycle; u++) {
    int valid = run.tr_valid[u % HISTORY];
    wrong += valid != (u >= first);
    if (valid && !run.tr_valid[(u - 1) % HISTORY]) {
      runs++;
      if (rise < 0) {
        rise = u;
      }
    }
  }
  char name[64];
  char detail[240];
  if (earlier > 0) {
    snprintf(name, sizeof(name), "tr_restart_valid N=%d clear=%lld after %lld", n, (long long)clear,
             (long long)earlier);
  } else {
    snprintf(name, sizeof(name), "tr_restart_valid N=%d clear=%lld", n, (long long)clear);
  }
  snprintf(detail, sizeof(detail),
           "valid_o first rises in k+%lld (expected k+%lld), %d runs of valid beats after the clear, %d cycles "
           "with the wrong mark",
           rise < 0 ? -1LL : (long long)(rise - clear), (long long)(first - clear), runs, wrong);
  check(wrong == 0 && runs == 1, name, detail);
  run_free(&run);
}

/* A table of gain 1.99 saturates the output, and each such beat is counted once */
static void test_saturation(int n)
{
  run_t run;
  run_new(&run, n, 37 + (uint64_t)n);
  run_idle(&run, 120);
  for (int k = 0; k < 4 * n; k++) {
    int re;
    int im;
    zero_entry(k, 1.99, &re, &im);
    tdr_model_cmd_t cmd = write_cmd(k, re, im);
    cmd.cdc_req.swap = k == 4 * n - 1;
    run_step(&run, &cmd);
  }
  uint64_t start = tdr_model_cdc_saturated(run.model);
  int64_t first = run.cycle + 1;
  run_idle(&run, 200);
  long pulses = 0;
  long without_valid = 0;
  for (int64_t u = first; u <= run.cycle; u++) {
    pulses += run.cdc[u % HISTORY].saturated;
    without_valid += run.cdc[u % HISTORY].saturated && !run.cdc[u % HISTORY].valid;
  }
  uint64_t counted = tdr_model_cdc_saturated(run.model) - start;
  char name[64];
  char detail[200];
  snprintf(name, sizeof(name), "chain_cdc_saturation N=%d", n);
  snprintf(detail, sizeof(detail), "%ld saturated beats in 200 cycles, %llu counted, %ld without valid_o", pulses,
           (unsigned long long)counted, without_valid);
#ifdef TDR_MODEL_DOUBLE
  /* The double build never saturates */
  check(pulses == 0 && counted == 0, name, detail);
#else
  check(pulses > 100 && counted == (uint64_t)pulses && without_valid == 0, name, detail);
#endif
  run_free(&run);
}

/* foe on a clean PM-QPSK stream at 100 units per symbol, blocks of 16 beats */
#define FOE_CLOCKS 2000
#define FOE_OFFSET 100

typedef struct {
  int64_t lo[FOE_CLOCKS + 1];
  int64_t slewed[FOE_CLOCKS + 1];
  int word[FOE_CLOCKS + 1];
} foe_log_t;

/* Clock by clock, with lo_slew set to limit and changed to next at clock change_clock */
static void foe_run(unsigned limit, int clear_clock, int change_clock, unsigned next, foe_log_t *log)
{
  int n = 8;
  tdr_foe_t *foe = tdr_foe_new(n);
  static tdr_foe_in_t in;
  static tdr_foe_out_t out;
  memset(&in, 0, sizeof(in));
  tdr_gen_cfg_default(&in.pend.cfg);
  in.pend.format = TDR_FMT_PM_QPSK;
  in.pend.cfg.foe.block_log2 = 4;
  in.pend.cfg.foe.lo_enable = 1;
  in.pend.cfg.foe.lo_shift = 0;
  in.pend.cfg.foe.lo_slew = limit;
  tdr_link_cfg_default(&in.link);
  tdr_side_clear(&in.data.side);
  in.data.side.valid = 1;
  in.data.side.acq = TDR_ACQ_UP;
  tdr_cplx_t point = {256, 256};
  memset(log, 0, sizeof(*log));
  for (int clock = 0; clock < FOE_CLOCKS; clock++) {
    in.pend.force = clock == 0 || clock == change_clock;
    if (clock == change_clock) {
      in.pend.cfg.foe.lo_slew = next;
    }
    in.clear = clock == clear_clock;
    for (int lane = 0; lane < n; lane++) {
      in.data.x[lane] = tdr_rotate(point, (uint16_t)(-(clock * n + lane) * FOE_OFFSET));
      in.data.y[lane] = in.data.x[lane];
    }
    tdr_foe_step(foe, &in, &out);
    tdr_foe_lo(foe, &log->lo[clock + 1], &log->slewed[clock + 1]);
    log->word[clock + 1] = out.lo_offset;
  }
  tdr_foe_free(foe);
}

/*
 * The LO word's slew limit: with r = 8192 the word climbs half an LSB per
 * clock to each new L and L holds until it gets there, with no limit the
 * word is L a clock later, a clear slews the word back to zero, and a new
 * limit acts two clocks after its force.
 */
static void test_foe_slew(void)
{
  static foe_log_t log;
  char detail[240];
  unsigned limit = 8192;
  int64_t step = 4 * (int64_t)limit;

  foe_run(limit, -1, -1, 0, &log);
  int first = -1;
  for (int t = 1; t <= FOE_CLOCKS && first < 0; t++) {
    if (log.lo[t] != 0) {
      first = t;
    }
  }
  int64_t target = first > 0 ? log.lo[first] : 0;
  int64_t clocks = target / step;
  int ramp_wrong = 0;
  for (int64_t k = 0; first > 0 && k <= clocks && first + k <= FOE_CLOCKS; k++) {
    int64_t want = k * step < target ? k * step : target;
    ramp_wrong += log.slewed[first + k] != want || log.lo[first + k] != target ||
                  log.word[first + k] != (int)(want >> 16);
  }
  int held_wrong = 0;
  int updates = 0;
  int step_wrong = 0;
  for (int t = 1; t < FOE_CLOCKS; t++) {
    if (log.lo[t + 1] != log.lo[t]) {
      updates++;
      held_wrong += log.slewed[t] != log.lo[t];
    }
    int64_t moved = log.slewed[t + 1] - log.slewed[t];
    step_wrong += moved > step || moved < -step || abs(log.word[t + 1] - log.word[t]) > (int)(step >> 16) + 1;
  }
  snprintf(detail, sizeof(detail),
           "first L of %.2f LSB in clock %d, reached in %lld clocks with %d wrong, %d updates of L, %d while the "
           "word moved, %d steps above the limit",
           (double)target / 65536.0, first, (long long)clocks, ramp_wrong, updates, held_wrong, step_wrong);
  check(first > 0 && target >= 90 * 65536 && ramp_wrong == 0 && updates >= 3 && held_wrong == 0 && step_wrong == 0,
        "foe_lo_slew r=8192", detail);

  /* No limit: the word is L one clock later, and no update is held */
  foe_run(0, -1, -1, 0, &log);
  int late_wrong = 0;
  updates = 0;
  for (int t = 1; t < FOE_CLOCKS; t++) {
    late_wrong += log.slewed[t + 1] != log.lo[t] || log.word[t + 1] != (int)(log.lo[t] >> 16);
    updates += log.lo[t + 1] != log.lo[t];
  }
  snprintf(detail, sizeof(detail), "%d clocks in which the word is not the L of the clock before, %d updates of L",
           late_wrong, updates);
  check(late_wrong == 0 && updates >= 60, "foe_lo_slew r=0", detail);

  /* A clear once the word has settled: L is zero at once, the word slews down and L waits for it */
  int clear_clock = 700;
  foe_run(limit, clear_clock, -1, 0, &log);
  int64_t from = log.slewed[clear_clock + 1];
  int down_wrong = 0;
  int arrive = -1;
  for (int t = clear_clock + 1; t <= FOE_CLOCKS; t++) {
    int64_t want = from - (int64_t)(t - clear_clock - 1) * step;
    if (want <= 0) {
      arrive = t;
      break;
    }
    down_wrong += log.slewed[t] != want || log.lo[t] != 0;
  }
  int resumed = arrive > 0 && log.lo[FOE_CLOCKS] != 0;
  snprintf(detail, sizeof(detail),
           "word %.2f LSB after the clear, at zero in clock %d, %d clocks off the slope or with L moved, L resumed %d",
           (double)from / 65536.0, arrive, down_wrong, resumed);
  check(from > 0 && arrive > 0 && log.slewed[arrive] == 0 && down_wrong == 0 && resumed, "foe_lo_slew clear", detail);

  /* A force to no limit while the word slews: S is L two clocks after the force */
  foe_run(limit, -1, -1, 0, &log);
  int force = 600;
  while (force < FOE_CLOCKS - 2 && log.lo[force] - log.slewed[force] <= 2 * step) {
    force++;
  }
  foe_run(limit, -1, force, 0, &log);
  int slewing = log.lo[force + 1] - log.slewed[force + 1] > step;
  int snapped = log.slewed[force + 2] == log.lo[force + 1];
  snprintf(detail, sizeof(detail), "word slewing at the force %d, equal to L two clocks after it %d", slewing,
           snapped);
  check(slewing && snapped, "foe_lo_slew change", detail);
}

/* fe, cdc and tr in closed loop over the testbench channel */
#define LOOP_CLOCKS 700
#define LOOP_RATE_PPM 40.0

typedef struct {
  int n;
  /* ADC beat k: time of sample 0 and the sample period, in symbols */
  double start[LOOP_CLOCKS + 1];
  double period[LOOP_CLOCKS + 1];
  /* Word written at the end of clock c, minus 2^23 */
  double word[LOOP_CLOCKS + 1];
  /* tr's output in cycle c */
  int valid[LOOP_CLOCKS + 2];
  int slip[LOOP_CLOCKS + 2];
  double phase[LOOP_CLOCKS + 2];
} loop_log_t;

static void loop_run(int n, int freeze_clock, loop_log_t *log)
{
  chan_tx_t tx;
  static chan_line_t line;
  chan_tx_init(&tx, 5, CHAN_PM_QPSK, 4096, 0);
  chan_line_init(&line, &tx, 105);
  line.esn0_db = 30.0;
  line.start_phase = 0.37;
  line.rate_ppm = LOOP_RATE_PPM;
  chan_line_update(&line);

  tdr_fe_t *fe = tdr_fe_new(n);
  tdr_cdc_t *cdc = tdr_cdc_new(n);
  tdr_tr_t *tr = tdr_tr_new(n);
  static tdr_fe_in_t fe_in;
  static tdr_fe_out_t fe_out;
  static tdr_cdc_in_t cdc_in;
  static tdr_cdc_out_t cdc_out;
  static tdr_tr_in_t tr_in;
  static tdr_tr_out_t tr_out;
  memset(&fe_in, 0, sizeof(fe_in));
  memset(&fe_out, 0, sizeof(fe_out));
  memset(&cdc_in, 0, sizeof(cdc_in));
  memset(&cdc_out, 0, sizeof(cdc_out));
  memset(&tr_in, 0, sizeof(tr_in));
  memset(&tr_out, 0, sizeof(tr_out));
  tr_out.synth_word = 1u << 23;
  memset(log, 0, sizeof(*log));
  log->n = n;

  int8_t adc[4][CHAN_MAX_SAMPLES];
  int acquired = 0;
  for (int clock = 0; clock < LOOP_CLOCKS; clock++) {
    log->start[clock] = line.sample_time;
    chan_line_beat(&line, n, tr_out.synth_word, 0, adc);
    log->period[clock] = line.last_sample_period;

    /* Each unit takes what its neighbour shows in this clock */
    tr_in.valid = cdc_out.valid;
    tr_in.data = cdc_out.data;
    tr_in.acquire = !acquired && tr_out.valid;
    acquired |= tr_in.acquire;
    tr_in.los = clock >= freeze_clock;
    cdc_in.valid = fe_out.valid;
    cdc_in.data = fe_out.data;
    for (int lane = 0; lane < 4; lane++) {
      memcpy(fe_in.adc[lane], adc[lane], (size_t)(2 * n));
    }
    tdr_fe_step(fe, &fe_in, &fe_out);
    tdr_cdc_step(cdc, &cdc_in, &cdc_out);
    tdr_tr_step(tr, &tr_in, &tr_out);

    log->word[clock] = (double)tr_out.synth_word - (double)(1u << 23);
    log->valid[clock + 1] = tr_out.valid;
    log->slip[clock + 1] = tr_out.slip.valid;
    log->phase[clock + 1] = (double)tr_out.phase;
  }
  tdr_fe_free(fe);
  tdr_cdc_free(cdc);
  tdr_tr_free(tr);
  chan_tx_free(&tx);
}

/* ADC time of input position x (in samples, fractional) of tr's input beat b */
static double read_time(const loop_log_t *log, int64_t b, double x)
{
  int samples = 2 * log->n;
  double index = (double)samples * (double)(b - tdr_cdc_latency(log->n) - 12) + log->n + x;
  int64_t beat = (int64_t)floor(index / samples);
  if (beat < 0 || beat > LOOP_CLOCKS) {
    return NAN;
  }
  return log->start[beat] + (index - (double)samples * (double)beat) * log->period[beat];
}

/*
 * The predictor on a frozen word: tr's loop is held from a clock in its
 * boosted pull-in on, so the word stops and tau moves only by the lead.
 * The read point of tr's output beats (the ADC time at position tau) must
 * then advance at the frozen word's rate from about 15 clocks after the
 * last word change, as if cdc added no delay, while the ADC's own samples
 * reach that rate only tr_synth_delay clocks after it.
 */
static void test_predictor(int n)
{
  static loop_log_t log;
  int d = tdr_tr_synth_delay(n);
  int preset_end = tdr_fe_latency(n) + tdr_cdc_latency(n) + 7 + 60;
  int freeze = preset_end + 20;
  loop_run(n, freeze, &log);

  /* Last clock in which the word changed */
  int last_change = freeze;
  for (int c = freeze; c < LOOP_CLOCKS; c++) {
    if (log.word[c] != log.word[c - 1]) {
      last_change = c;
    }
  }
  double frozen = log.word[LOOP_CLOCKS - 1];
  double spacing = 2.0 * n * 0.5 / (1.0 + frozen / 4294967296.0);

  /* Beat b on tr's output leaves in cycle b + 6 with the tau it read */
  double read_worst = 0.0;
  double raw_worst = 0.0;
  double late_worst = 0.0;
  double mean_worst = 0.0;
  double side_worst = 0.0;
  int slips = 0;
  double g = (double)n / 4294967296.0;
  int beats = 0;
  for (int64_t b = last_change + 16; b < LOOP_CLOCKS - 8; b++) {
    if (!log.valid[b + 6] || !log.valid[b + 7]) {
      continue;
    }
    if (log.slip[b + 7]) {
      slips++;
      continue;
    }
    double read = read_time(&log, b + 1, log.phase[b + 7] / 262144.0) - read_time(&log, b, log.phase[b + 6] / 262144.0);
    double raw = read_time(&log, b + 1, 0.0) - read_time(&log, b, 0.0);

    /* Mean over the beat's samples, and what the side weights 1/8 of u(b-d-1) and u(b+1-d) leave */
    double mean = 0.0;
    for (int j = 0; j < 2 * n; j++) {
      mean += read_time(&log, b + 1, j + log.phase[b + 7] / 262144.0) - read_time(&log, b, j + log.phase[b + 6] / 262144.0);
    }
    mean /= 2.0 * n;
    double side = g / 8.0 * (log.word[b + 1 - d] - 2.0 * log.word[b - d] + log.word[b - d - 1]);
    if (b <= last_change + d) {
      mean_worst = fmax(mean_worst, fabs(mean - spacing));
      side_worst = fmax(side_worst, fabs(side));
      read_worst = fmax(read_worst, fabs(read - spacing));
      raw_worst = fmax(raw_worst, fabs(raw - spacing));
    } else if (b > last_change + d + 1) {
      late_worst = fmax(late_worst, fmax(fabs(read - spacing), fabs(raw - spacing)));
    }
    beats++;
  }
  char name[64];
  char detail[600];
  snprintf(name, sizeof(name), "predictor_frozen_word N=%d", n);
  snprintf(detail, sizeof(detail),
           "word frozen at %.0f LSB from clock %d, between 16 and d + 1 = %d clocks after it the read point is off "
           "the frozen rate by %.3g symbol per beat and the ADC samples by %.3g, later both by %.3g, %d beats, "
           "%d slips, beat mean off by %.3g against %.3g from the side weights",
           frozen, last_change, d + 1, read_worst, raw_worst, late_worst, beats, slips, mean_worst, side_worst);
  check(beats > 100 && slips == 0 && raw_worst > 1e-4 && read_worst < 0.05 * raw_worst && late_worst < 1e-9, name,
        detail);
}

int main(void)
{
  static const int sizes[] = {4, 8, 16, 32, 64};
  for (size_t i = 0; i < sizeof(sizes) / sizeof(sizes[0]); i++) {
    test_zero_delay(sizes[i]);
  }
  test_swap(4);
  test_swap(8);
  test_swap(64);
  test_saturation(8);
  static const int64_t clears_8[] = {11, 12, 26, 32, 33, 401};
  static const int64_t clears_64[] = {11, 12, 26, 42, 43, 401};
  for (size_t i = 0; i < sizeof(clears_8) / sizeof(clears_8[0]); i++) {
    test_restart_valid(8, 0, clears_8[i]);
    test_restart_valid(64, 0, clears_64[i]);
  }
  test_restart_valid(8, 401, 427);
  test_restart_valid(64, 401, 427);
  test_foe_slew();
  test_predictor(8);
  test_predictor(64);
  printf("chain selftest%s: %d passed, %d failed\n", BUILD, passed, failed);
  return failed != 0;
}
