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
  line->last_sample_period = sample_period;

  for (int n = 0; n < 2 * sym_per_clk; n++) {
    double t = line->sample_time;
    while (line->next_slot_time <= t + CHAN_PULSE_SPAN) send_slot(line);

    double complex sx = 0.0;
    double complex sy = 0.0;
    uint64_t oldest = line->slots > CHAN_LINE_RING ? line->slots - CHAN_LINE_RING : 0;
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
