/* Slip accounting of the fe, cdc and tr models in closed loop over the testbench channel */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tdr_channel.h"
#include "tdr_model.h"

#define BASE_CYCLE 700

typedef struct {
  int n;
  double esn0_db;
  double target_ppm;
  /* ppm per symbol towards the target, or negative for a +/-50 ppm triangle */
  double ramp_ppm;
  long cycles;
  int seed;
} track_case_t;

static const track_case_t cases[] = {
    {64, 18.0, 2300.0, 0.05, 3000, 1},    {64, 12.0, 2300.0, 0.05, 3000, 1},
    {64, 9.3, 2300.0, 0.05, 3000, 1},     {64, 18.0, 4500.0, 0.01, 12000, 1},
    {64, 12.0, 4500.0, 0.01, 12000, 1},   {64, 9.3, 4500.0, 0.01, 12000, 1},
    {64, 18.0, 2300.0, 0.0015, 40000, 1}, {64, 9.3, 0.0, -1e-4, 16000, 1},
    {64, 9.3, 0.0, -1e-4, 16000, 2},      {64, 9.3, 0.0, -1e-4, 16000, 3},
    {8, 18.0, 2300.0, 0.05, 20000, 1},    {8, 18.0, 4500.0, 0.05, 40000, 1},
    {8, 9.3, 0.0, -1e-4, 125000, 1},
    /* The ramps of the top-level track tests at N = 4, 8 and 16 */
    {4, 18.0, 1500.0, 12.8, 12000, 1},    {8, 18.0, 1500.0, 3.2, 6000, 1},
    {16, 18.0, 1500.0, 0.8, 4000, 1},     {4, 18.0, 4500.0, 0.05, 40000, 1},
    {16, 18.0, 4500.0, 0.05, 12000, 1},   {4, 9.3, 0.0, -1e-4, 250000, 1},
    {16, 9.3, 0.0, -1e-4, 62500, 1},
};

/* Symbols sent up to time t, with the fraction of the one in progress */
static double sent_at(const chan_line_t *line, double t)
{
  uint64_t k = line->slots;
  while (k > 1 && line->ring[(k - 1) % CHAN_LINE_RING].time > t) {
    k--;
  }
  double t0 = line->ring[(k - 1) % CHAN_LINE_RING].time;
  double t1 = line->ring[k % CHAN_LINE_RING].time;
  return (double)(k - 1) + (t - t0) / (t1 - t0);
}

static void run_case(const track_case_t *c)
{
  chan_tx_t tx;
  chan_line_t line;
  chan_tx_init(&tx, (uint64_t)c->seed, CHAN_PM_QPSK, 4096, 0);
  chan_line_init(&line, &tx, (uint64_t)c->seed + 100);
  line.esn0_db = c->esn0_db;
  line.start_phase = 0.37;
  chan_line_random_jones(&line);
  if (c->ramp_ppm < 0.0) {
    line.rate_ppm = -50.0;
    line.rate_ramp_ppm = -c->ramp_ppm;
  }
  chan_line_update(&line);

  tdr_fe_t *fe = tdr_fe_new(c->n);
  tdr_cdc_t *cdc = tdr_cdc_new(c->n);
  tdr_tr_t *tr = tdr_tr_new(c->n);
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
  /* ADC beat to tr's output, and acquisition on tr's first valid beat as ctl starts it */
  long flight = tdr_fe_latency(c->n) + tdr_cdc_latency(c->n) + tdr_tr_latency(c->n);
  int acquired = 0;

  int8_t adc[4][CHAN_MAX_SAMPLES];
  double start[64];
  long sent_out = 0, drops = 0, inserts = 0, lost = 0, first_lost = -1;
  double base = 0.0, low = 0.0, high = 0.0;
  long ramp_start = 20000 / c->n + 400;

  for (long cycle = 0; cycle < c->cycles; cycle++) {
    if (c->ramp_ppm > 0.0 && cycle == ramp_start) {
      line.rate_target_ppm = c->target_ppm;
      line.rate_slew_ppm = c->ramp_ppm;
    }
    start[cycle % 64] = line.sample_time;
    chan_line_beat(&line, c->n, tr_out.synth_word, 0, adc);
    for (int lane = 0; lane < 4; lane++) {
      memcpy(fe_in.adc[lane], adc[lane], (size_t)(2 * c->n));
    }
    /* Each unit takes what its neighbour shows in this clock */
    tr_in.valid = cdc_out.valid;
    tr_in.data = cdc_out.data;
    tr_in.acquire = !acquired && tr_out.valid;
    acquired |= tr_in.acquire;
    cdc_in.valid = fe_out.valid;
    cdc_in.data = fe_out.data;
    tdr_fe_step(fe, &fe_in, &fe_out);
    tdr_cdc_step(cdc, &cdc_in, &cdc_out);
    tdr_tr_step(tr, &tr_in, &tr_out);

    if (tr_out.valid) {
      sent_out += c->n;
    }
    if (tr_out.slip.valid) {
      if (tr_out.slip.drop) {
        drops++;
      } else {
        inserts++;
      }
    }
    if (tr_out.track_lost) {
      lost++;
      if (first_lost < 0) {
        first_lost = cycle;
      }
    }

    /* Symbols sent into the beat now leaving tr, less those accounted for */
    double now = line.sample_time;
    double then = cycle >= flight ? start[(cycle - flight) % 64] : 0.0;
    double in_flight = (now - then) * (1.0 + 1e-6 * line.rate_ppm);
    double distance = sent_at(&line, now) - in_flight - (double)(sent_out + drops - inserts);
    if (cycle == BASE_CYCLE) {
      base = distance;
    } else if (cycle > BASE_CYCLE) {
      low = fmin(low, distance - base);
      high = fmax(high, distance - base);
    }
  }

  printf("case N=%d %.1f dB target %.0f ppm ramp %g: drops %ld inserts %ld, track_lost %ld cycles "
         "(first at %ld), distance %.2f to %.2f, %s\n",
         c->n, c->esn0_db, c->target_ppm, c->ramp_ppm, drops, inserts, lost, first_lost, low, high,
         (low >= -1.5 && high <= 1.5) ? "counted" : "missed");
  tdr_fe_free(fe);
  tdr_cdc_free(cdc);
  tdr_tr_free(tr);
  chan_tx_free(&tx);
}

/*
 * Pull-in from many acquisitions: each starts from reset on a fresh link with
 * the symbol-rate offset drawn in +/-50 ppm, a random sampling phase and a
 * carrier offset within +/-2 GHz (0.078 Rs), and runs past the end of the
 * pull-in (12,000 to 14,000 symbols at N = 64) and of the acquisition boost
 * (32,768 symbols). tr's lock flag can rise before the preset lands, so every
 * slip of the run is counted.
 */
#define PULLIN_SYMBOLS 40960

typedef struct {
  long drops;
  long inserts;
  long first_slip;
} pullin_result_t;

static pullin_result_t run_acquisition(int n, double esn0_db, uint64_t seed, double rate_ppm,
                                       double start_phase, double carrier_offset)
{
  chan_tx_t tx;
  chan_line_t line;
  chan_tx_init(&tx, seed, CHAN_PM_QPSK, 4096, 0);
  chan_line_init(&line, &tx, seed + 100);
  line.esn0_db = esn0_db;
  line.start_phase = start_phase;
  line.rate_ppm = rate_ppm;
  line.carrier_offset = carrier_offset;
  line.linewidth = 1e-5;
  chan_line_random_jones(&line);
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

  pullin_result_t result = {0, 0, -1};
  int8_t adc[4][CHAN_MAX_SAMPLES];
  int acquired = 0;
  long symbols = 0;
  while (symbols < PULLIN_SYMBOLS) {
    chan_line_beat(&line, n, tr_out.synth_word, 0, adc);
    for (int lane = 0; lane < 4; lane++) {
      memcpy(fe_in.adc[lane], adc[lane], (size_t)(2 * n));
    }
    tr_in.valid = cdc_out.valid;
    tr_in.data = cdc_out.data;
    tr_in.acquire = !acquired && tr_out.valid;
    acquired |= tr_in.acquire;
    cdc_in.valid = fe_out.valid;
    cdc_in.data = fe_out.data;
    tdr_fe_step(fe, &fe_in, &fe_out);
    tdr_cdc_step(cdc, &cdc_in, &cdc_out);
    tdr_tr_step(tr, &tr_in, &tr_out);
    if (!tr_out.valid) {
      continue;
    }

    if (tr_out.slip.valid) {
      if (tr_out.slip.drop) {
        result.drops++;
      } else {
        result.inserts++;
      }
      if (result.first_slip < 0) {
        result.first_slip = symbols + tr_out.slip.lane;
      }
    }
    symbols += n;
  }

  tdr_fe_free(fe);
  tdr_cdc_free(cdc);
  tdr_tr_free(tr);
  chan_tx_free(&tx);
  return result;
}

static int run_pullin(int n, double esn0_db, int count, uint64_t seed)
{
  chan_rng_t rng;
  chan_rng_seed(&rng, seed);
  long slipped = 0, slips = 0;
  for (int i = 0; i < count; i++) {
    double rate = 100.0 * chan_rng_uniform(&rng) - 50.0;
    double phase = chan_rng_uniform(&rng);
    double carrier = 0.156 * chan_rng_uniform(&rng) - 0.078;
    pullin_result_t r =
        run_acquisition(n, esn0_db, seed * 1000 + (uint64_t)i, rate, phase, carrier);
    long total = r.drops + r.inserts;
    slips += total;
    slipped += total > 0;
    if (total > 0) {
      printf("pullin acquisition %d: %+.1f ppm, phase %.3f, offset %+.4f Rs: %ld drops, "
             "%ld inserts, the first at symbol %ld\n",
             i, rate, phase, carrier, r.drops, r.inserts, r.first_slip);
    }
  }
  printf("%s pullin N=%d %.1f dB seed %llu: %d acquisitions of %d symbols, %ld with a slip, "
         "%ld slips\n",
         slips == 0 ? "pass" : "FAIL", n, esn0_db, (unsigned long long)seed, count,
         PULLIN_SYMBOLS, slipped, slips);
  return slips == 0 ? 0 : 1;
}

int main(int argc, char **argv)
{
  if (argc > 1 && !strcmp(argv[1], "pullin")) {
    int count = argc > 2 ? atoi(argv[2]) : 160;
    uint64_t seed = argc > 3 ? strtoull(argv[3], NULL, 10) : 1;
    int n = argc > 4 ? atoi(argv[4]) : 64;
    return run_pullin(n, 9.3, count, seed);
  }
  int only = argc > 1 ? atoi(argv[1]) : -1;
  for (size_t i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    if (only < 0 || (size_t)only == i) {
      run_case(&cases[i]);
      fflush(stdout);
    }
  }
  return 0;
}
