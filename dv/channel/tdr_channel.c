/* Line model: pulse shaping, impairments, synthesizer, LO and ADC */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "tdr_channel.h"

static double raised_cosine(double u, double rolloff) {
  if (fabs(u) < 1e-12) return 1.0;
  double sinc = sin(M_PI * u) / (M_PI * u);
  double den = 1.0 - 4.0 * rolloff * rolloff * u * u;
  if (fabs(den) < 1e-9) {
    double edge = 0.5 / rolloff;
    return (M_PI / 4.0) * sin(M_PI * edge) / (M_PI * edge);
  }
  return sinc * cos(M_PI * rolloff * u) / den;
}

/* Spectrum of the raised-cosine pulse, unit area */
static double raised_cosine_spectrum(double f, double rolloff) {
  double a = fabs(f);
  double low = 0.5 * (1.0 - rolloff);
  double high = 0.5 * (1.0 + rolloff);
  if (a <= low) return 1.0;
  if (a >= high) return 0.0;
  return 0.5 * (1.0 + cos(M_PI / rolloff * (a - low)));
}

double chan_dispersion_symbols(double ps_nm) {
  double seconds_per_metre = ps_nm * 1e-3;
  return seconds_per_metre * CHAN_WAVELENGTH * CHAN_WAVELENGTH / CHAN_LIGHT_SPEED * CHAN_SYMBOL_RATE *
         CHAN_SYMBOL_RATE;
}

double chan_dispersion_beta2(double ps_nm) { return -chan_dispersion_symbols(ps_nm) / (2.0 * M_PI); }

/*
 * Dispersed pulse g(u), the inverse transform of P(f) * exp(j*pi*k*f^2), as
 * a table at CHAN_PULSE_STEPS points per symbol read by cubic Lagrange
 * interpolation. The sum over a frequency grid of spacing 1 / (8 * span)
 * equals the integral up to copies of g spaced 8 * span apart, which the
 * decay of g makes negligible. Tables are kept for the life of the process,
 * so that lines can share them.
 */
#define CHAN_PULSE_STEPS 64
#define CHAN_PULSE_GUARD 2

struct chan_pulse {
  double k;
  double rolloff;
  int span;
  int count;
  double complex *value;
  struct chan_pulse *next;
};

static struct chan_pulse *pulse_tables;

static const struct chan_pulse *pulse_table(double k, double rolloff) {
  for (struct chan_pulse *table = pulse_tables; table; table = table->next)
    if (table->k == k && table->rolloff == rolloff) return table;

  struct chan_pulse *table = calloc(1, sizeof(*table));
  if (!table) abort();
  int span = (int)ceil(fabs(k) * (1.0 + rolloff) / 2.0) + 2 * CHAN_PULSE_SPAN;
  if (span > CHAN_DISPERSION_MAX_SPAN) span = CHAN_DISPERSION_MAX_SPAN;
  table->k = k;
  table->rolloff = rolloff;
  table->span = span;
  table->count = 2 * span * CHAN_PULSE_STEPS + 2 * CHAN_PULSE_GUARD + 1;
  table->value = calloc((size_t)table->count, sizeof(double complex));
  if (!table->value) abort();

  double df = 1.0 / (8.0 * span);
  int bins = (int)floor(0.5 * (1.0 + rolloff) / df);
  double complex *spectrum = malloc((size_t)(2 * bins + 1) * sizeof(double complex));
  if (!spectrum) abort();
  for (int n = -bins; n <= bins; n++) {
    double f = n * df;
    spectrum[n + bins] = df * raised_cosine_spectrum(f, rolloff) * cexp(I * M_PI * k * f * f);
  }
  for (int i = 0; i < table->count; i++) {
    double u = (double)(i - CHAN_PULSE_GUARD) / CHAN_PULSE_STEPS - span;
    double complex step = cexp(I * 2.0 * M_PI * df * u);
    double complex turn = cexp(-I * 2.0 * M_PI * df * u * bins);
    double complex sum = 0.0;
    for (int n = 0; n <= 2 * bins; n++) {
      sum += spectrum[n] * turn;
      turn *= step;
    }
    table->value[i] = sum;
  }
  free(spectrum);

  table->next = pulse_tables;
  pulse_tables = table;
  return table;
}

static double complex pulse_at(const struct chan_pulse *table, double u) {
  double position = (u + table->span) * CHAN_PULSE_STEPS + CHAN_PULSE_GUARD;
  int p = (int)floor(position);
  double m = position - p;
  if (p < 1 || p + 2 >= table->count) return 0.0;
  const double complex *v = &table->value[p - 1];
  return v[0] * (-m * (m - 1.0) * (m - 2.0) / 6.0) + v[1] * ((m + 1.0) * (m - 1.0) * (m - 2.0) / 2.0) +
         v[2] * (-(m + 1.0) * m * (m - 2.0) / 2.0) + v[3] * ((m + 1.0) * m * (m - 1.0) / 6.0);
}

double complex chan_dispersed_pulse(double k, double rolloff, double u) {
  const struct chan_pulse *table = pulse_table(k, rolloff);
  if (fabs(u) > table->span) return 0.0;
  return pulse_at(table, u);
}

void chan_dispersion_taps(double k, double pass, double stop, int half, double complex *taps) {
  int length = 2 * half + 1;
  double df = 2.0 / (8.0 * length);
  int bins = (int)floor(stop / df);
  for (int m = -half; m <= half; m++) {
    double complex sum = 0.0;
    for (int n = -bins; n <= bins; n++) {
      double f = n * df;
      double a = fabs(f);
      double weight = a <= pass ? 1.0 : (a >= stop ? 0.0 : 0.5 * (1.0 + cos(M_PI * (a - pass) / (stop - pass))));
      if (weight == 0.0) continue;
      sum += weight * cexp(I * (M_PI * k * f * f + M_PI * f * m));
    }
    taps[m + half] = 0.5 * df * sum;
  }
}

void chan_line_init(chan_line_t *line, chan_tx_t *tx, uint64_t seed) {
  memset(line, 0, sizeof(*line));
  line->tx = tx;
  chan_rng_seed(&line->rng, seed ^ 0x5deece66dull);

  line->esn0_db = 20.0;
  line->noise_enable = 1;
  line->rolloff = 0.2;
  line->rate_min_ppm = -50.0;
  line->rate_max_ppm = 50.0;
  line->jones[0][0] = 1.0;
  line->jones[1][1] = 1.0;
  line->adc_rms = 32.0;
  line->los_floor_rms = 1.0;

  line->synth_center = 1u << 23;
  line->synth_step = 1.0 / 4294967296.0;
  /* A word read in clock c sets the rate of the ADC beat of clock c + 3 */
  line->synth_latency = 3;
  line->lo_step = 1.0 / 65536.0;
  line->lo_latency = 4;
  chan_line_update(line);
}

void chan_line_random_jones(chan_line_t *line) {
  double g[4];
  double norm = 0.0;
  for (int i = 0; i < 4; i++) {
    g[i] = chan_rng_gauss(&line->rng);
    norm += g[i] * g[i];
  }
  norm = sqrt(norm);
  double complex a = (g[0] + I * g[1]) / norm;
  double complex b = (g[2] + I * g[3]) / norm;
  line->jones[0][0] = a;
  line->jones[0][1] = -conj(b);
  line->jones[1][0] = b;
  line->jones[1][1] = conj(a);
}

void chan_line_set_jones(chan_line_t *line, double theta, double phi) {
  double complex a = cos(theta);
  double complex b = sin(theta) * cexp(I * phi);
  line->jones[0][0] = a;
  line->jones[0][1] = -conj(b);
  line->jones[1][0] = b;
  line->jones[1][1] = conj(a);
}

/*
 * Complex noise variance per sample for unit signal power. The noise is white
 * over the sample rate of two samples per symbol, so N0 is half the variance
 * and a matched filter sees exactly Es/N0.
 */
static double noise_variance(const chan_line_t *line) {
  return line->noise_enable ? 2.0 * pow(10.0, -line->esn0_db / 10.0) : 0.0;
}

void chan_line_update(chan_line_t *line) {
  double variance = noise_variance(line);
  line->adc_gain = line->adc_rms / sqrt(0.5 * (1.0 + variance));
  if (line->synth_latency < 1) line->synth_latency = 1;
  if (line->synth_latency > 64) line->synth_latency = 64;
  if (line->lo_latency < 1) line->lo_latency = 1;
  if (line->lo_latency > 64) line->lo_latency = 64;
  line->pulse = line->dispersion_ps_nm != 0.0 ? pulse_table(chan_dispersion_symbols(line->dispersion_ps_nm), line->rolloff)
                                              : NULL;
  if (line->beats == 0) {
    for (int i = 0; i < 64; i++) {
      line->synth_queue[i] = line->synth_center;
      line->lo_queue[i] = 0;
    }
    line->sample_time = line->start_phase;
    line->sop_angle = line->sop_start;
  }
}

/*
 * Move the transmit clock by one whole symbol over length symbols. A positive
 * direction sends one symbol more than the receiver clock expects, so the
 * receiver has to drop one.
 */
void chan_line_slip(chan_line_t *line, int direction, int length) {
  if (length < 1) length = 1;
  line->slip_rate = (double)direction / (double)length;
  line->slip_left = length;
}

double chan_line_rate_ppm(const chan_line_t *line) { return line->rate_ppm; }

int chan_line_record(chan_line_t *line, int log2_slots) {
  size_t slots = (size_t)1 << log2_slots;
  chan_line_record_free(line);
  line->record_x = calloc(slots, sizeof(double complex));
  line->record_y = calloc(slots, sizeof(double complex));
  line->record_phase = calloc(slots, sizeof(double));
  line->record_mask = slots - 1;
  if (!line->record_x || !line->record_y || !line->record_phase) {
    chan_line_record_free(line);
    return -1;
  }
  return 0;
}

void chan_line_record_free(chan_line_t *line) {
  free(line->record_x);
  free(line->record_y);
  free(line->record_phase);
  line->record_x = NULL;
  line->record_y = NULL;
  line->record_phase = NULL;
  line->record_mask = 0;
}

static void send_slot(chan_line_t *line) {
  chan_slot_t *slot = &line->ring[line->slots % CHAN_LINE_RING];
  chan_tx_next(line->tx, &slot->x, &slot->y);
  if (line->rotate_quarters_y & 3) slot->y *= cpow(I, line->rotate_quarters_y & 3);
  slot->time = line->next_slot_time;
  if (line->record_x) {
    line->record_x[line->slots & line->record_mask] = slot->x;
    line->record_y[line->slots & line->record_mask] = slot->y;
  }
  line->slots++;

  double period = 1.0 / (1.0 + 1e-6 * line->rate_ppm);
  if (line->slip_left > 0) {
    period -= line->slip_rate;
    line->slip_left--;
  }
  line->next_slot_time += period;

  /* Slew to a target and stop there, or sweep a triangle between the ramp limits */
  if (line->rate_slew_ppm > 0.0) {
    double gap = line->rate_target_ppm - line->rate_ppm;
    if (fabs(gap) <= line->rate_slew_ppm) {
      line->rate_ppm = line->rate_target_ppm;
      line->rate_slew_ppm = 0.0;
    } else {
      line->rate_ppm += gap > 0.0 ? line->rate_slew_ppm : -line->rate_slew_ppm;
    }
  } else if (line->rate_ramp_ppm != 0.0) {
    line->rate_ppm += line->rate_ramp_ppm;
    if (line->rate_ppm > line->rate_max_ppm) {
      line->rate_ppm = line->rate_max_ppm;
      line->rate_ramp_ppm = -line->rate_ramp_ppm;
    } else if (line->rate_ppm < line->rate_min_ppm) {
      line->rate_ppm = line->rate_min_ppm;
      line->rate_ramp_ppm = -line->rate_ramp_ppm;
    }
  }
}

static int8_t quantize(double value, double gain) {
  double level = floor(value * gain + 0.5);
  if (level > 127.0) level = 127.0;
  if (level < -128.0) level = -128.0;
  return (int8_t)level;
}

void chan_line_beat(chan_line_t *line, int sym_per_clk, uint32_t synth_word, int lo_word,
                    int8_t adc[4][CHAN_MAX_SAMPLES]) {
  /* Controls reach the oscillators after their latency in beats */
  int synth_slot = (int)(line->beats % (uint64_t)line->synth_latency);
  int lo_slot = (int)(line->beats % (uint64_t)line->lo_latency);
  uint32_t synth_applied = line->synth_queue[synth_slot];
  int lo_applied = line->lo_queue[lo_slot];
  line->synth_queue[synth_slot] = synth_word & 0xffffffu;
  line->lo_queue[lo_slot] = lo_word;

  /* Carrier offset slews per symbol towards its target */
  if (line->carrier_slew > 0.0) {
    double gap = line->carrier_target - line->carrier_offset;
    double step = line->carrier_slew * sym_per_clk;
    if (fabs(gap) <= step) {
      line->carrier_offset = line->carrier_target;
      line->carrier_slew = 0.0;
    } else {
      line->carrier_offset += gap > 0.0 ? step : -step;
    }
  }

  double factor = 1.0 + ((double)synth_applied - (double)line->synth_center) * line->synth_step;
  double sample_period = 0.5 / factor;
  double carrier = line->carrier_offset - (double)lo_applied * line->lo_step;
  double sigma = sqrt(0.5 * noise_variance(line));
  double phase_sigma = sqrt(2.0 * M_PI * line->linewidth * sample_period);
  double pdl_gain = pow(10.0, -line->pdl_db / 20.0);
  double tx_gain_y = pow(10.0, -line->tx_loss_y_db / 20.0);
  line->last_sample_period = sample_period;

  for (int n = 0; n < 2 * sym_per_clk; n++) {
    double t = line->sample_time;

    double complex sx = 0.0;
    double complex sy = 0.0;
    uint64_t oldest = line->slots > CHAN_LINE_RING ? line->slots - CHAN_LINE_RING : 0;
    if (line->pulse) {
      /*
       * The fiber acts on the far-end field, whose offset c from the LO of
       * word 0 moves every pulse by -k*c and turns the carrier by
       * exp(j*pi*k*c^2). The LO word only turns the received field.
       */
      const struct chan_pulse *pulse = line->pulse;
      double shift = pulse->k * line->carrier_offset;
      double span = pulse->span;
      while (line->next_slot_time <= t + shift + span) send_slot(line);
      for (uint64_t k = line->slots; k-- > oldest;) {
        const chan_slot_t *slot = &line->ring[k % CHAN_LINE_RING];
        double u = t - slot->time;
        double v = u + shift;
        if (v > span) break;
        if (v < -span) continue;
        if (line->record_phase && fabs(u) <= 0.25) {
          line->record_phase[k & line->record_mask] =
              line->carrier_phase + line->noise_phase - 2.0 * M_PI * carrier * u;
        }
        double complex g = pulse_at(pulse, v);
        sx += g * slot->x;
        sy += g * slot->y;
      }
      double complex chirp = cexp(I * M_PI * pulse->k * line->carrier_offset * line->carrier_offset);
      sx *= chirp;
      sy *= chirp;
    } else {
      while (line->next_slot_time <= t + CHAN_PULSE_SPAN) send_slot(line);
      for (uint64_t k = line->slots; k-- > oldest;) {
        const chan_slot_t *slot = &line->ring[k % CHAN_LINE_RING];
        double u = t - slot->time;
        if (u > CHAN_PULSE_SPAN) break;
        if (u < -CHAN_PULSE_SPAN) continue;
        /* The phase of the nearest sample, carried back to the slot centre */
        if (line->record_phase && fabs(u) <= 0.25) {
          line->record_phase[k & line->record_mask] =
              line->carrier_phase + line->noise_phase - 2.0 * M_PI * carrier * u;
        }
        double p = raised_cosine(u, line->rolloff);
        sx += p * slot->x;
        sy += p * slot->y;
      }
    }

    sy *= tx_gain_y;
    double complex rotation = cexp(I * (line->carrier_phase + line->noise_phase));
    double complex rx = rotation * (line->jones[0][0] * sx + line->jones[0][1] * sy);
    double complex ry = rotation * (line->jones[1][0] * sx + line->jones[1][1] * sy);
    if (line->pdl_db != 0.0 || line->sop_rate != 0.0 || line->sop_start != 0.0) {
      double c = cos(line->sop_angle);
      double s = sin(line->sop_angle);
      ry *= pdl_gain;
      double complex turned = c * rx - s * ry;
      ry = s * rx + c * ry;
      rx = turned;
      line->sop_angle = fmod(line->sop_angle + line->sop_rate * sample_period, 2.0 * M_PI);
    }
    /* Optical noise leaves with the signal, so a lost signal keeps only the receiver floor */
    if (line->los) {
      double floor = line->los_floor_rms / line->adc_gain;
      rx = floor * (chan_rng_gauss(&line->rng) + I * chan_rng_gauss(&line->rng));
      ry = floor * (chan_rng_gauss(&line->rng) + I * chan_rng_gauss(&line->rng));
    } else if (sigma > 0.0) {
      rx += sigma * (chan_rng_gauss(&line->rng) + I * chan_rng_gauss(&line->rng));
      ry += sigma * (chan_rng_gauss(&line->rng) + I * chan_rng_gauss(&line->rng));
    }

    line->field[0][n] = rx;
    line->field[1][n] = ry;
    adc[0][n] = quantize(creal(rx), line->adc_gain);
    adc[1][n] = quantize(cimag(rx), line->adc_gain);
    adc[2][n] = quantize(creal(ry), line->adc_gain);
    adc[3][n] = quantize(cimag(ry), line->adc_gain);

    line->sample_time += sample_period;
    line->carrier_phase = fmod(line->carrier_phase + 2.0 * M_PI * carrier * sample_period, 2.0 * M_PI);
    if (phase_sigma > 0.0) line->noise_phase += phase_sigma * chan_rng_gauss(&line->rng);
  }
  line->beats++;
}
