/* DPI-C side of the tdr_cdc unit testbench: stimulus, model, reference and checks */
#include <complex.h>
#include <stdio.h>
#include <string.h>

#include "cdc_reference.h"
#include "tdr_cdc_table.h"
#include "tdr_model_int.h"

#define RESET_CYCLES 4
#define REPORT_LIMIT 10
#define OPS_MAX 8192
#define HISTORY 64
#define VERSIONS_MAX 1024
#define EXPECT_MAX 64
#define MAX_BINS TDR_CDC_MAX_BINS
#define BEAT_SAMPLES TDR_MAX_SAMPLES

#define SYMBOL_RATE 25.6e9
#define WAVELENGTH 1550e-9
#define ROLLOFF 0.2
/* What the zero-dispersion table may add (mean square per component, LSB^2) */
#define ZERO_TABLE_MS 0.07
/* Rounding to the output grid, and the largest mean square of one rounding half up */
#define OUTPUT_MS (1.0 / 12.0)
#define STEP_MS 0.25
/* Largest table product sum (17 bits), and the edge blocks that land on it */
#define PRODUCT_MAX 65535
#define EDGE_BLOCKS 4
#define EDGE_SAMPLE (-512)

typedef struct {
  int re;
  int im;
} coef_t;

typedef enum { DATA_ZERO, DATA_GAUSS, DATA_FULL, DATA_TONE, DATA_IMPULSE, DATA_EDGE } data_kind_t;

typedef struct {
  const char *name;
  int (*script)(void);
} cdc_test_t;

/* Read data and status that a directed step expects in a clock */
typedef struct {
  int64_t clock;
  int check_coef;
  coef_t coef;
  int check_stat;
  int swap_pending;
  int swap_done;
} expect_t;

static struct {
  int n;
  int samples;
  int bins;
  int latency;
  int stages;
  const cdc_test_t *test;
  tdr_cdc_t *model;
  tdr_rng_t rng;
  int64_t cycle;
  int64_t clock;
  int reset_left;
  int step;
  int64_t mark;
  int done;

  /* Stimulus of this clock */
  data_kind_t kind;
  double rms;
  double tone[2];
  double amplitude;
  int valid_gaps;
  int impulse_at;
  int edge_half;

  /* Table port operations, one a clock */
  tdr_cdc_req_t ops[OPS_MAX];
  int op_head;
  int op_count;

  /* Our own copy of both tables, and the active one of each clock */
  coef_t active[MAX_BINS];
  coef_t standby[MAX_BINS];
  int pending;
  int version;
  coef_t snapshot[VERSIONS_MAX][MAX_BINS];
  int version_at[HISTORY];
  coef_t want_coef;
  int want_pending;
  int want_done;
  int want_valid;

  /* Input beats by clock */
  double complex in_x[HISTORY][BEAT_SAMPLES];
  double complex in_y[HISTORY][BEAT_SAMPLES];
  int in_valid[HISTORY];
  int in_edge[HISTORY];

  tdr_cdc_out_t expected;
  int have_expected;
  expect_t expect[EXPECT_MAX];
  int expect_count;

  /* Results */
  long checked;
  long mismatched;
  long valid_beats;
  long saturated;
  long swaps;
  long swaps_done;
  long writes;
  long resets;
  long reference_beats;
  double zero_error;
  long zero_values;
  double other_error;
  long other_values;
  long wrong_table;
  long directed;
  long directed_failed;
  int walk_bin;
  int edge_product;
  long edge_beats;
  long edge_saturated;
  unsigned char walk_version[VERSIONS_MAX];
  double energy[VERSIONS_MAX];
  int reported;
} tb;

static const coef_t quarter[4] = {{16384, 0}, {0, -16384}, {-16384, 0}, {0, 16384}};

static void report(const char *what, int index, long expected, long seen)
{
  if (tb.reported < REPORT_LIMIT) {
    printf("unit cdc: cycle %ld clock %ld %s[%d] expected %ld seen %ld\n", (long)tb.cycle, (long)tb.clock, what,
           index, expected, seen);
  }
  tb.reported++;
}

static int chance(int one_in) { return (int)(tdr_rng_next(&tb.rng) % (uint32_t)one_in) == 0; }

/* Tables */
static void table_zero(coef_t *table)
{
  for (int k = 0; k < MAX_BINS; k++) {
    table[k] = quarter[k % 4];
  }
}

static void table_link(coef_t *table, double fraction)
{
  tdr_cdc_coef_t values[TDR_CDC_TABLE_MAX_BINS];
  double reach = tdr_cdc_reach_ps_nm(tb.n, SYMBOL_RATE, WAVELENGTH, ROLLOFF);
  tdr_cdc_table(fraction * reach, SYMBOL_RATE, WAVELENGTH, ROLLOFF, tb.n, values);
  memset(table, 0, MAX_BINS * sizeof(coef_t));
  for (int k = 0; k < tb.bins; k++) {
    table[k].re = values[k].re;
    table[k].im = values[k].im;
  }
}

static void table_random(coef_t *table, double largest)
{
  memset(table, 0, MAX_BINS * sizeof(coef_t));
  for (int k = 0; k < tb.bins; k++) {
    double angle = TDR_TWO_PI * tdr_rng_uniform(&tb.rng);
    double size = largest * sqrt(tdr_rng_uniform(&tb.rng));
    table[k].re = (int)lround(size * cos(angle));
    table[k].im = (int)lround(size * sin(angle));
  }
}

static int table_is_zero(const coef_t *table)
{
  for (int k = 0; k < tb.bins; k++) {
    if (table[k].re != quarter[k % 4].re || table[k].im != quarter[k % 4].im) {
      return 0;
    }
  }
  return 1;
}

/* Table port */
static tdr_cdc_req_t *op_push(void)
{
  if (tb.op_count == OPS_MAX) {
    printf("unit cdc: operation queue full\n");
    tb.mismatched++;
    tb.op_count--;
  }
  tdr_cdc_req_t *op = &tb.ops[(tb.op_head + tb.op_count) % OPS_MAX];
  memset(op, 0, sizeof(*op));
  tb.op_count++;
  return op;
}

static void op_write(int index, coef_t value)
{
  tdr_cdc_req_t *op = op_push();
  op->write = 1;
  op->index = (unsigned)index;
  op->re = value.re;
  op->im = value.im;
}

static void op_swap(void) { op_push()->swap = 1; }

static void op_read(int index, int standby)
{
  tdr_cdc_req_t *op = op_push();
  op->index = (unsigned)index;
  op->read_standby = standby;
}

static void op_table(const coef_t *table)
{
  for (int k = 0; k < tb.bins; k++) {
    op_write(k, table[k]);
  }
}

static int ops_idle(void) { return tb.op_count == 0; }

static void expect_at(int64_t clock, int check_coef, coef_t coef, int check_stat, int pending, int done)
{
  if (tb.expect_count == EXPECT_MAX) {
    return;
  }
  expect_t *e = &tb.expect[tb.expect_count++];
  e->clock = clock;
  e->check_coef = check_coef;
  e->coef = coef;
  e->check_stat = check_stat;
  e->swap_pending = pending;
  e->swap_done = done;
}

/* Clocks from a swap command until the first output beat that uses the new table, and one more */
static int swap_settle(void) { return tb.stages + 6; }

/*
 * Scripts. Each is called once a clock after reset with tb.clock counting
 * from the first clock after it, sets the stimulus and queues table
 * operations, and returns 0 when the test is over.
 */
static int wait_for(int64_t clocks)
{
  if (tb.mark < 0) {
    tb.mark = tb.clock;
  }
  if (tb.clock - tb.mark < clocks) {
    return 0;
  }
  tb.mark = -1;
  tb.step++;
  return 1;
}

/* Impulses on every position of a beat, through the zero-dispersion table, the reach table and its negative half */
static int script_impulse(void)
{
  static coef_t table[MAX_BINS];
  int beats = 4 * tb.samples + 4;
  switch (tb.step) {
    case 0:
    case 3:
    case 6:
      tb.kind = DATA_IMPULSE;
      if (tb.mark < 0) {
        tb.impulse_at = 0;
      }
      wait_for(beats);
      break;
    case 1:
    case 4:
      tb.kind = DATA_ZERO;
      table_link(table, tb.step == 1 ? 1.0 : -0.5);
      op_table(table);
      op_swap();
      tb.step++;
      break;
    case 2:
    case 5:
      if (ops_idle()) {
        wait_for(swap_settle());
      }
      break;
    default:
      return 0;
  }
  return 1;
}

/* Tones on and between bins in both polarizations, through the zero-dispersion and the reach table */
static int script_tone(void)
{
  static coef_t table[MAX_BINS];
  static const double tones[][2] = {{1.0, -3.0}, {5.5, 0.25}, {-7.0, 9.75}, {0.0, -0.5}};
  int beats = 24;
  int count = (int)(sizeof(tones) / sizeof(tones[0]));
  if (tb.step < 2 * count + 2) {
    int pass = tb.step / (count + 2);
    int inner = tb.step % (count + 2);
    if (inner < count) {
      tb.kind = DATA_TONE;
      tb.amplitude = 250.0;
      tb.tone[0] = tones[inner][0] / tb.bins;
      tb.tone[1] = tones[inner][1] / tb.bins * (pass + 1);
      wait_for(beats);
    } else if (inner == count) {
      tb.kind = DATA_ZERO;
      table_link(table, 1.0);
      op_table(table);
      op_swap();
      tb.step++;
    } else if (ops_idle()) {
      wait_for(swap_settle());
    }
    return 1;
  }
  return 0;
}

/* Random traffic with gaps, random tables and swaps at random clocks */
static int script_random(void)
{
  static coef_t table[MAX_BINS];
  int beats = tb.n >= 64 ? 240 : 600;
  tb.kind = DATA_GAUSS;
  tb.rms = 128.0;
  tb.valid_gaps = 1;
  if (ops_idle() && chance(2 * tb.stages)) {
    if (chance(3)) {
      table_link(table, (tdr_rng_uniform(&tb.rng) - 0.5) * 2.0);
      op_table(table);
    } else {
      /* A few bins of the standby table rewritten */
      table_random(table, 16383.0);
      for (int i = 0; i < 8; i++) {
        int k = (int)(tdr_rng_next(&tb.rng) % (uint32_t)tb.bins);
        op_write(k, table[k]);
      }
    }
    op_swap();
  }
  return tb.clock < beats || tb.swaps < 6;
}

/*
 * Every bin of both tables written and read back, indices beyond the table,
 * and a walk in which each bin alone carries a unit coefficient through white
 * traffic.
 */
static int script_table(void)
{
  static coef_t table[MAX_BINS];
  tb.kind = DATA_GAUSS;
  tb.rms = 128.0;
  switch (tb.step) {
    case 0:
      table_random(table, 32767.0);
      op_table(table);
      for (int k = tb.bins; k < 256; k += 1 + (int)(tdr_rng_next(&tb.rng) % 13)) {
        op_write(k, (coef_t){1234, -4321});
      }
      for (int k = 0; k < 256; k++) {
        op_read(k, 1);
      }
      for (int k = 0; k < 256; k++) {
        op_read(k, 0);
      }
      op_swap();
      op_read(0, 0);
      op_read(0, 0);
      for (int k = 0; k < 256; k++) {
        op_read(k, 0);
      }
      for (int k = 0; k < 256; k++) {
        op_read(k, 1);
      }
      tb.step++;
      break;
    case 1:
      if (ops_idle()) {
        wait_for(swap_settle());
      }
      break;
    case 2:
      /* The standby table is now the zero-dispersion table, emptied bin by bin */
      for (int k = 0; k < tb.bins; k++) {
        op_write(k, (coef_t){0, 0});
      }
      tb.walk_bin = 0;
      tb.step++;
      break;
    case 3:
      if (tb.walk_bin == tb.bins) {
        tb.step = 5;
        break;
      }
      /* The standby table holds the walk's table of two swaps ago */
      if (ops_idle()) {
        for (int k = 0; k < tb.bins; k++) {
          if (tb.standby[k].re != 0 || tb.standby[k].im != 0) {
            op_write(k, (coef_t){0, 0});
          }
        }
        op_write(tb.walk_bin, (coef_t){16384, 0});
        op_swap();
        tb.step++;
      }
      break;
    case 4:
      if (ops_idle() && wait_for(swap_settle() + 2)) {
        tb.walk_bin++;
        tb.step = 3;
      }
      break;
    default:
      return 0;
  }
  return 1;
}

/* Swaps in traffic between two tables, some of them while one is pending */
static int script_swap(void)
{
  static coef_t table[MAX_BINS];
  int beats = tb.n >= 64 ? 300 : 800;
  tb.kind = DATA_GAUSS;
  tb.rms = 128.0;
  switch (tb.step) {
    case 0:
      table_link(table, 1.0);
      op_table(table);
      op_swap();
      tb.step++;
      break;
    case 1:
      if (ops_idle()) {
        table_link(table, -0.7);
        op_table(table);
        tb.step++;
      }
      break;
    case 2:
      if (ops_idle() && chance(tb.stages)) {
        op_swap();
        if (chance(3)) {
          op_swap();
        }
      }
      if (tb.clock > beats && tb.swaps >= 12) {
        tb.step++;
      }
      break;
    default:
      return 0;
  }
  return 1;
}

/*
 * Table for the edge blocks: a delay of N samples with a gain of 2.83, and
 * bin 0 turned so that its product sum lands on PRODUCT_MAX. The other bins
 * keep -32767, because turning -32768 by -j would not fit a coefficient.
 */
static void table_edge(coef_t *table)
{
  static const coef_t turns[4] = {{-32767, 32767}, {32767, 32767}, {32767, -32767}, {-32767, -32767}};
  memset(table, 0, MAX_BINS * sizeof(coef_t));
  for (int k = 0; k < tb.bins; k++) {
    table[k] = turns[k % 4];
  }
  table[0] = (coef_t){-32768, 32767};
}

/*
 * Bin 0 of an edge block is the block's sum halved once per twiddle layer.
 * At N = 64 every partial sum on its path is even, so the transform gives it
 * exactly, and its product sum with the edge table follows here without the
 * model.
 */
static int edge_product(const coef_t *table)
{
  int bits = 0;
  while ((1 << bits) < tb.bins) {
    bits++;
  }
  int64_t bin = (int64_t)4 * EDGE_SAMPLE * tb.samples >> ((bits - 1) / 2);
  int64_t sum = bin * table[0].re - bin * table[0].im;
  return (int)((sum + (1 << 14)) >> 15);
}

/*
 * No saturation at full scale through the zero-dispersion table, then
 * tables with a gain near two. Last, where the table product can reach its
 * limit, blocks whose bin 0 lands exactly on it while nothing saturates and
 * the kept output is near zero. The valid half of each block is N samples
 * either side of block position 0, which the delay of N moves out of the
 * kept positions N to 3N - 1.
 */
static int script_saturate(void)
{
  static coef_t table[MAX_BINS];
  switch (tb.step) {
    case 0:
      tb.kind = DATA_FULL;
      wait_for(200);
      break;
    case 1:
      tb.kind = DATA_GAUSS;
      tb.rms = 200.0;
      for (int k = 0; k < tb.bins; k++) {
        table[k].re = quarter[k % 4].re * 2 - (quarter[k % 4].re > 0);
        table[k].im = quarter[k % 4].im * 2 - (quarter[k % 4].im > 0);
      }
      op_table(table);
      op_swap();
      tb.step++;
      break;
    case 2:
    case 4:
      wait_for(200);
      break;
    case 3:
      tb.kind = DATA_TONE;
      tb.amplitude = 720.0;
      tb.tone[0] = 3.0 / tb.bins;
      tb.tone[1] = -5.0 / tb.bins;
      for (int k = 0; k < tb.bins; k++) {
        table[k] = (coef_t){32767, 32767};
      }
      op_table(table);
      op_swap();
      tb.step++;
      break;
    case 5:
      tb.kind = DATA_ZERO;
      table_edge(table);
      tb.edge_product = edge_product(table);
      if (tb.edge_product < PRODUCT_MAX) {
        tb.step = 8;
        break;
      }
      op_table(table);
      op_swap();
      tb.step++;
      break;
    case 6:
      if (ops_idle()) {
        wait_for(swap_settle());
      }
      break;
    case 7: {
      /* Two valid beats and two empty ones per block */
      int64_t since = tb.mark < 0 ? 0 : tb.clock - tb.mark;
      tb.edge_half = (int)(since % 4);
      tb.kind = tb.edge_half < 2 ? DATA_EDGE : DATA_ZERO;
      wait_for(4 * EDGE_BLOCKS);
      break;
    }
    default:
      return 0;
  }
  return 1;
}

/*
 * Reset mid-traffic, once with a swap pending, each followed by an access
 * in the first clock after it, and the stretches without valid beats that
 * fe leaves after a soft restart, with a swap pending across one of them.
 */
static int script_restart(void)
{
  static coef_t table[MAX_BINS];
  tb.rms = 128.0;
  switch (tb.step) {
    case 0:
      tb.kind = DATA_GAUSS;
      table_link(table, 1.0);
      op_table(table);
      op_swap();
      table_random(table, 16383.0);
      op_table(table);
      tb.step++;
      break;
    case 1:
      if (ops_idle()) {
        wait_for(40 + (int)(tdr_rng_next(&tb.rng) % 8));
      }
      break;
    case 2:
      /* Reset while the swap is pending, then a write, read and swap in the first clock */
      op_swap();
      tb.reset_left = 3;
      tb.resets++;
      tb.step++;
      break;
    case 3:
      if (tb.clock == 0) {
        tdr_cdc_req_t *op = op_push();
        op->write = 1;
        op->swap = 1;
        op->index = 5;
        op->re = -7000;
        op->im = 3000;
        expect_at(1, 1, quarter[5 % 4], 1, 1, 0);
        op_read(5, 0);
        op_read(5, 0);
        op_read(5, 1);
        expect_at(2, 1, quarter[5 % 4], 1, 0, 1);
        expect_at(3, 1, (coef_t){-7000, 3000}, 1, 0, 0);
        expect_at(4, 1, quarter[5 % 4], 1, 0, 0);
      }
      tb.kind = DATA_GAUSS;
      if (ops_idle()) {
        wait_for(3 * tb.latency);
      }
      break;
    case 4:
      /* A second reset with nothing pending */
      tb.reset_left = 2;
      tb.resets++;
      tb.step++;
      break;
    case 5:
      if (tb.clock == 0) {
        op_read(2, 1);
        expect_at(1, 1, quarter[2], 0, 0, 0);
        table_link(table, 0.5);
        op_table(table);
        op_swap();
      }
      if (ops_idle()) {
        wait_for(2 * tb.latency);
      }
      break;
    case 6:
    case 8:
      /* fe's output after a soft restart: a stretch without valid beats */
      tb.kind = DATA_ZERO;
      if (tb.step == 6 && tb.mark < 0) {
        op_swap();
      }
      wait_for(tb.step == 6 ? 1 : 5);
      break;
    case 7:
    case 9:
      tb.kind = DATA_GAUSS;
      if (tb.mark < 0) {
        op_read(7, 0);
        op_write(7, (coef_t){111, -222});
        op_swap();
      }
      wait_for(2 * tb.latency);
      break;
    default:
      return 0;
  }
  return 1;
}

/* Accesses that meet a swap, each with its outcome worked out by hand */
static int script_contention(void)
{
  tb.kind = DATA_GAUSS;
  tb.rms = 128.0;
  int64_t t = tb.clock;
  const coef_t v1 = {1000, -2000};
  const coef_t v2 = {-3000, 4000};
  const coef_t v3 = {5000, 6000};
  switch (tb.step) {
    case 0:
      if (t == 0) {
        /* Access in the first clock after reset: a read of the zero-dispersion table */
        op_read(6, 0);
        expect_at(1, 1, quarter[6 % 4], 1, 0, 0);
      }
      if (t < 10) {
        break;
      }
      if (!ops_idle()) {
        break;
      }
      /* a: write in the swap's clock, b: write while pending, c: read while pending */
      op_write(1, v1);
      {
        tdr_cdc_req_t *op = op_push();
        op->swap = 1;
        op->write = 1;
        op->index = 2;
        op->re = v2.re;
        op->im = v2.im;
      }
      {
        tdr_cdc_req_t *op = op_push();
        op->write = 1;
        op->index = 3;
        op->re = v3.re;
        op->im = v3.im;
        op->read_standby = 0;
        /* the read of this clock is of active bin 3 */
      }
      op_read(1, 0);
      op_read(2, 0);
      op_read(3, 1);
      op_read(3, 0);
      op_read(2, 1);
      op_read(1, 1);
      /* Swap command in clock t0 = t + 1 */
      {
        int64_t t0 = t + 1;
        expect_at(t0 + 1, 0, v1, 1, 1, 0);
        expect_at(t0 + 2, 1, quarter[3], 1, 0, 1);
        expect_at(t0 + 3, 1, v1, 1, 0, 0);
        expect_at(t0 + 4, 1, v2, 0, 0, 0);
        expect_at(t0 + 5, 1, v3, 0, 0, 0);
        expect_at(t0 + 6, 1, quarter[3], 0, 0, 0);
        expect_at(t0 + 7, 1, quarter[2], 0, 0, 0);
        expect_at(t0 + 8, 1, quarter[1], 0, 0, 0);
      }
      tb.step++;
      break;
    case 1:
      if (ops_idle()) {
        wait_for(4);
      }
      break;
    case 2:
      /* d: swap while a swap is pending, and reads of both tables during it */
      op_swap();
      {
        tdr_cdc_req_t *op = op_push();
        op->swap = 1;
        op->index = 3;
        op->read_standby = 1;
      }
      op_read(3, 0);
      op_read(1, 0);
      op_read(2, 1);
      expect_at(t + 1, 0, v1, 1, 1, 0);
      expect_at(t + 2, 1, v3, 1, 0, 1);
      expect_at(t + 3, 1, v3, 1, 0, 0);
      expect_at(t + 4, 1, quarter[1], 1, 0, 0);
      expect_at(t + 5, 1, v2, 1, 0, 0);
      tb.step++;
      break;
    case 3:
      if (ops_idle()) {
        wait_for(4);
      }
      break;
    case 4:
      /* Indices beyond the table: writes ignored, reads zero */
      if (tb.bins < 256) {
        op_write(tb.bins, v1);
        op_write(255, v2);
        op_read(tb.bins, 1);
        op_read(255, 1);
        op_read(tb.bins, 0);
        expect_at(t + 3, 1, (coef_t){0, 0}, 0, 0, 0);
        expect_at(t + 4, 1, (coef_t){0, 0}, 0, 0, 0);
        expect_at(t + 5, 1, (coef_t){0, 0}, 0, 0, 0);
      }
      tb.step++;
      break;
    case 5:
      if (ops_idle()) {
        wait_for(2 * tb.latency);
      }
      break;
    default:
      return 0;
  }
  return 1;
}

static const cdc_test_t cdc_tests[] = {
    {"impulse", script_impulse}, {"tone", script_tone},         {"random", script_random},
    {"table", script_table},     {"swap", script_swap},         {"saturate", script_saturate},
    {"restart", script_restart}, {"contention", script_contention},
};

int unit_cdc_init(int sym_per_clk, int seed, const char *test, int latency)
{
  memset(&tb, 0, sizeof(tb));
  for (size_t i = 0; i < sizeof(cdc_tests) / sizeof(cdc_tests[0]); i++) {
    if (strcmp(test, cdc_tests[i].name) == 0) {
      tb.test = &cdc_tests[i];
    }
  }
  if (tb.test == NULL) {
    return 1;
  }
  if (latency != tdr_cdc_latency(sym_per_clk)) {
    printf("unit cdc: package latency %d, the model's %d\n", latency, tdr_cdc_latency(sym_per_clk));
    return 1;
  }
  tb.n = sym_per_clk;
  tb.samples = 2 * sym_per_clk;
  tb.bins = 4 * sym_per_clk;
  tb.latency = latency;
  tb.stages = tdr_cdc_stages(sym_per_clk);
  tb.model = tdr_cdc_new(sym_per_clk);
  tdr_rng_seed(&tb.rng, (uint64_t)seed * 104729u + 17u);
  tb.reset_left = RESET_CYCLES;
  tb.mark = -1;
  printf("unit cdc: test %s, N = %d, seed %d, latency %d\n", test, sym_per_clk, seed, latency);
  return 0;
}

static void tables_reset(void)
{
  table_zero(tb.active);
  table_zero(tb.standby);
  tb.pending = 0;
  tb.version++;
  if (tb.version < VERSIONS_MAX) {
    memcpy(tb.snapshot[tb.version], tb.active, sizeof(tb.active));
  }
}

/* One clock's table access on our copy, the read first */
static void tables_step(const tdr_cdc_req_t *req)
{
  int index = (int)req->index;
  int inside = index < tb.bins;
  const coef_t *read = req->read_standby ? tb.standby : tb.active;
  tb.want_coef = inside ? read[index] : (coef_t){0, 0};

  int exchange = tb.pending;
  if (req->write && inside) {
    coef_t *target = exchange ? tb.active : tb.standby;
    target[index] = (coef_t){req->re, req->im};
  }
  if (exchange) {
    coef_t held[MAX_BINS];
    memcpy(held, tb.active, sizeof(held));
    memcpy(tb.active, tb.standby, sizeof(held));
    memcpy(tb.standby, held, sizeof(held));
    tb.version++;
    if (tb.version < VERSIONS_MAX) {
      memcpy(tb.snapshot[tb.version], tb.active, sizeof(tb.active));
      tb.walk_version[tb.version] = tb.test->script == script_table && tb.step >= 3;
    }
  }
  tb.want_done = exchange;
  tb.pending = !exchange && req->swap;
  tb.want_pending = tb.pending;
  tb.swaps += tb.pending;
  tb.writes += req->write;
}

static double gauss_sample(double rms)
{
  double v = floor(rms * tdr_rng_gauss(&tb.rng) + 0.5);
  return v > 511 ? 511 : (v < -512 ? -512 : v);
}

static double full_sample(void) { return (double)((int)(tdr_rng_next(&tb.rng) % 1024u) - 512); }

static double complex tone_sample(double frequency, int64_t position)
{
  double phase = TDR_TWO_PI * frequency * (double)position;
  return floor(tb.amplitude * cos(phase) + 0.5) + I * floor(tb.amplitude * sin(phase) + 0.5);
}

static double clip(double value) { return value > 511 ? 511 : (value < -512 ? -512 : value); }

int unit_cdc_drive(int *rst_n, int *valid, int *x_re, int *x_im, int *y_re, int *y_im, int *req)
{
  static tdr_cdc_in_t in;
  memset(&in, 0, sizeof(in));

  if (tb.done && tb.clock >= tb.mark + tb.latency + 2) {
    return 0;
  }

  int in_reset = tb.reset_left > 0;
  if (in_reset) {
    tb.reset_left--;
    tb.clock = 0;
    tb.op_count = 0;
    tb.expect_count = 0;
  } else {
    if (!tb.done) {
      tb.valid_gaps = 0;
      if (!tb.test->script() && ops_idle()) {
        tb.done = 1;
        tb.mark = tb.clock;
        tb.kind = DATA_ZERO;
      }
    }
    int in_reset_now = tb.reset_left > 0;
    in.valid = tb.kind != DATA_ZERO && !in_reset_now && !(tb.valid_gaps && chance(20));
    int64_t position = tb.clock * tb.samples;
    for (int j = 0; j < tb.samples && in.valid; j++) {
      double complex x = 0.0;
      double complex y = 0.0;
      switch (tb.kind) {
        case DATA_GAUSS:
          x = gauss_sample(tb.rms) + I * gauss_sample(tb.rms);
          y = gauss_sample(tb.rms) + I * gauss_sample(tb.rms);
          break;
        case DATA_FULL:
          x = full_sample() + I * full_sample();
          y = full_sample() + I * full_sample();
          break;
        case DATA_TONE:
          x = tone_sample(tb.tone[0], position + j);
          y = tone_sample(tb.tone[1], position + j);
          x = clip(creal(x)) + I * clip(cimag(x));
          y = clip(creal(y)) + I * clip(cimag(y));
          break;
        case DATA_EDGE:
          if ((tb.edge_half == 0) == (j < tb.n)) {
            x = EDGE_SAMPLE + I * EDGE_SAMPLE;
            y = x;
          }
          break;
        case DATA_IMPULSE:
          /* One impulse every other beat, walking over the positions of a beat */
          if (tb.impulse_at % 2 == 1 && j == (tb.impulse_at / 2) % tb.samples) {
            x = (j % 2) ? -257.0 * I : 300.0;
            y = -200.0 + 150.0 * I;
          }
          break;
        default:
          break;
      }
      in.data.x[j].re = (tdr_num_t)creal(x);
      in.data.x[j].im = (tdr_num_t)cimag(x);
      in.data.y[j].re = (tdr_num_t)creal(y);
      in.data.y[j].im = (tdr_num_t)cimag(y);
    }
    if (tb.kind == DATA_IMPULSE) {
      tb.impulse_at++;
    }
    if (tb.op_count > 0) {
      in.req = tb.ops[tb.op_head];
      tb.op_head = (tb.op_head + 1) % OPS_MAX;
      tb.op_count--;
    } else {
      /* Idle clocks read a random entry of either table */
      in.req.index = tdr_rng_next(&tb.rng) % 256u;
      in.req.read_standby = (int)(tdr_rng_next(&tb.rng) & 1u);
    }
  }

  *rst_n = !in_reset;
  *valid = in.valid;
  for (int j = 0; j < tb.samples; j++) {
    x_re[j] = (int)in.data.x[j].re;
    x_im[j] = (int)in.data.x[j].im;
    y_re[j] = (int)in.data.y[j].re;
    y_im[j] = (int)in.data.y[j].im;
  }
  req[0] = in.req.write;
  req[1] = in.req.swap;
  req[2] = in.req.read_standby;
  req[3] = (int)in.req.index;
  req[4] = in.req.re;
  req[5] = in.req.im;

  if (in_reset) {
    tdr_cdc_reset(tb.model);
    tables_reset();
    memset(tb.in_valid, 0, sizeof(tb.in_valid));
    memset(tb.in_edge, 0, sizeof(tb.in_edge));
    tb.have_expected = 0;
  } else {
    int slot = (int)(tb.clock % HISTORY);
    tb.in_valid[slot] = in.valid;
    tb.in_edge[slot] = in.valid && tb.kind == DATA_EDGE && tb.edge_half == 1;
    for (int j = 0; j < tb.samples; j++) {
      tb.in_x[slot][j] = in.data.x[j].re + I * in.data.x[j].im;
      tb.in_y[slot][j] = in.data.y[j].re + I * in.data.y[j].im;
    }
    tb.version_at[slot] = tb.version;
    tables_step(&in.req);
    /* An output leaves valid when its beat and the one before entered valid since reset */
    int64_t leaving = tb.clock + 1 - tb.latency;
    tb.want_valid = leaving >= 1 && tb.in_valid[leaving % HISTORY] && tb.in_valid[(leaving - 1) % HISTORY];
    tdr_cdc_step(tb.model, &in, &tb.expected);
    tb.have_expected = 1;
    tb.clock++;
  }
  tb.cycle++;
  return 1;
}

/* The RTL's beat against the reference with the table active F + 3 clocks earlier, and with the tables either side */
static void reference_check(const int *x_re, const int *x_im, const int *y_re, const int *y_im)
{
  int64_t c = tb.clock - tb.latency;
  int64_t table_clock = tb.clock - tb.stages - 3;
  int version = tb.version_at[table_clock % HISTORY];
  if (version >= VERSIONS_MAX || c < 1) {
    return;
  }
  /* The rounding bound holds for tables without gain */
  for (int k = 0; k < tb.bins; k++) {
    double re = tb.snapshot[version][k].re;
    double im = tb.snapshot[version][k].im;
    if (re * re + im * im > 16385.0 * 16385.0) {
      return;
    }
  }
  double complex got_x[BEAT_SAMPLES];
  double complex got_y[BEAT_SAMPLES];
  for (int j = 0; j < tb.samples; j++) {
    got_x[j] = x_re[j] + I * x_im[j];
    got_y[j] = y_re[j] + I * y_im[j];
  }
  double error[3] = {0.0, 0.0, 0.0};
  int have[3] = {0, 0, 0};
  for (int side = 0; side < 3; side++) {
    int v = version + side - 1;
    if (v < 1 || v >= VERSIONS_MAX || v > tb.version) {
      continue;
    }
    if (side != 1 && memcmp(tb.snapshot[v], tb.snapshot[version], sizeof(tb.snapshot[0])) == 0) {
      continue;
    }
    double complex coefficients[MAX_BINS];
    for (int k = 0; k < tb.bins; k++) {
      coefficients[k] = (tb.snapshot[v][k].re + I * tb.snapshot[v][k].im) / 16384.0;
    }
    double complex want_x[BEAT_SAMPLES];
    double complex want_y[BEAT_SAMPLES];
    cdc_ref_block(tb.n, tb.in_x[(c - 1) % HISTORY], tb.in_x[c % HISTORY], coefficients, want_x);
    cdc_ref_block(tb.n, tb.in_y[(c - 1) % HISTORY], tb.in_y[c % HISTORY], coefficients, want_y);
    for (int j = 0; j < tb.samples; j++) {
      double complex ex = got_x[j] - want_x[j];
      double complex ey = got_y[j] - want_y[j];
      error[side] += creal(ex) * creal(ex) + cimag(ex) * cimag(ex) + creal(ey) * creal(ey) + cimag(ey) * cimag(ey);
    }
    have[side] = 1;
  }
  long values = 4L * tb.samples;
  if (table_is_zero(tb.snapshot[version])) {
    tb.zero_error += error[1];
    tb.zero_values += values;
  } else {
    tb.other_error += error[1];
    tb.other_values += values;
  }
  tb.reference_beats++;
  /* A block that took a neighbouring table is nearer to it than to its own */
  for (int side = 0; side < 3; side += 2) {
    if (have[side] && error[side] < error[1]) {
      tb.wrong_table++;
      if (tb.reported < REPORT_LIMIT) {
        printf("unit cdc: clock %ld beat %ld matches table version %d (error %.1f) no better than version %d "
               "(error %.1f)\n",
               (long)tb.clock, (long)c, version + side - 1, error[side], version, error[1]);
      }
      tb.reported++;
    }
  }

  for (int j = 0; j < tb.samples; j++) {
    tb.energy[version] += cabs(got_x[j]) * cabs(got_x[j]) + cabs(got_y[j]) * cabs(got_y[j]);
  }
}

void unit_cdc_check(int valid, const int *x_re, const int *x_im, const int *y_re, const int *y_im, const int *coef,
                    const int *stat)
{
  if (!tb.have_expected) {
    return;
  }
  const tdr_cdc_out_t *e = &tb.expected;
  int bad = 0;

  if (valid != e->valid) {
    report("valid", 0, e->valid, valid);
    bad = 1;
  }
  if (e->valid != tb.want_valid) {
    report("model valid against the valid rule", 0, tb.want_valid, e->valid);
    bad = 1;
  }
  for (int j = 0; j < tb.samples; j++) {
    long want[4] = {(long)e->data.x[j].re, (long)e->data.x[j].im, (long)e->data.y[j].re, (long)e->data.y[j].im};
    long seen[4] = {x_re[j], x_im[j], y_re[j], y_im[j]};
    static const char *names[4] = {"x.re", "x.im", "y.re", "y.im"};
    for (int part = 0; part < 4; part++) {
      if (want[part] != seen[part]) {
        report(names[part], j, want[part], seen[part]);
        bad = 1;
      }
    }
  }
  long want_stat[3] = {e->swap_pending, e->swap_done, e->saturated};
  static const char *stat_names[3] = {"stat.swap_pending", "stat.swap_done", "stat.saturated"};
  for (int i = 0; i < 3; i++) {
    if (stat[i] != want_stat[i]) {
      report(stat_names[i], 0, want_stat[i], stat[i]);
      bad = 1;
    }
  }
  if (coef[0] != e->coef_re || coef[1] != e->coef_im) {
    report("coef.re", 0, e->coef_re, coef[0]);
    report("coef.im", 0, e->coef_im, coef[1]);
    bad = 1;
  }

  /* The model against the table rules and the directed outcomes */
  if (e->coef_re != tb.want_coef.re || e->coef_im != tb.want_coef.im || e->swap_pending != tb.want_pending ||
      e->swap_done != tb.want_done) {
    report("model table read or status against the table rules", 0, tb.want_coef.re, e->coef_re);
    bad = 1;
  }
  for (int i = 0; i < tb.expect_count; i++) {
    const expect_t *x = &tb.expect[i];
    if (x->clock != tb.clock) {
      continue;
    }
    tb.directed++;
    int wrong = (x->check_coef && (coef[0] != x->coef.re || coef[1] != x->coef.im)) ||
                (x->check_stat && (stat[0] != x->swap_pending || stat[1] != x->swap_done));
    if (wrong) {
      tb.directed_failed++;
      printf("unit cdc: clock %ld directed outcome: coef (%d, %d) pending %d done %d, expected coef (%d, %d) "
             "pending %d done %d\n",
             (long)tb.clock, coef[0], coef[1], stat[0], stat[1], x->coef.re, x->coef.im, x->swap_pending,
             x->swap_done);
      bad = 1;
    }
  }

  if (valid) {
    int64_t current = tb.clock - tb.latency;
    if (current >= 1 && tb.in_edge[current % HISTORY]) {
      tb.edge_beats++;
      tb.edge_saturated += e->saturated;
    }
    tb.valid_beats++;
    tb.saturated += stat[2];
    if (!e->saturated) {
      reference_check(x_re, x_im, y_re, y_im);
    }
  }
  tb.swaps_done += stat[1];

  tb.checked++;
  tb.mismatched += bad;
}

int unit_cdc_finish(void)
{
  long matched = tb.checked - tb.mismatched;
  double zero_ms = tb.zero_values ? tb.zero_error / (double)tb.zero_values : 0.0;
  double other_ms = tb.other_values ? tb.other_error / (double)tb.other_values : 0.0;
  int bits = tb.n == 0 ? 0 : 2;
  while (tb.n && (1 << (bits - 2)) < tb.n) bits++;
  int layers = (bits - 1) / 2;
  double after_table = bits % 2 == 0 ? 1.0 / 16.0 : 1.0 / 8.0;
  double other_bound = OUTPUT_MS + STEP_MS * (layers / 16.0 + (layers + 1) * after_table);
  printf("unit cdc: %s: %ld clocks matched, %ld mismatched (%ld valid beats, %ld swaps, %ld swaps done, %ld writes, "
         "%ld saturated, %ld resets)\n",
         tb.test->name, matched, tb.mismatched, tb.valid_beats, tb.swaps, tb.swaps_done, tb.writes, tb.saturated,
         tb.resets);
  printf("unit cdc: reference over %ld beats: zero-dispersion table %.4f LSB^2 (bound %.2f), other tables %.4f "
         "LSB^2 (bound %.4f), %ld beats nearer another table, %ld directed outcomes (%ld wrong)\n",
         tb.reference_beats, zero_ms, ZERO_TABLE_MS, other_ms, other_bound, tb.wrong_table, tb.directed,
         tb.directed_failed);

  int failed = tb.mismatched != 0 || tb.valid_beats == 0 || tb.wrong_table != 0 || tb.directed_failed != 0;
  if (zero_ms > ZERO_TABLE_MS || other_ms > other_bound || tb.op_count != 0) {
    failed = 1;
  }
  if (tb.version >= VERSIONS_MAX) {
    printf("unit cdc: more table versions than the reference keeps\n");
    failed = 1;
  }
  const char *name = tb.test->name;
  if ((!strcmp(name, "impulse") || !strcmp(name, "tone")) && (tb.zero_values == 0 || tb.other_values == 0)) {
    printf("unit cdc: %s compared no beat of one of its tables\n", name);
    failed = 1;
  }
  if ((!strcmp(name, "random") || !strcmp(name, "swap")) && tb.swaps_done < 3) {
    printf("unit cdc: %s made %ld swaps\n", name, tb.swaps_done);
    failed = 1;
  }
  if (!strcmp(name, "swap") && tb.swaps_done != tb.swaps) {
    printf("unit cdc: %ld swaps accepted and %ld done\n", tb.swaps, tb.swaps_done);
    failed = 1;
  }
  if (!strcmp(name, "table")) {
    int walked = 0;
    int reached = 0;
    for (int v = 0; v < VERSIONS_MAX; v++) {
      walked += tb.walk_version[v];
      reached += tb.walk_version[v] && tb.energy[v] > 0.0;
    }
    printf("unit cdc: the bin walk swapped in %d single-bin tables, %d of them carried the traffic\n", walked,
           reached);
    if (walked != tb.bins || reached != tb.bins) {
      failed = 1;
    }
  }
  if (!strcmp(name, "saturate") && tb.saturated == 0) {
    printf("unit cdc: nothing saturated\n");
    failed = 1;
  }
  if (!strcmp(name, "saturate")) {
    printf("unit cdc: table product of the edge blocks %d (limit %d), %ld edge blocks, %ld of them saturated\n",
           tb.edge_product, PRODUCT_MAX, tb.edge_beats, tb.edge_saturated);
    int reached = tb.edge_product == PRODUCT_MAX;
    if (tb.edge_product > PRODUCT_MAX || (tb.n == TDR_MAX_SYM_PER_CLK && !reached) ||
        (reached && (tb.edge_beats != EDGE_BLOCKS || tb.edge_saturated != 0))) {
      failed = 1;
    }
  }
  if ((!strcmp(name, "restart") && tb.resets != 2) || (!strcmp(name, "contention") && tb.directed < 10)) {
    printf("unit cdc: %s reached %ld resets and %ld directed outcomes\n", name, tb.resets, tb.directed);
    failed = 1;
  }
  tdr_cdc_free(tb.model);
  return failed;
}
