/* The cdc model against the overlap-save reference, the coefficient formula and the link's dispersion */
#include <complex.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cdc_reference.h"
#include "tdr_cdc_table.h"
#include "tdr_channel.h"
#include "tdr_model_int.h"

#define SYMBOL_RATE 25.6e9
#define WAVELENGTH 1550e-9
#define LIGHT_SPEED 299792458.0
#define ROLLOFF 0.2
/* Mean square per component that the zero-dispersion table may add, and of rounding to the output grid */
#define ROUNDING_MS 0.07
#define OUTPUT_MS (1.0 / 12.0)
/* Largest mean square of one rounding half up, in its own LSB */
#define STEP_MS 0.25
/* Signal to residual in every lane at the reach, for at most 0.3 dB at PM-16-QAM's crossing near 17.3 dB */
#define REACH_SIR_DB 30.0
/* Largest carrier offset either way, in symbol rates */
#define CARRIER_MARGIN 0.098
/* The link's field at the input's usual RMS, and its samples per lane after the channel has settled */
#define LINK_SCALE 181.0
#define LINK_SETTLE_BEATS 32
#define LINK_LANE_SAMPLES 1024
/* Step of the reach search, as a fraction of the reach without margin */
#define REACH_STEP 0.01
#define REACH_STEPS 100

#ifdef TDR_MODEL_DOUBLE
#define BUILD " double"
#else
#define BUILD ""
#endif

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

#ifndef TDR_MODEL_DOUBLE
/*
 * Mean square per component that the internal roundings can add at the
 * output, each at most STEP_MS of its own LSB and white, times the gain of
 * the stages after it: 1/16 for every twiddle layer of the FFT, and 1/16
 * (even L) or 1/8 (odd L) for the table product and every twiddle layer of
 * the inverse transform.
 */
static double rounding_bound(int n)
{
  int bits = 2;
  while ((1 << (bits - 2)) < n) bits++;
  int layers = (bits - 1) / 2;
  double after_table = bits % 2 == 0 ? 1.0 / 16.0 : 1.0 / 8.0;
  return STEP_MS * (layers / 16.0 + (layers + 1) * after_table);
}
#endif

/* Group delay of the link in symbols per symbol rate, from first principles */
static double link_k(double ps_nm)
{
  return ps_nm * 1e-3 * WAVELENGTH * WAVELENGTH / LIGHT_SPEED * SYMBOL_RATE * SYMBOL_RATE;
}

/* Group delay of the link in symbols per symbol rate, back to ps/nm */
static double link_ps_nm(double k)
{
  return k / link_k(1.0);
}

/* Reach without margin, where the band's delay spread is N symbols */
static double plain_reach_ps_nm(int n)
{
  return link_ps_nm(n / (1.0 + 2.0 * CARRIER_MARGIN + ROLLOFF));
}

/* Model run: the table through the port, then beats of samples, outputs collected from beat 1 on */
typedef struct {
  int n;
  int beats;
  double complex *in_x;
  double complex *in_y;
  double complex *out_x;
  double complex *out_y;
  int saturated;
} run_t;

static void run_new(run_t *run, int n, int beats)
{
  memset(run, 0, sizeof(*run));
  run->n = n;
  run->beats = beats;
  size_t samples = (size_t)beats * 2 * n;
  run->in_x = calloc(samples, sizeof(double complex));
  run->in_y = calloc(samples, sizeof(double complex));
  run->out_x = calloc(samples, sizeof(double complex));
  run->out_y = calloc(samples, sizeof(double complex));
  if (!run->in_x || !run->in_y || !run->out_x || !run->out_y) exit(2);
}

static void run_free(run_t *run)
{
  free(run->in_x);
  free(run->in_y);
  free(run->out_x);
  free(run->out_y);
}

static void model_run(run_t *run, const tdr_cdc_coef_t *table)
{
  int n = run->n;
  int beat = 2 * n;
  tdr_cdc_t *cdc = tdr_cdc_new(n);
  static tdr_cdc_in_t in;
  static tdr_cdc_out_t out;
  memset(&in, 0, sizeof(in));
  if (table) {
    for (int k = 0; k < 4 * n; k++) {
      in.req.write = 1;
      in.req.index = (unsigned)k;
      in.req.re = table[k].re;
      in.req.im = table[k].im;
      tdr_cdc_step(cdc, &in, &out);
    }
    memset(&in.req, 0, sizeof(in.req));
    in.req.swap = 1;
    tdr_cdc_step(cdc, &in, &out);
    in.req.swap = 0;
    tdr_cdc_step(cdc, &in, &out);
  }
  int latency = tdr_cdc_latency(n);
  int next = 1;
  for (int c = 0; c < run->beats + latency; c++) {
    in.valid = c < run->beats;
    for (int j = 0; j < beat; j++) {
      double complex x = in.valid ? run->in_x[c * beat + j] : 0.0;
      double complex y = in.valid ? run->in_y[c * beat + j] : 0.0;
      in.data.x[j].re = (tdr_num_t)creal(x);
      in.data.x[j].im = (tdr_num_t)cimag(x);
      in.data.y[j].re = (tdr_num_t)creal(y);
      in.data.y[j].im = (tdr_num_t)cimag(y);
    }
    tdr_cdc_step(cdc, &in, &out);
    if (out.valid && next < run->beats) {
      for (int j = 0; j < beat; j++) {
        run->out_x[next * beat + j] = out.data.x[j].re + I * out.data.x[j].im;
        run->out_y[next * beat + j] = out.data.y[j].re + I * out.data.y[j].im;
      }
      run->saturated += out.saturated;
      next++;
    }
  }
  if (next != run->beats) {
    printf("model run: %d of %d output beats\n", next - 1, run->beats - 1);
    failed++;
  }
  tdr_cdc_free(cdc);
}

/* The reference's output beats for the same input, from beat 1 on */
static void reference_run(const run_t *run, const double complex *coefficients, double complex *out_x,
                          double complex *out_y)
{
  int beat = 2 * run->n;
  for (int c = 1; c < run->beats; c++) {
    cdc_ref_block(run->n, &run->in_x[(c - 1) * beat], &run->in_x[c * beat], coefficients, &out_x[c * beat]);
    cdc_ref_block(run->n, &run->in_y[(c - 1) * beat], &run->in_y[c * beat], coefficients, &out_y[c * beat]);
  }
}

static void table_values(const tdr_cdc_coef_t *table, int bins, double complex *values)
{
  for (int k = 0; k < bins; k++) {
    values[k] = (table[k].re + I * table[k].im) / 16384.0;
  }
}

/* Mean square per component and largest error of out against want from beat 1 on */
static void compare(const run_t *run, const double complex *want_x, const double complex *want_y, double *ms,
                    double *worst)
{
  int beat = 2 * run->n;
  double sum = 0.0;
  *worst = 0.0;
  long count = 0;
  for (int i = beat; i < run->beats * beat; i++) {
    double complex e[2] = {run->out_x[i] - want_x[i], run->out_y[i] - want_y[i]};
    for (int p = 0; p < 2; p++) {
      sum += creal(e[p]) * creal(e[p]) + cimag(e[p]) * cimag(e[p]);
      if (fabs(creal(e[p])) > *worst) *worst = fabs(creal(e[p]));
      if (fabs(cimag(e[p])) > *worst) *worst = fabs(cimag(e[p]));
      count += 2;
    }
  }
  *ms = sum / count;
}

static double clip10(double value)
{
  double r = floor(value + 0.5);
  return r > 511 ? 511 : (r < -512 ? -512 : r);
}

static void gaussian_input(run_t *run, tdr_rng_t *rng, double rms)
{
  int samples = run->beats * 2 * run->n;
  for (int i = 0; i < samples; i++) {
    run->in_x[i] = clip10(rms * tdr_rng_gauss(rng)) + I * clip10(rms * tdr_rng_gauss(rng));
    run->in_y[i] = clip10(rms * tdr_rng_gauss(rng)) + I * clip10(rms * tdr_rng_gauss(rng));
  }
}

static void test_table(int n)
{
  char detail[200];
  tdr_cdc_coef_t table[TDR_CDC_TABLE_MAX_BINS];
  int bins = tdr_cdc_table(0.0, SYMBOL_RATE, WAVELENGTH, ROLLOFF, n, table);
  static const int quarter[4][2] = {{16384, 0}, {0, -16384}, {-16384, 0}, {0, 16384}};
  int wrong = 0;
  for (int k = 0; k < bins; k++) {
    wrong += table[k].re != quarter[k % 4][0] || table[k].im != quarter[k % 4][1];
  }
  char name[80];
  snprintf(detail, sizeof(detail), "%d bins, %d differ from (-j)^k", bins, wrong);
  snprintf(name, sizeof(name), "table_zero N=%d", n);
  check(bins == 4 * n && wrong == 0, name, detail);

  /* In band the table is the inverse fiber and the centring delay, rounded to Q1.14 */
  double reach = tdr_cdc_reach_ps_nm(n, SYMBOL_RATE, WAVELENGTH, ROLLOFF);
  double k = link_k(reach);
  double complex ideal[TDR_CDC_TABLE_MAX_BINS];
  tdr_cdc_table(reach, SYMBOL_RATE, WAVELENGTH, ROLLOFF, n, table);
  cdc_ref_ideal(n, k, n, ideal);
  double edge = (1.0 + ROLLOFF) / 4.0 + CARRIER_MARGIN / 2.0;
  double worst = 0.0;
  double gain = 0.0;
  for (int bin = 0; bin < bins; bin++) {
    double nu = bin < bins / 2 ? (double)bin / bins : (double)bin / bins - 1.0;
    double complex h = (table[bin].re + I * table[bin].im) / 16384.0;
    if (fabs(nu) <= edge && cabs(h - ideal[bin]) > worst) worst = cabs(h - ideal[bin]);
    if (fabs(cabs(h) - 1.0) > gain) gain = fabs(cabs(h) - 1.0);
  }
  snprintf(detail, sizeof(detail), "%.0f ps/nm (k = %.3f symbols per Rs): in-band error %.2e, gain error %.2e of one",
           reach, k, worst, gain);
  snprintf(name, sizeof(name), "table_band N=%d", n);
  check(worst <= 0.5 * sqrt(2.0) / 16384.0 && gain <= sqrt(2.0) / 16384.0 && reach > 0.0 &&
            reach <= plain_reach_ps_nm(n),
        name, detail);

  /*
   * Delay between neighbouring bins in samples: inside the overlap (0 to 2N)
   * everywhere, and back at the centre N across half the sample rate, where
   * the out-of-band return ends.
   */
  double lowest = 1e9;
  double highest = -1e9;
  double nyquist = 0.0;
  for (int bin = 0; bin < bins; bin++) {
    double complex h = table[bin].re + I * table[bin].im;
    double complex next = table[(bin + 1) % bins].re + I * table[(bin + 1) % bins].im;
    double delay = -carg(next * conj(h)) * bins / (2.0 * M_PI);
    if (delay < lowest) lowest = delay;
    if (delay > highest) highest = delay;
    if (bin == bins / 2 - 1) nyquist = delay;
  }
  snprintf(detail, sizeof(detail), "delay from %.2f to %.2f samples, %.2f across half the sample rate", lowest,
           highest, nyquist);
  snprintf(name, sizeof(name), "table_delay N=%d", n);
  check(lowest >= -0.01 && highest <= 2 * n + 0.01 && fabs(nyquist - n) <= 1.0, name, detail);
}

static void test_delay(int n, tdr_rng_t *rng)
{
  char detail[200];
  char name[80];
  snprintf(name, sizeof(name), "zero_table_delay N=%d", n);
  run_t run;
  run_new(&run, n, 400);
  gaussian_input(&run, rng, 128.0);
  model_run(&run, NULL);
  int beat = 2 * n;
  double complex *want_x = calloc((size_t)run.beats * beat, sizeof(double complex));
  double complex *want_y = calloc((size_t)run.beats * beat, sizeof(double complex));
  for (int i = beat; i < run.beats * beat; i++) {
    want_x[i] = run.in_x[i - n];
    want_y[i] = run.in_y[i - n];
  }
  double ms;
  double worst;
  compare(&run, want_x, want_y, &ms, &worst);
#ifdef TDR_MODEL_DOUBLE
  snprintf(detail, sizeof(detail), "largest error %.2e", worst);
  check(worst < 1e-9, name, detail);
#else
  snprintf(detail, sizeof(detail), "mean square %.4f LSB^2 per component, largest %.0f LSB, %d saturated", ms, worst,
           run.saturated);
  check(ms <= ROUNDING_MS && (n != 4 || ms == 0.0) && run.saturated == 0, name, detail);
#endif
  free(want_x);
  free(want_y);
  run_free(&run);
}

/* Random data and a random table of unit-bounded bins against the reference */
static void test_reference(int n, tdr_rng_t *rng, int dispersion, int impulses)
{
  char detail[240];
  int beat = 2 * n;
  int bins = 4 * n;
  tdr_cdc_coef_t table[TDR_CDC_TABLE_MAX_BINS];
  const char *what;
  if (dispersion) {
    tdr_cdc_table(tdr_cdc_reach_ps_nm(n, SYMBOL_RATE, WAVELENGTH, ROLLOFF), SYMBOL_RATE, WAVELENGTH, ROLLOFF, n,
                  table);
    what = "reach table";
  } else {
    for (int k = 0; k < bins; k++) {
      double angle = TDR_TWO_PI * tdr_rng_uniform(rng);
      double size = 16383.0 * sqrt(tdr_rng_uniform(rng));
      table[k].re = (int16_t)lround(size * cos(angle));
      table[k].im = (int16_t)lround(size * sin(angle));
    }
    what = "random table";
  }
  double complex coefficients[TDR_CDC_TABLE_MAX_BINS];
  table_values(table, bins, coefficients);

  run_t run;
  if (impulses) {
    /* One unit of 300 at every position of a beat, two beats apart, on x re and y im */
    run_new(&run, n, 4 * beat + 4);
    for (int j = 0; j < beat; j++) {
      run.in_x[(2 * j + 1) * beat + j] = 300.0;
      run.in_y[(2 * j + 1) * beat + j] = -300.0 * I;
    }
    what = dispersion ? "reach table impulses" : "random table impulses";
  } else {
    run_new(&run, n, 300);
    gaussian_input(&run, rng, 100.0);
  }
  model_run(&run, table);
  double complex *want_x = calloc((size_t)run.beats * beat, sizeof(double complex));
  double complex *want_y = calloc((size_t)run.beats * beat, sizeof(double complex));
  reference_run(&run, coefficients, want_x, want_y);
  double ms;
  double worst;
  compare(&run, want_x, want_y, &ms, &worst);
#ifdef TDR_MODEL_DOUBLE
  char name[80];
  snprintf(name, sizeof(name), "reference N=%d %s", n, what);
  snprintf(detail, sizeof(detail), "largest error %.2e", worst);
  check(worst < 1e-9, name, detail);
#else
  char name[80];
  double bound = OUTPUT_MS + rounding_bound(n);
  snprintf(name, sizeof(name), "reference N=%d %s", n, what);
  snprintf(detail, sizeof(detail), "mean square %.4f LSB^2 per component (bound %.4f), largest %.2f LSB", ms, bound,
           worst);
  check(ms <= bound && run.saturated == 0, name, detail);
#endif
  free(want_x);
  free(want_y);
  run_free(&run);
}

/*
 * The x field of the PM-16-QAM link without noise, at a carrier offset in
 * symbol rates and an accumulated dispersion, scaled to the input's range.
 */
static double complex *link_field(int n, int beats, double offset, double ps_nm)
{
  int beat = 2 * n;
  chan_tx_t tx;
  chan_line_t line;
  if (chan_tx_init(&tx, 41, CHAN_PM_16QAM, 1024, 0) != 0) exit(2);
  chan_line_init(&line, &tx, 41);
  line.noise_enable = 0;
  line.rolloff = ROLLOFF;
  line.carrier_offset = offset;
  line.dispersion_ps_nm = ps_nm;
  chan_line_update(&line);
  double complex *field = malloc((size_t)beats * beat * sizeof(double complex));
  if (!field) exit(2);
  int8_t adc[4][CHAN_MAX_SAMPLES];
  for (int b = 0; b < beats; b++) {
    chan_line_beat(&line, n, line.synth_center, 0, adc);
    for (int j = 0; j < beat; j++) field[b * beat + j] = LINK_SCALE * line.field[0][j];
  }
  chan_tx_free(&tx);
  return field;
}

/*
 * Signal to residual in dB of the worst output lane: the dispersed field
 * through a table against the undispersed field N samples earlier. The
 * model runs the table in the double build, the reference otherwise.
 */
static double link_sir(int n, double offset, const double complex *dispersed, const tdr_cdc_coef_t *table,
                       int *worst_lane)
{
  int beat = 2 * n;
  int beats = LINK_SETTLE_BEATS + LINK_LANE_SAMPLES;
  /* The undispersed field is the same at every step of a search, one for each offset */
  static double complex *clean_fields[2];
  static int clean_n[2];
  static double clean_offset[2];
  int side = offset < 0.0;
  if (!clean_fields[side] || clean_n[side] != n || clean_offset[side] != offset) {
    free(clean_fields[side]);
    clean_fields[side] = link_field(n, beats, offset, 0.0);
    clean_n[side] = n;
    clean_offset[side] = offset;
  }
  const double complex *clean = clean_fields[side];

  run_t run;
  run_new(&run, n, beats);
  memcpy(run.in_x, dispersed, (size_t)beats * beat * sizeof(double complex));
#ifdef TDR_MODEL_DOUBLE
  model_run(&run, table);
  double complex *out = run.out_x;
#else
  double complex coefficients[TDR_CDC_TABLE_MAX_BINS];
  table_values(table, 4 * n, coefficients);
  double complex *out = calloc((size_t)beats * beat, sizeof(double complex));
  double complex *out_y = calloc((size_t)beats * beat, sizeof(double complex));
  if (!out || !out_y) exit(2);
  reference_run(&run, coefficients, out, out_y);
  free(out_y);
#endif

  double lane_error[2 * TDR_MAX_SYM_PER_CLK] = {0};
  double lane_power[2 * TDR_MAX_SYM_PER_CLK] = {0};
  for (int b = LINK_SETTLE_BEATS; b < beats; b++) {
    for (int j = 0; j < beat; j++) {
      double complex want = clean[b * beat + j - n];
      double complex e = out[b * beat + j] - want;
      lane_error[j] += creal(e) * creal(e) + cimag(e) * cimag(e);
      lane_power[j] += creal(want) * creal(want) + cimag(want) * cimag(want);
    }
  }
  double worst_db = 1000.0;
  for (int j = 0; j < beat; j++) {
    double sir = 10.0 * log10(lane_power[j] / lane_error[j]);
    if (sir < worst_db) {
      worst_db = sir;
      *worst_lane = j;
    }
  }
#ifndef TDR_MODEL_DOUBLE
  free(out);
#endif
  run_free(&run);
  return worst_db;
}

#ifndef TDR_MODEL_DOUBLE
/* The link at the table function's reach, at the largest carrier offset either way, in every lane */
static void test_link(int n, double offset)
{
  char detail[240];
  char name[80];
  double reach = tdr_cdc_reach_ps_nm(n, SYMBOL_RATE, WAVELENGTH, ROLLOFF);
  tdr_cdc_coef_t table[TDR_CDC_TABLE_MAX_BINS];
  tdr_cdc_table(reach, SYMBOL_RATE, WAVELENGTH, ROLLOFF, n, table);
  int lane = 0;
  double complex *dispersed = link_field(n, LINK_SETTLE_BEATS + LINK_LANE_SAMPLES, offset, reach);
  double sir = link_sir(n, offset, dispersed, table, &lane);
  free(dispersed);
  snprintf(name, sizeof(name), "link_reach N=%d offset %+.3f", n, offset);
  snprintf(detail, sizeof(detail), "%.0f ps/nm: signal to residual %.1f dB in the worst lane (%d), target %.0f dB",
           reach, sir, lane, REACH_SIR_DB);
  check(sir >= REACH_SIR_DB, name, detail);
}
#endif

#ifdef TDR_MODEL_DOUBLE
enum { SHAPE_TABLE, SHAPE_CLAMP };

/*
 * The table function's table, or for comparison the earlier formula, which
 * holds the group delay at its band-edge value outside the band.
 */
static void table_for_shape(int shape, double ps_nm, int n, tdr_cdc_coef_t *table)
{
  if (shape == SHAPE_TABLE) {
    tdr_cdc_table(ps_nm, SYMBOL_RATE, WAVELENGTH, ROLLOFF, n, table);
    return;
  }
  int bins = 4 * n;
  double b = 4.0 * M_PI * link_k(ps_nm);
  double edge = (1.0 + ROLLOFF) / 4.0 + CARRIER_MARGIN / 2.0;
  for (int k = 0; k < bins; k++) {
    double nu = k < bins / 2 ? (double)k / bins : (double)k / bins - 1.0;
    double q = fabs(nu) <= edge ? nu * nu : edge * edge + 2.0 * edge * (fabs(nu) - edge);
    double theta = -M_PI * k / 2.0 - b * q;
    table[k].re = (int16_t)round(16384.0 * cos(theta));
    table[k].im = (int16_t)round(16384.0 * sin(theta));
  }
}

/* Worst lane of every shape and offset at the steps of one size, each step run once */
static struct {
  int n;
  int done[REACH_STEPS + 2];
  double sir[REACH_STEPS + 2][2][2];
  int lane[REACH_STEPS + 2][2][2];
} reach_runs;

/* Worst lane over both offsets at a step of the search, printed with a note */
static double reach_step(int n, int step, int shape, const char *note)
{
  double ps_nm = plain_reach_ps_nm(n) * step * REACH_STEP;
  if (reach_runs.n != n) {
    memset(&reach_runs, 0, sizeof(reach_runs));
    reach_runs.n = n;
  }
  if (!reach_runs.done[step]) {
    for (int side = 0; side < 2; side++) {
      double offset = side ? -CARRIER_MARGIN : CARRIER_MARGIN;
      double complex *dispersed = link_field(n, LINK_SETTLE_BEATS + LINK_LANE_SAMPLES, offset, ps_nm);
      for (int each = 0; each < 2; each++) {
        tdr_cdc_coef_t table[TDR_CDC_TABLE_MAX_BINS];
        table_for_shape(each, ps_nm, n, table);
        reach_runs.sir[step][each][side] = link_sir(n, offset, dispersed, table, &reach_runs.lane[step][each][side]);
      }
      free(dispersed);
    }
    reach_runs.done[step] = 1;
  }

  double worst = 1000.0;
  for (int side = 0; side < 2; side++) {
    double sir = reach_runs.sir[step][shape][side];
    if (note) {
      printf("  %-9s N=%-2d %3d%% %5.0f ps/nm offset %+.3f: %6.2f dB in lane %d\n", note, n, step, ps_nm,
             side ? -CARRIER_MARGIN : CARRIER_MARGIN, sir, reach_runs.lane[step][shape][side]);
    }
    if (sir < worst) worst = sir;
  }
  return worst;
}

/*
 * Reach of one table shape: bisection over steps of REACH_STEP of the reach
 * without margin, on the worst lane of both offsets. Returns the last step
 * that holds the target.
 */
static int reach_search(int n, int shape)
{
  int low = 0;
  int high = REACH_STEPS;
  while (high - low > 1) {
    int middle = (low + high) / 2;
    if (reach_step(n, middle, shape, NULL) >= REACH_SIR_DB) {
      low = middle;
    } else {
      high = middle;
    }
  }
  return low;
}

static int reach_main(void)
{
  static const int sizes[] = {4, 8, 16, 32, 64};
  printf("reach: worst lane at the largest carrier offset either way, target %.0f dB, steps of %.0f%% of the reach "
         "without margin\n",
         REACH_SIR_DB, 100.0 * REACH_STEP);
  for (int i = 0; i < 5; i++) {
    int n = sizes[i];
    char detail[240];
    char name[80];
    int clamp = reach_search(n, SHAPE_CLAMP);
    int step = reach_search(n, SHAPE_TABLE);

    /* Bisection assumes that the residue grows with the dispersion, so a few steps below are run as well */
    double below = 1000.0;
    for (int quarter = 1; quarter < 4; quarter++) {
      double sir = reach_step(n, step * quarter / 4, SHAPE_TABLE, "below");
      if (sir < below) below = sir;
    }
    reach_step(n, REACH_STEPS, SHAPE_CLAMP, "clamp");
    reach_step(n, REACH_STEPS, SHAPE_TABLE, "no margin");
    double at = reach_step(n, step, SHAPE_TABLE, "reach");
    double beyond = reach_step(n, step + 1, SHAPE_TABLE, "beyond");
    double plain = plain_reach_ps_nm(n);
    double ps_nm = plain * step * REACH_STEP;
    double given = tdr_cdc_reach_ps_nm(n, SYMBOL_RATE, WAVELENGTH, ROLLOFF);
    snprintf(name, sizeof(name), "cdc_reach N=%d", n);
    snprintf(detail, sizeof(detail),
             "%d%% of %.0f ps/nm is %.0f ps/nm (%.1f km at 17 ps/(nm km)), %.2f dB there, %.2f dB a step beyond, "
             "at least %.2f dB below; table function %.0f ps/nm; the clamp reaches %d%%",
             step, plain, ps_nm, ps_nm / 17.0, at, beyond, below, given, clamp);
    check(at >= REACH_SIR_DB && below >= REACH_SIR_DB && beyond < REACH_SIR_DB && given <= ps_nm * (1.0 + 1e-12) &&
              given > ps_nm - plain * REACH_STEP,
          name, detail);
  }
  printf("cdc reach: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
#endif

int main(int argc, char **argv)
{
#ifdef TDR_MODEL_DOUBLE
  if (argc > 1 && strcmp(argv[1], "reach") == 0) return reach_main();
#endif
  (void)argv;
  if (argc > 1) {
    fprintf(stderr, "usage: cdc_selftest [reach]\n");
    return 2;
  }
  tdr_rng_t rng;
  tdr_rng_seed(&rng, 11);
  static const int sizes[] = {4, 8, 16, 32, 64};
  for (int i = 0; i < 5; i++) {
    int n = sizes[i];
    test_table(n);
    test_delay(n, &rng);
    test_reference(n, &rng, 0, 0);
    test_reference(n, &rng, 1, 0);
    test_reference(n, &rng, 0, 1);
    test_reference(n, &rng, 1, 1);
  }
#ifndef TDR_MODEL_DOUBLE
  static const int link_sizes[] = {4, 8, 64};
  for (int i = 0; i < 3; i++) {
    test_link(link_sizes[i], 0.098);
    test_link(link_sizes[i], -0.098);
  }
#endif
  printf("cdc selftest: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
