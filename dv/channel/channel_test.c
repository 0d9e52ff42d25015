/* Self-test of the link models against an ideal receiver */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tdr_channel.h"

#define N 8
#define FRAME_LEN 512

static int passed;
static int failed;

static void check(int ok, const char *name, const char *detail) {
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: %s\n", name, detail);
  }
}

typedef struct {
  chan_tx_t tx;
  chan_line_t line;
  chan_framer_t framer;
  chan_rx_ref_t rx;
  double complex x_hold[N + CHAN_MAX_POL_DELAY];
  double complex y_hold[N + CHAN_MAX_POL_DELAY];
  uint64_t cycle;
  uint64_t line_symbols;
  int format;
  uint32_t synth_word;
  int lo_word;
  unsigned tuser;
} bench_t;

static bench_t *bench_new(uint64_t seed, int pol_delay) {
  bench_t *bench = calloc(1, sizeof(*bench));
  if (!bench) exit(2);
  if (chan_tx_init(&bench->tx, seed, CHAN_PM_QPSK, FRAME_LEN, pol_delay) != 0) exit(2);
  chan_line_init(&bench->line, &bench->tx, seed);
  bench->line.noise_enable = 0;
  chan_line_update(&bench->line);
  chan_framer_init(&bench->framer, N, 20, &bench->tx);
  bench->synth_word = bench->line.synth_center;
  bench->tuser = CHAN_USER_SEARCH | (CHAN_PM_QPSK << CHAN_USER_FORMAT_SHIFT);
  return bench;
}

static void bench_free(bench_t *bench) {
  chan_tx_free(&bench->tx);
  free(bench);
}

/*
 * The ideal receiver takes the symbol-centred samples at a fixed rate and
 * undoes the y delay itself, so it only works on links without timing drift.
 */
static void bench_run(bench_t *bench, int beats, int pol_delay) {
  double complex *x_hold = bench->x_hold;
  double complex *y_hold = bench->y_hold;
  size_t hold = N + CHAN_MAX_POL_DELAY;
  int8_t adc[4][CHAN_MAX_SAMPLES];
  uint16_t tdata[N];
  uint16_t frame;
  int lane;

  for (int beat = 0; beat < beats; beat++) {
    chan_line_beat(&bench->line, N, bench->synth_word, bench->lo_word, adc);
    for (int k = 0; k < N; k++) {
      double complex x = (adc[0][2 * k] + I * adc[1][2 * k]) / bench->line.adc_gain;
      double complex y = (adc[2][2 * k] + I * adc[3][2 * k]) / bench->line.adc_gain;
      memmove(&x_hold[0], &x_hold[1], (hold - 1) * sizeof(x_hold[0]));
      memmove(&y_hold[0], &y_hold[1], (hold - 1) * sizeof(y_hold[0]));
      x_hold[hold - 1] = x;
      y_hold[hold - 1] = y;
      double complex x_aligned = x_hold[hold - 1 - pol_delay];

      /* The ideal receiver reads the format from the transmitter */
      uint64_t slot = bench->line_symbols++;
      uint8_t sent = 0;
      int format = bench->format;
      if (slot >= (uint64_t)pol_delay) chan_tx_bits(&bench->tx, slot - (uint64_t)pol_delay, &sent, &format);
      tdata[k] = chan_rx_ref_decide(&bench->rx, format, x_aligned, y);
      if (format != bench->format) {
        tdata[k] |= CHAN_SYM_COMMIT;
        bench->format = format;
      }
    }
    bench->tuser = (bench->tuser & 7u) | ((unsigned)bench->format << CHAN_USER_FORMAT_SHIFT);
    chan_framer_beat(&bench->framer, bench->cycle, 1, tdata, bench->tuser);
    while (chan_framer_report(&bench->framer, bench->cycle, &frame, &lane)) {
    }
    bench->cycle++;
  }
}

/* Points of the specification's examples, in units of the symbol scale */
static int near_point(double complex value, double re, double im) {
  double scale = 256.0 * sqrt(2.0);
  return cabs(value * scale - (re + I * im)) < 0.01;
}

static void test_examples(void) {
  static const struct {
    int format;
    unsigned byte;
    double x_re, x_im, y_re, y_im;
  } rows[] = {
      {CHAN_PM_QPSK, 0x6, 256, -256, -256, 256},
      {CHAN_PM_QPSK, 0xf, -256, 256, 256, -256},
      {CHAN_PM_QPSK, 0x0, -256, 256, 256, -256},
      {CHAN_PM_QPSK, 0x9, -256, -256, -256, -256},
      {CHAN_PM_16QAM, 0x00, 1, 1, 1, 1},
      {CHAN_PM_16QAM, 0x2d, -3, 3, 1, -1},
      {CHAN_PM_16QAM, 0xe4, -1, 3, -3, -3},
      {CHAN_PM_16QAM, 0x1b, 3, -1, 1, -1},
      {CHAN_SP_128QAM, 0x00, 1, 1, 1, 1},
      {CHAN_SP_128QAM, 0x2d, -3, 3, 1, -1},
      {CHAN_SP_128QAM, 0x64, -1, 3, -3, -3},
      {CHAN_SP_128QAM, 0x1b, 3, -1, 3, -1},
      {CHAN_PS_QPSK, 0x4, 256, 256, -256, -256},
      {CHAN_PS_QPSK, 0x3, -256, -256, 256, 256},
      {CHAN_PS_QPSK, 0x5, 256, -256, 256, -256},
      {CHAN_PS_QPSK, 0x0, 256, -256, 256, -256},
  };
  double b = 256.0 / sqrt(5.0);
  int count = (int)(sizeof(rows) / sizeof(rows[0]));
  char detail[160];
  chan_tx_t tx;
  chan_rx_ref_t rx;
  memset(&tx, 0, sizeof(tx));
  for (int i = 0; i < count; i++) {
    if (i == 0 || rows[i].format != rows[i - 1].format) {
      memset(&tx.quadrant, 0, sizeof(tx.quadrant));
      memset(&rx, 0, sizeof(rx));
    }
    double unit = (rows[i].format == CHAN_PM_16QAM || rows[i].format == CHAN_SP_128QAM) ? b : 1.0;
    double complex x;
    double complex y;
    chan_tx_map(&tx, rows[i].format, rows[i].byte, &x, &y);
    uint8_t back = chan_rx_ref_decide(&rx, rows[i].format, x, y);
    snprintf(detail, sizeof(detail), "format %d byte 0x%02x: x (%.1f, %.1f) y (%.1f, %.1f), decoded 0x%02x",
             rows[i].format, rows[i].byte, creal(x) * 362.0387, cimag(x) * 362.0387, creal(y) * 362.0387,
             cimag(y) * 362.0387, back);
    check(near_point(x, rows[i].x_re * unit, rows[i].x_im * unit) &&
              near_point(y, rows[i].y_re * unit, rows[i].y_im * unit) && back == rows[i].byte,
          "spec_example", detail);
  }

  /* PM-2-PPM-QPSK pairs */
  static const struct {
    unsigned byte;
    double x[2][2], y[2][2];
  } pairs[] = {
      {0x24, {{0, 0}, {362.0387, 362.0387}}, {{0, 0}, {362.0387, 362.0387}}},
      {0x0b, {{-362.0387, -362.0387}, {0, 0}}, {{-362.0387, 362.0387}, {0, 0}}},
  };
  memset(&tx.quadrant, 0, sizeof(tx.quadrant));
  memset(&rx, 0, sizeof(rx));
  for (int i = 0; i < 2; i++) {
    double complex slot_x[2];
    double complex slot_y[2];
    chan_tx_map_pair(&tx, pairs[i].byte, slot_x, slot_y);
    int ok = 1;
    for (int s = 0; s < 2; s++) {
      ok &= near_point(slot_x[s], pairs[i].x[s][0], pairs[i].x[s][1]);
      ok &= near_point(slot_y[s], pairs[i].y[s][0], pairs[i].y[s][1]);
    }
    uint8_t first = chan_rx_ref_decide(&rx, CHAN_PPM_QPSK, slot_x[0], slot_y[0]);
    uint8_t second = chan_rx_ref_decide(&rx, CHAN_PPM_QPSK, slot_x[1], slot_y[1]);
    snprintf(detail, sizeof(detail), "pair 0x%02x decoded 0x%02x then 0x%02x", pairs[i].byte, first, second);
    check(ok && first == 0 && second == pairs[i].byte, "spec_example_ppm", detail);
  }
}

/* Every ordered pair of formats once, as a circuit through all five */
static void test_format_switches(void) {
  static const int order[] = {0, 1, 0, 2, 0, 3, 0, 4, 1, 2, 1, 3, 1, 4, 2, 3, 2, 4, 3, 4, 0};
  int steps = (int)(sizeof(order) / sizeof(order[0]));
  char detail[200];
  for (int delay = 0; delay <= 9; delay += 9) {
    bench_t *bench = bench_new(21 + delay, delay);
    bench_run(bench, 200, delay);
    for (int i = 1; i < steps; i++) {
      uint16_t frame = (uint16_t)(bench->tx.frame_number + 1);
      chan_tx_arm(&bench->tx, frame, order[i], FRAME_LEN);
      bench_run(bench, 2 * FRAME_LEN / N + 4, delay);
    }
    bench_run(bench, 200, delay);
    snprintf(detail, sizeof(detail),
             "D=%d frames %llu, %llu bit errors in %llu, %llu format mismatches, %llu untagged", delay,
             (unsigned long long)bench->framer.frames_found, (unsigned long long)bench->framer.bit_errors,
             (unsigned long long)bench->framer.bits, (unsigned long long)bench->framer.format_mismatches,
             (unsigned long long)bench->framer.frames_untagged);
    check(bench->framer.bit_errors == 0 && bench->framer.format_mismatches == 0 &&
              bench->framer.frames_found >= (uint64_t)(2 * steps),
          "format_switches", detail);
    bench_free(bench);
  }
}

static void test_loopback(void) {
  char detail[160];
  for (int delay = 0; delay <= 16; delay += 16) {
    bench_t *bench = bench_new(11 + delay, delay);
    bench_run(bench, 4000, delay);
    uint64_t expected = (uint64_t)(4000 * N) / FRAME_LEN;
    snprintf(detail, sizeof(detail), "D=%d frames %llu of about %llu, %llu bit errors in %llu", delay,
             (unsigned long long)bench->framer.frames_found, (unsigned long long)expected,
             (unsigned long long)bench->framer.bit_errors, (unsigned long long)bench->framer.bits);
    check(bench->framer.frames_found + 2 >= expected, "loopback_frames", detail);
    check(bench->framer.bit_errors == 0 && bench->framer.bits > 100000, "loopback_bits", detail);
    check(bench->framer.reports == bench->framer.frames_found - bench->framer.queue_count &&
              bench->framer.reports_late == 0,
          "loopback_reports", detail);
    bench_free(bench);
  }
}

static double q_function(double x) { return 0.5 * erfc(x / sqrt(2.0)); }

static void test_awgn(void) {
  char detail[160];
  bench_t *bench = bench_new(5, 0);
  bench->line.noise_enable = 1;
  bench->line.esn0_db = 10.0;
  chan_line_update(&bench->line);
  bench_run(bench, 40000, 0);
  /* The ideal receiver takes one sample per symbol, so it sees half of Es/N0 */
  double p = q_function(sqrt(0.5 * pow(10.0, 1.0)));
  double expected = 2.0 * p * (1.0 - p);
  double ber = (double)bench->framer.bit_errors / (double)bench->framer.bits;
  snprintf(detail, sizeof(detail), "BER %.3e, expected %.3e over %llu bits", ber, expected,
           (unsigned long long)bench->framer.bits);
  check(fabs(ber / expected - 1.0) < 0.1, "awgn_ber", detail);
  bench_free(bench);
}

static void test_search_flag(void) {
  char detail[160];
  bench_t *bench = bench_new(7, 0);
  bench->tuser &= ~CHAN_USER_SEARCH;
  bench_run(bench, 2000, 0);
  snprintf(detail, sizeof(detail), "%llu frames found, %llu beats ignored",
           (unsigned long long)bench->framer.frames_found, (unsigned long long)bench->framer.beats_ignored);
  check(bench->framer.frames_found == 0 && bench->framer.beats_ignored == 2000, "search_flag_off", detail);
  bench->tuser |= CHAN_USER_SEARCH;
  bench_run(bench, 2000, 0);
  snprintf(detail, sizeof(detail), "%llu frames found after the flag rose",
           (unsigned long long)bench->framer.frames_found);
  check(bench->framer.frames_found >= 28, "search_flag_on", detail);
  bench_free(bench);
}

static void test_synth_and_lo(void) {
  char detail[160];
  bench_t *bench = bench_new(9, 0);
  bench->line.rate_ppm = 50.0;
  bench->line.carrier_offset = 3277.0 / 65536.0;
  chan_line_update(&bench->line);
  bench->synth_word = bench->line.synth_center + (uint32_t)lround(50e-6 / bench->line.synth_step);
  bench->lo_word = 3277;
  bench_run(bench, 40000, 0);
  snprintf(detail, sizeof(detail), "%llu bit errors in %llu bits, %llu frames",
           (unsigned long long)bench->framer.bit_errors, (unsigned long long)bench->framer.bits,
           (unsigned long long)bench->framer.frames_found);
  check(bench->framer.bit_errors == 0 && bench->framer.frames_found > 600, "synth_lo_tracking", detail);
  bench_free(bench);

  /* Without the synthesizer the same drift walks off the symbol centre */
  bench = bench_new(9, 0);
  bench->line.rate_ppm = 50.0;
  chan_line_update(&bench->line);
  bench_run(bench, 40000, 0);
  double drift = bench->line.next_slot_time - (double)bench->line.slots;
  snprintf(detail, sizeof(detail), "slot clock drift %.3f symbols", drift);
  check(drift < -10.0, "synth_drift", detail);
  bench_free(bench);
}

static void test_rotation_and_slip(void) {
  char detail[160];
  bench_t *bench = bench_new(13, 0);
  bench_run(bench, 1000, 0);
  bench->line.rotate_quarters_y = 1;
  bench_run(bench, 1000, 0);
  snprintf(detail, sizeof(detail), "%llu symbol errors at a pi/2 step in y",
           (unsigned long long)bench->framer.symbol_errors);
  check(bench->framer.symbol_errors >= 1 && bench->framer.symbol_errors <= 2, "rotation_y", detail);
  bench_free(bench);

  bench = bench_new(17, 0);
  bench_run(bench, 1000, 0);
  uint64_t before = bench->framer.pushed;
  chan_line_slip(&bench->line, 1, 200);
  bench_run(bench, 1000, 0);
  int frame = bench->framer.last_frame;
  uint64_t start = bench->tx.frame_start[frame];
  uint64_t seen = (uint64_t)bench->framer.last_frame_cycle * N + (uint64_t)bench->framer.last_frame_lane;
  snprintf(detail, sizeof(detail), "frame %d sent at %llu, received at %llu (%llu before the slip)", frame,
           (unsigned long long)start, (unsigned long long)seen, (unsigned long long)before);
  check(seen + 1 == start, "slip_drop_shift", detail);
  bench_free(bench);
}

/*
 * Drops around frame headers, fed straight to the framer as ideal decisions.
 * Frames take turns: an intact header, a drop inside the header, a drop of
 * the frame's first symbol, and a drop just before the frame. The two middle
 * kinds shift the header bits after the drop by one symbol, and the framer
 * must refuse every such header. The others must be found with their own
 * numbers and where they left, the last one on the symbol after the drop.
 */
enum { HEADER_INTACT, HEADER_DROP_INSIDE, HEADER_DROP_FIRST, HEADER_DROP_BEFORE, HEADER_KINDS };

#define HEADER_FRAME_LEN 256u
#define HEADER_FRAMES 640

static int header_kind(uint64_t frame) { return (int)(frame % HEADER_KINDS); }

/* Whether the symbol of a transmitted index is dropped; span is the header length in slots */
static int header_dropped(uint64_t index, int span) {
  uint64_t frame = index / HEADER_FRAME_LEN;
  uint64_t position = index % HEADER_FRAME_LEN;
  if (header_kind(frame) == HEADER_DROP_INSIDE) return position == 1u + (frame / HEADER_KINDS) % (uint64_t)(span - 1);
  if (header_kind(frame) == HEADER_DROP_FIRST && position == 0) return 1;
  return header_kind(frame + 1) == HEADER_DROP_BEFORE && position == HEADER_FRAME_LEN - 1;
}

static void test_dropped_header(void) {
  static uint64_t left_at[HEADER_FRAMES];
  char detail[240];
  for (int format = 0; format < CHAN_FORMATS; format++) {
    chan_tx_t tx;
    chan_framer_t framer;
    const int report_delay = 4;
    if (chan_tx_init(&tx, 31u + (unsigned)format, format, HEADER_FRAME_LEN, 0) != 0) exit(2);
    chan_framer_init(&framer, N, report_delay, &tx);

    /* Slots of the header, a PM-2-PPM-QPSK pair counted as two */
    int bits = chan_bits_per_symbol(format);
    int span = (CHAN_HEADER_BITS + bits - 1) / bits;
    if (format == CHAN_PPM_QPSK) span = 2 * ((CHAN_HEADER_BITS + 2 * bits - 1) / (2 * bits));

    int found[HEADER_KINDS] = {0};
    int misplaced = 0;
    int expected = 0;
    for (uint64_t frame = 0; frame + 2 < HEADER_FRAMES; frame++)
      expected += header_kind(frame) == HEADER_INTACT || header_kind(frame) == HEADER_DROP_BEFORE;
    uint64_t total = (uint64_t)HEADER_FRAMES * HEADER_FRAME_LEN;
    uint64_t index = 0;
    uint16_t number;
    int lane;
    double complex x;
    double complex y;

    for (uint64_t cycle = 0; index + 2 * N < total; cycle++) {
      uint16_t tdata[N];
      unsigned tuser = CHAN_USER_SEARCH | ((unsigned)format << CHAN_USER_FORMAT_SHIFT);
      for (int k = 0; k < N; k++) {
        while (tx.index <= index + 1) chan_tx_next(&tx, &x, &y);
        int dropped = header_dropped(index, span);
        if (dropped) index++;
        uint8_t sent = 0;
        int sent_format = 0;
        chan_tx_bits(&tx, index, &sent, &sent_format);
        tdata[k] = sent;
        if (dropped) {
          tdata[k] |= CHAN_SYM_SLIP;
          tuser |= CHAN_USER_OVERRUN;
        }

        /* ctl marks a start on a dropped symbol on the one that followed */
        uint64_t frame = index / HEADER_FRAME_LEN;
        uint64_t position = index % HEADER_FRAME_LEN;
        if (position == 0 || (dropped && position == 1 && header_kind(frame) == HEADER_DROP_FIRST)) {
          tdata[k] |= CHAN_SYM_FRAME;
          left_at[frame] = cycle * N + (uint64_t)k;
        }
        index++;
      }
      chan_framer_beat(&framer, cycle, 1, tdata, tuser);
      while (chan_framer_report(&framer, cycle, &number, &lane)) {
        if (number >= HEADER_FRAMES) {
          misplaced++;
          continue;
        }
        found[header_kind(number)]++;
        if ((cycle - (uint64_t)report_delay) * N + (uint64_t)lane != left_at[number]) misplaced++;
      }
    }

    snprintf(detail, sizeof(detail),
             "format %d: found %d intact, %d with a drop inside, %d without the first symbol and %d after a "
             "drop, %d expected, %d misplaced or wrong numbers, %llu bit errors, %llu untagged",
             format, found[HEADER_INTACT], found[HEADER_DROP_INSIDE], found[HEADER_DROP_FIRST],
             found[HEADER_DROP_BEFORE], expected, misplaced, (unsigned long long)framer.bit_errors,
             (unsigned long long)framer.frames_untagged);
    check(found[HEADER_DROP_INSIDE] == 0 && found[HEADER_DROP_FIRST] == 0 && misplaced == 0,
          "dropped_header_refused", detail);
    check(found[HEADER_INTACT] + found[HEADER_DROP_BEFORE] >= expected && found[HEADER_DROP_BEFORE] > 0,
          "dropped_header_others_found", detail);
    check(framer.bit_errors == 0 && framer.frames_untagged == 0 && framer.bits > 0, "dropped_header_bits", detail);
    chan_tx_free(&tx);
  }
}

/* Mean power per real component in ADC LSB^2 over some beats */
static double adc_power(bench_t *bench, int beats) {
  int8_t adc[4][CHAN_MAX_SAMPLES];
  double sum = 0.0;
  for (int beat = 0; beat < beats; beat++) {
    chan_line_beat(&bench->line, N, bench->synth_word, bench->lo_word, adc);
    for (int lane = 0; lane < 4; lane++)
      for (int k = 0; k < 2 * N; k++) sum += (double)adc[lane][k] * adc[lane][k];
  }
  return sum / (beats * 4.0 * 2 * N);
}

static void test_los(void) {
  char detail[160];
  bench_t *bench = bench_new(19, 0);
  bench->line.noise_enable = 1;
  bench->line.esn0_db = 10.0;
  chan_line_update(&bench->line);
  double live = adc_power(bench, 500);
  bench->line.los = 1;
  double lost = adc_power(bench, 500);
  snprintf(detail, sizeof(detail), "power %.1f LSB^2 live, %.2f lost", live, lost);
  check(fabs(live / (32.0 * 32.0) - 1.0) < 0.1 && lost > 0.5 && lost < 2.0, "los_power", detail);
  bench_free(bench);
}

/* Fields of two pol before the ADC for beats of a noiseless line at two samples per symbol */
static double complex *line_fields(double ps_nm, double carrier, double start_phase, int beats) {
  chan_tx_t tx;
  chan_line_t line;
  if (chan_tx_init(&tx, 23, CHAN_PM_16QAM, FRAME_LEN, 0) != 0) exit(2);
  chan_line_init(&line, &tx, 23);
  line.noise_enable = 0;
  line.carrier_offset = carrier;
  line.start_phase = start_phase;
  line.dispersion_ps_nm = ps_nm;
  chan_line_update(&line);
  double complex *field = malloc((size_t)beats * 2 * N * sizeof(double complex));
  if (!field) exit(2);
  int8_t adc[4][CHAN_MAX_SAMPLES];
  for (int beat = 0; beat < beats; beat++) {
    chan_line_beat(&line, N, line.synth_center, 0, adc);
    memcpy(&field[beat * 2 * N], line.field[0], 2 * N * sizeof(double complex));
  }
  chan_tx_free(&tx);
  return field;
}

static double reference_pulse(double u, double rolloff) {
  if (fabs(u) < 1e-9) return 1.0;
  double den = 1.0 - 4.0 * rolloff * rolloff * u * u;
  if (fabs(den) < 1e-9) return M_PI / 4.0 * sin(M_PI / (2.0 * rolloff)) / (M_PI / (2.0 * rolloff));
  return sin(M_PI * u) / (M_PI * u) * cos(M_PI * rolloff * u) / den;
}

/*
 * Dispersion: the conversion against first principles, the pulse table at
 * zero dispersion against the raised cosine, the dispersed field through the
 * exact inverse against the undispersed one, and the group delay read off
 * the cross spectrum of the two.
 */
static void test_dispersion(void) {
  char detail[200];
  const double rolloff = 0.2;
  const double ps_nm = 2000.0;
  const double symbol_ps = 1e12 / 25.6e9;

  /* Spread of the band (1 + rolloff) * Rs as D * L * d(lambda), and beta2 of 17 ps/nm/km fiber */
  double band_nm = 1550e-9 * 1550e-9 * (1.0 + rolloff) * 25.6e9 / 299792458.0 * 1e9;
  double spread = ps_nm * band_nm / symbol_ps;
  double k = chan_dispersion_symbols(ps_nm);
  double beta2 = chan_dispersion_beta2(17.0) * symbol_ps * symbol_ps;
  snprintf(detail, sizeof(detail), "k %.4f symbols per Rs, spread %.4f symbols for %.4f, beta2 %.3f ps^2/km", k,
           k * (1.0 + rolloff), spread, beta2);
  check(fabs(k * (1.0 + rolloff) / spread - 1.0) < 1e-9 && fabs(beta2 + 21.68) < 0.02, "dispersion_units", detail);

  double worst = 0.0;
  for (double u = -12.0; u <= 12.0; u += 0.01) {
    double e = cabs(chan_dispersed_pulse(0.0, rolloff, u) - reference_pulse(u, rolloff));
    if (e > worst) worst = e;
  }
  snprintf(detail, sizeof(detail), "largest error of the table pulse at zero dispersion %.2e", worst);
  check(worst < 1e-6, "dispersion_pulse", detail);

  /* Inverse, with a carrier offset that moves the dispersed pulses by k * c */
  static const double inverse_ps_nm[] = {2000.0, -3000.0, 10000.0};
  for (int i = 0; i < 3; i++) {
    const int beats = 600;
    const int samples = beats * 2 * N;
    double kd = chan_dispersion_symbols(inverse_ps_nm[i]);
    double complex *sent = line_fields(0.0, 0.05, 0.3, beats);
    double complex *dispersed = line_fields(inverse_ps_nm[i], 0.05, 0.3, beats);
    int half = (int)ceil(2.0 * fabs(kd) * 0.95) + 64;
    double complex *inverse = malloc((size_t)(2 * half + 1) * sizeof(double complex));
    double complex *wrong = malloc((size_t)(2 * half + 1) * sizeof(double complex));
    if (!inverse || !wrong) exit(2);
    chan_dispersion_taps(-kd, 0.7, 0.95, half, inverse);
    chan_dispersion_taps(kd, 0.7, 0.95, half, wrong);
    double power = 0.0;
    double error = 0.0;
    double error_wrong = 0.0;
    for (int n = 2 * half + 64; n < samples - half; n++) {
      double complex back = 0.0;
      double complex twice = 0.0;
      for (int m = -half; m <= half; m++) {
        back += inverse[m + half] * dispersed[n - m];
        twice += wrong[m + half] * dispersed[n - m];
      }
      power += cabs(sent[n]) * cabs(sent[n]);
      error += cabs(back - sent[n]) * cabs(back - sent[n]);
      error_wrong += cabs(twice - sent[n]) * cabs(twice - sent[n]);
    }
    double ratio_db = 10.0 * log10(error / power);
    double wrong_db = 10.0 * log10(error_wrong / power);
    snprintf(detail, sizeof(detail),
             "%.0f ps/nm then its inverse: error %.1f dB below the signal (%.1f dB for the same sign twice)",
             inverse_ps_nm[i], -ratio_db, -wrong_db);
    check(ratio_db < -40.0 && wrong_db > -10.0, "dispersion_inverse", detail);
    free(sent);
    free(dispersed);
    free(inverse);
    free(wrong);
  }

  /* Group delay tau(f) = -k f from the cross spectrum, segments of 1,024 samples */
  const int segment = 1024;
  const int spectrum_beats = 48 * segment / (2 * N);
  double complex *sent = line_fields(0.0, 0.0, 0.0, spectrum_beats);
  double complex *dispersed = line_fields(ps_nm, 0.0, 0.0, spectrum_beats);
  const int top = 230;
  static double complex cross[2 * 230 + 1];
  static double auto_power[2 * 230 + 1];
  memset(cross, 0, sizeof(cross));
  memset(auto_power, 0, sizeof(auto_power));
  for (int start = segment; start + segment <= spectrum_beats * 2 * N; start += segment) {
    for (int bin = -top; bin <= top; bin++) {
      double complex x = 0.0;
      double complex y = 0.0;
      double complex step = cexp(-I * 2.0 * M_PI * bin / segment);
      double complex turn = 1.0;
      for (int n = 0; n < segment; n++) {
        double window = 0.5 - 0.5 * cos(2.0 * M_PI * (n + 0.5) / segment);
        x += window * sent[start + n] * turn;
        y += window * dispersed[start + n] * turn;
        turn *= step;
      }
      cross[bin + top] += y * conj(x);
      auto_power[bin + top] += cabs(x) * cabs(x);
    }
  }
  /* Least-squares line through the delays between neighbouring bins, f in cycles per symbol */
  double sf = 0.0, st = 0.0, sff = 0.0, sft = 0.0;
  int points = 0;
  for (int bin = -top; bin < top; bin++) {
    double f = (bin + 0.5) * 2.0 / segment;
    double complex turn = cross[bin + top + 1] / auto_power[bin + top + 1] * conj(cross[bin + top] / auto_power[bin + top]);
    double tau = -carg(turn) / (2.0 * M_PI * 2.0 / segment);
    sf += f;
    st += tau;
    sff += f * f;
    sft += f * tau;
    points++;
  }
  double slope = (points * sft - sf * st) / (points * sff - sf * sf);
  double offset = (st - slope * sf) / points;
  snprintf(detail, sizeof(detail),
           "group delay %.4f symbols per Rs (formula %.4f), spread over the band %.3f symbols (formula %.3f), "
           "offset %.4f symbols", -slope, k, -slope * (1.0 + rolloff), spread, offset);
  check(fabs(-slope * (1.0 + rolloff) / spread - 1.0) < 0.01 && fabs(offset) < 0.05, "dispersion_group_delay", detail);
  free(sent);
  free(dispersed);
}

int main(void) {
  test_examples();
  test_loopback();
  test_format_switches();
  test_awgn();
  test_search_flag();
  test_synth_and_lo();
  test_rotation_and_slip();
  test_dropped_header();
  test_los();
  test_dispersion();
  printf("channel_test: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
