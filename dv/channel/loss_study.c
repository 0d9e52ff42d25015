/*
 * Where the PM-16-QAM chain loses against ideal detection: the BER crossing
 * of the chain model over the acceptance link, with impairments switched off
 * one at a time and with tr, eq or cpe replaced by ideal stand-ins.
 */
#include <complex.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tdr_channel.h"
#include "tdr_model.h"

#define TARGET_BER 3.8e-3
#define LINK_TIMEOUT_SYMBOLS 2000000L
#define RECORD_LOG2 16

/* Ideal tr: the ADC samples on the symbol grid, passed on after tr's latency */
#define TR_DELAY 6
#define TR_LOCK_CALLS 4096

/* Ideal eq: zero-forcing linear equalizer for the raised-cosine line, then J^H */
#define EQ_HALF 32
#define EQ_RING 16
#define EQ_LAG 6
#define EQ_POWER_SHIFT 12
#define SYMBOL_POWER 131072.0

/* Ideal cpe: line phase at each symbol, and the slow phase of eq over 2W+1 symbols */
#define CPE_RING 512
#define CPE_SYMBOLS 32768
#define CPE_HALF 32
#define CPE_BLOCK 512
#define CPE_TRACK 2
#define CPE_SEARCH 4000
#define CPE_GOOD 0.6

typedef struct {
  const char *name;
  int phase_noise;
  int carrier;
  int rate;
  int rotation;
  double adc_rms;
  int ideal_tr;
  int ideal_eq;
  int ideal_cpe;
  int mu_shift;
  int cpe_window;
  int cpe_window_fine;
  int foe_block;
  int tr_kp;
} study_case_t;

typedef struct {
  int n;
  chan_line_t *line;
  double esn0_db;

  tdr_smp_beat_t tr_ring[TR_DELAY];
  long tr_calls;

  double h[2 * EQ_HALF + 1];
  double h_energy;
  double h9[2 * EQ_HALF + 1];
  double h9_energy;
  int eq_short;
  tdr_smp_beat_t eq_ring[EQ_RING];
  long eq_calls;
  double eq_power[2];

  struct {
    double complex x[TDR_MAX_SYM_PER_CLK];
    double complex y[TDR_MAX_SYM_PER_CLK];
    int valid;
    long first;
  } cpe_ring[CPE_RING];
  long cpe_calls;
  double complex symbol[2][CPE_SYMBOLS];
  unsigned char usable[CPE_SYMBOLS];
  long symbols;
  long next_check;
  int aligned;
  long offset;
  int swap;
  long searches;
  long replaced;
  int observe;

  /* Error of the cpe input against the sent symbol under the true phase */
  double signal_power[2];
  double error_power[2];
  double complex leak[2][4];
  double sent_power[2];
  /* Phase of the eq output against the line, for its structure function */
  double psi[CPE_SYMBOLS];
  double psi_diff[5];
  double psi_count[5];
  long slips[2];
  long low_blocks;
  long blocks;
  double block_signal;
  double block_error;
  long block_count;
  double complex image_sum[2];
  double image_blocks[2];
  double image_total[2];
  long image_count[2];
  /* Phase of cpe's output against the true phase, folded to a quarter turn */
  double cpe_error_power;
  long cpe_error_count;
  long cpe_error_large;
} study_t;

static const int psi_lags[5] = {1, 8, 32, 128, 512};

/* Spectrum of the line pulse, unit at DC */
static double pulse_spectrum(double f, double rolloff) {
  double a = fabs(f);
  double low = 0.5 * (1.0 - rolloff);
  double high = 0.5 * (1.0 + rolloff);
  if (a <= low) return 1.0;
  if (a >= high) return 0.0;
  return 0.5 * (1.0 + cos(M_PI / rolloff * (a - low)));
}

/* The line's raised-cosine pulse in time, unit at the centre */
static double line_pulse(double u, double rolloff) {
  if (fabs(u) < 1e-12) return 1.0;
  double den = 1.0 - 4.0 * rolloff * rolloff * u * u;
  if (fabs(den) < 1e-9) return (M_PI / 4.0) * sin(M_PI * 0.5 / rolloff) / (M_PI * 0.5 / rolloff);
  return sin(M_PI * u) / (M_PI * u) * cos(M_PI * rolloff * u) / den;
}

static double folded_power(double f, double rolloff) {
  double sum = 0.0;
  for (int k = -2; k <= 2; k++) {
    double r = pulse_spectrum(f + k, rolloff);
    sum += r * r;
  }
  return sum;
}

/*
 * T/2-spaced taps of R(f) / sum_k R(f + k)^2, which makes the whole response
 * Nyquist with the least noise of any linear receiver that does so. Returns
 * the noise penalty of that receiver against a matched filter on a Nyquist
 * pulse, in dB.
 */
static double design_zero_forcing(study_t *s, double rolloff) {
  const int steps = 40000;
  double df = 2.0 / steps;
  memset(s->h, 0, sizeof(s->h));
  for (int i = 0; i < steps; i++) {
    double f = -1.0 + (i + 0.5) * df;
    double r = pulse_spectrum(f, rolloff);
    if (r <= 0.0) continue;
    double value = r / folded_power(f, rolloff);
    for (int j = -EQ_HALF; j <= EQ_HALF; j++) s->h[j + EQ_HALF] += 0.5 * value * cos(M_PI * f * j) * df;
  }
  s->h_energy = 0.0;
  for (int j = 0; j <= 2 * EQ_HALF; j++) s->h_energy += s->h[j] * s->h[j];

  /*
   * The best nine T/2 taps, as eq has: the least mean square error filter
   * for the line pulse in white noise at 17 dB, scaled to a unit response at
   * the symbol centre.
   */
  double noise = 2.0 * pow(10.0, -1.7);
  double a[9][10];
  for (int j = 0; j < 9; j++) {
    for (int l = 0; l < 9; l++) {
      double sum = j == l ? noise : 0.0;
      for (int m = -40; m <= 40; m++)
        sum += line_pulse(0.5 * (j - 4) - m, rolloff) * line_pulse(0.5 * (l - 4) - m, rolloff);
      a[j][l] = sum;
    }
    a[j][9] = line_pulse(0.5 * (j - 4), rolloff);
  }
  for (int col = 0; col < 9; col++) {
    for (int row = col + 1; row < 9; row++) {
      double factor = a[row][col] / a[col][col];
      for (int k = col; k < 10; k++) a[row][k] -= factor * a[col][k];
    }
  }
  double w[9];
  for (int row = 8; row >= 0; row--) {
    double sum = a[row][9];
    for (int k = row + 1; k < 9; k++) sum -= a[row][k] * w[k];
    w[row] = sum / a[row][row];
  }
  double centre = 0.0;
  for (int j = 0; j < 9; j++) centre += w[j] * line_pulse(0.5 * (j - 4), rolloff);
  memset(s->h9, 0, sizeof(s->h9));
  s->h9_energy = 0.0;
  for (int j = 0; j < 9; j++) {
    s->h9[j - 4 + EQ_HALF] = w[j] / centre;
    s->h9_energy += s->h9[j - 4 + EQ_HALF] * s->h9[j - 4 + EQ_HALF];
  }

  double penalty = 0.0;
  for (int i = 0; i < steps / 2; i++) {
    double f = -0.5 + (i + 0.5) * df;
    penalty += df / folded_power(f, rolloff);
  }
  return 10.0 * log10(penalty);
}

static tdr_num_t to_num(double value) {
#ifdef TDR_MODEL_DOUBLE
  return value;
#else
  long level = lround(value);
  if (level > 2047) level = 2047;
  if (level < -2048) level = -2048;
  return (tdr_num_t)level;
#endif
}

static void tr_standin(void *context, const tdr_tr_in_t *in, tdr_tr_out_t *out) {
  study_t *s = context;
  long slot = s->tr_calls % TR_DELAY;
  tdr_smp_beat_t leaving = s->tr_ring[slot];
  s->tr_ring[slot] = in->data;
  s->tr_calls++;
  memset(out, 0, sizeof(*out));
  out->valid = s->tr_calls > TR_DELAY;
  out->data = leaving;
  out->synth_word = 1u << 23;
  /* Lock is held back until the AGC of fe has settled, as the real loop's would be */
  out->locked = s->tr_calls > TR_LOCK_CALLS;
}

/* Sample index of beat call, reaching into the neighbouring beats */
static double complex eq_sample(const study_t *s, long call, int pol, int index) {
  int samples = 2 * s->n;
  while (index < 0) {
    call--;
    index += samples;
  }
  while (index >= samples) {
    call++;
    index -= samples;
  }
  if (call < 0 || call >= s->eq_calls) return 0.0;
  const tdr_smp_beat_t *beat = &s->eq_ring[call % EQ_RING];
  const tdr_cplx_t *v = pol == 0 ? &beat->x[index] : &beat->y[index];
  return (double)v->re + I * (double)v->im;
}

static void eq_standin(void *context, const tdr_eq_in_t *in, tdr_eq_out_t *out) {
  study_t *s = context;
  s->eq_ring[s->eq_calls % EQ_RING] = in->data;
  s->eq_calls++;
  long call = s->eq_calls - 1 - EQ_LAG;
  if (call < 0) return;

  /* The filter's noise share at the output fixes the scale that gives the symbol power */
  const double *h = s->eq_short ? s->h9 : s->h;
  double noise = 2.0 * pow(10.0, -s->esn0_db / 10.0) * (s->eq_short ? s->h9_energy : s->h_energy);
  const chan_line_t *line = s->line;

  /* Taps moved to the carrier offset of the line, which eq sees ahead of foe */
  double complex taps[2 * EQ_HALF + 1];
  double carrier = line->carrier_offset;
  for (int j = -EQ_HALF; j <= EQ_HALF; j++) taps[j + EQ_HALF] = h[j + EQ_HALF] * cexp(-I * M_PI * carrier * j);

  for (int k = 0; k < s->n; k++) {
    double complex f[2];
    for (int pol = 0; pol < 2; pol++) {
      f[pol] = 0.0;
      for (int j = -EQ_HALF; j <= EQ_HALF; j++) f[pol] += taps[j + EQ_HALF] * eq_sample(s, call, pol, 2 * k + j);
    }
    double complex v[2];
    v[0] = conj(line->jones[0][0]) * f[0] + conj(line->jones[1][0]) * f[1];
    v[1] = conj(line->jones[0][1]) * f[0] + conj(line->jones[1][1]) * f[1];
    for (int pol = 0; pol < 2; pol++) {
      double power = creal(v[pol] * conj(v[pol]));
      if (s->eq_power[pol] <= 0.0) s->eq_power[pol] = power;
      s->eq_power[pol] += (power - s->eq_power[pol]) / (double)(1 << EQ_POWER_SHIFT);
      double gain = s->eq_power[pol] > 0.0 ? sqrt(SYMBOL_POWER * (1.0 + noise) / s->eq_power[pol]) : 0.0;
      double complex value = gain * v[pol];
      tdr_cplx_t *target = pol == 0 ? &out->data.x[k] : &out->data.y[k];
      target->re = to_num(creal(value));
      target->im = to_num(cimag(value));
    }
  }
}

/* Line symbol and phase of a slot, unit power */
static double complex sent(const study_t *s, long slot, int pol) {
  const chan_line_t *line = s->line;
  return pol == 0 ? line->record_x[slot & line->record_mask] : line->record_y[slot & line->record_mask];
}

static double complex line_phase(const study_t *s, long slot) {
  return cexp(-I * s->line->record_phase[slot & s->line->record_mask]);
}

/* Correlation of output pol with line pol over the last block for one offset, 0 to 1 */
static double cpe_match(const study_t *s, long offset, int out_pol, int line_pol) {
  double complex sum = 0.0;
  double received = 0.0;
  double expected = 0.0;
  long recorded = (long)s->line->slots;
  for (long m = s->symbols - CPE_BLOCK; m < s->symbols; m++) {
    long slot = m + offset;
    if (m < 0 || !s->usable[m % CPE_SYMBOLS] || slot < 0 || slot >= recorded ||
        recorded - slot > (long)s->line->record_mask)
      continue;
    double complex r = s->symbol[out_pol][m % CPE_SYMBOLS] * line_phase(s, slot);
    double complex t = sent(s, slot, line_pol);
    sum += r * conj(t);
    received += creal(r * conj(r));
    expected += creal(t * conj(t));
  }
  if (received <= 0.0 || expected <= 0.0) return 0.0;
  return cabs(sum) / sqrt(received * expected);
}

static double cpe_score(const study_t *s, long offset, int swap) {
  double x = cpe_match(s, offset, 0, swap);
  double y = cpe_match(s, offset, 1, 1 - swap);
  return x < y ? x : y;
}

/* Follow the offset from output symbol to line slot through slips, or find it anew */
static void cpe_align(study_t *s) {
  double best = 0.0;
  long best_offset = s->offset;
  int best_swap = s->swap;
  if (s->aligned) {
    for (long d = s->offset - CPE_TRACK; d <= s->offset + CPE_TRACK; d++) {
      double score = cpe_score(s, d, s->swap);
      if (score > best) {
        best = score;
        best_offset = d;
      }
    }
  }
  if (best < CPE_GOOD) {
    s->searches++;
    long top = (long)s->line->slots - s->symbols;
    for (long d = top - CPE_SEARCH; d <= top; d++) {
      for (int swap = 0; swap < 2; swap++) {
        double score = cpe_match(s, d, 0, swap);
        if (score < CPE_GOOD) continue;
        score = cpe_score(s, d, swap);
        if (score > best) {
          best = score;
          best_offset = d;
          best_swap = swap;
        }
      }
    }
  }
  if (getenv("LOSS_STUDY_TRACE") && (best >= CPE_GOOD) != s->aligned)
    printf("    symbol %ld: %s offset %ld swap %d score %.3f (x %.3f %.3f, y %.3f %.3f)\n", s->symbols,
           best >= CPE_GOOD ? "aligned" : "lost", best_offset, best_swap, best,
           cpe_match(s, s->offset, 0, s->swap), cpe_match(s, s->offset, 0, 1 - s->swap),
           cpe_match(s, s->offset, 1, 1 - s->swap), cpe_match(s, s->offset, 1, s->swap));
  s->aligned = best >= CPE_GOOD;
  s->offset = best_offset;
  s->swap = best_swap;
}

static void cpe_standin(void *context, const tdr_cpe_in_t *in, tdr_cpe_out_t *out) {
  study_t *s = context;
  int n = s->n;

  s->slips[0] += out->slip_x;
  s->slips[1] += out->slip_y;

  /* Symbols as eq left them: the frequency ramp of foe undone */
  long call = s->cpe_calls++;
  int latency = tdr_cpe_latency(n);
  typeof(s->cpe_ring[0]) *entry = &s->cpe_ring[call % CPE_RING];
  entry->valid = in->data.side.valid;
  entry->first = s->symbols;
  for (int k = 0; k < n; k++) {
    double complex x = in->data.x[k].re + I * (double)in->data.x[k].im;
    double complex y = in->data.y[k].re + I * (double)in->data.y[k].im;
    entry->x[k] = x;
    entry->y[k] = y;
    if (entry->valid) {
      long m = s->symbols + k;
      s->symbol[0][m % CPE_SYMBOLS] = x * cexp(I * M_PI * in->ramp_x[k] / 32768.0);
      s->symbol[1][m % CPE_SYMBOLS] = y * cexp(I * M_PI * in->ramp_y[k] / 32768.0);
      s->usable[m % CPE_SYMBOLS] = !((in->data.erase >> k) & 1);
    }
  }
  if (entry->valid) s->symbols += n;
  if (s->symbols >= s->next_check) {
    s->next_check = s->symbols + CPE_BLOCK;
    cpe_align(s);
  }

  /* Replace the beat leaving now, which entered latency - 1 calls ago, by its symbols turned by the true phase */
  long source = call - (latency - 1);
  if (source < 0 || !s->aligned) return;
  typeof(s->cpe_ring[0]) *leaving = &s->cpe_ring[source % CPE_RING];
  if (!leaving->valid || s->symbols - leaving->first > CPE_SYMBOLS / 2) return;
  s->replaced++;
  for (int k = 0; k < n; k++) {
    long m = leaving->first + k;
    for (int pol = 0; pol < 2; pol++) {
      int line_pol = pol ^ s->swap;
      double complex sum = 0.0;
      for (long j = m - CPE_HALF; j <= m + CPE_HALF; j++) {
        if (j < 0 || j >= s->symbols || !s->usable[j % CPE_SYMBOLS]) continue;
        long slot = j + s->offset;
        if (slot < 0 || slot >= (long)s->line->slots) continue;
        sum += s->symbol[pol][j % CPE_SYMBOLS] * line_phase(s, slot) * conj(sent(s, slot, line_pol));
      }
      long slot = m + s->offset;
      if (slot < 0 || slot >= (long)s->line->slots) continue;
      if (s->usable[m % CPE_SYMBOLS] && cabs(sum) > 0.0) {
        double weight = 0.0;
        for (long j = m - CPE_HALF; j <= m + CPE_HALF; j++) {
          long other = j + s->offset;
          if (j >= 0 && j < s->symbols && s->usable[j % CPE_SYMBOLS] && other >= 0) {
            weight += creal(sent(s, other, line_pol) * conj(sent(s, other, line_pol)));
          }
        }
        double complex gain = sum / weight;
        double complex wanted = gain * sent(s, slot, line_pol);
        double complex error = s->symbol[pol][m % CPE_SYMBOLS] * line_phase(s, slot) - wanted;
        s->signal_power[pol] += creal(wanted * conj(wanted));
        s->error_power[pol] += creal(error * conj(error));
        /* IQ image ahead of the carrier: error along exp(-2j theta) conj(s) */
        double complex lp = line_phase(s, slot);
        s->image_sum[pol] += error * sent(s, slot, line_pol) / (lp * lp) / gain;
        if (++s->image_count[pol] % 512 == 0) {
          s->image_total[pol] += cabs(s->image_sum[pol]) / 512.0;
          s->image_blocks[pol] += 1.0;
          s->image_sum[pol] = 0.0;
        }
        s->block_signal += creal(wanted * conj(wanted));
        s->block_error += creal(error * conj(error));
        if (++s->block_count == 512) {
          s->blocks++;
          s->low_blocks += s->block_signal < 20.0 * s->block_error;
          s->block_signal = 0.0;
          s->block_error = 0.0;
          s->block_count = 0;
        }
        /* Share of the error that follows the neighbours and the other polarization */
        double complex ref[4] = {sent(s, slot - 1, line_pol), sent(s, slot + 1, line_pol),
                                 sent(s, slot, 1 - line_pol), sent(s, slot - 1, 1 - line_pol)};
        for (int r = 0; r < 4; r++) s->leak[pol][r] += error * conj(ref[r]) / gain;
        if (pol == 0) {
          s->psi[m % CPE_SYMBOLS] = carg(gain);
          for (int l = 0; l < 5; l++) {
            if (m - psi_lags[l] >= leaving->first - 4096 && m >= psi_lags[l]) {
              double d = remainder(carg(gain) - s->psi[(m - psi_lags[l]) % CPE_SYMBOLS], 2.0 * M_PI);
              s->psi_diff[l] += d * d;
              s->psi_count[l] += 1.0;
            }
          }
        }
        s->sent_power[pol] += creal(ref[2] * conj(ref[2]));
      }
      double complex turn = line_phase(s, slot) * (cabs(sum) > 0.0 ? conj(sum) / cabs(sum) : 1.0);
      if (s->observe) {
        const tdr_cplx_t *real = pol == 0 ? &out->data.x[k] : &out->data.y[k];
        double complex genie = s->symbol[pol][m % CPE_SYMBOLS] * turn;
        double complex seen = (double)real->re + I * (double)real->im;
        if (s->usable[m % CPE_SYMBOLS] && cabs(genie) > 0.0 && cabs(seen) > 0.0) {
          double error = remainder(carg(seen * conj(genie)), M_PI / 2.0);
          s->cpe_error_power += error * error;
          s->cpe_error_count++;
          s->cpe_error_large += fabs(error) > M_PI / 8.0;
        }
        continue;
      }
      double complex value = s->symbol[pol][m % CPE_SYMBOLS] * turn;
      tdr_cplx_t *target = pol == 0 ? &out->data.x[k] : &out->data.y[k];
      target->re = to_num(creal(value));
      target->im = to_num(cimag(value));
    }
  }
}

/* BER of one point, or a negative value if the link never came up */
static double run_point(const study_case_t *c, int sym_per_clk, long symbols, uint64_t seed,
                        double esn0_db, study_t *s) {
  const int format = CHAN_PM_16QAM;
  const uint32_t frame_len = 2048;
  chan_tx_t *tx = calloc(1, sizeof(*tx));
  chan_line_t *line = calloc(1, sizeof(*line));
  chan_framer_t *framer = calloc(1, sizeof(*framer));
  if (!tx || !line || !framer) exit(2);
  if (chan_tx_init(tx, seed, format, frame_len, 0) != 0) exit(2);

  /* The acceptance link of the BER sweep, less what the case switches off */
  chan_line_init(line, tx, seed);
  if (chan_line_record(line, RECORD_LOG2) != 0) exit(2);
  chan_rng_t draw;
  chan_rng_seed(&draw, seed * 7 + 3);
  line->esn0_db = esn0_db;
  line->carrier_offset = (chan_rng_uniform(&draw) < 0.5 ? -1.0 : 1.0) * 0.078;
  line->rate_ppm = (chan_rng_uniform(&draw) < 0.5 ? -1.0 : 1.0) * 50.0;
  line->linewidth = 1e-5;
  line->start_phase = chan_rng_uniform(&draw);
  chan_line_random_jones(line);
  if (!c->carrier) line->carrier_offset = 0.0;
  if (!c->rate) line->rate_ppm = 0.0;
  if (!c->phase_noise) line->linewidth = 0.0;
  if (!c->rotation) chan_line_set_jones(line, 0.0, 0.0);
  if (c->adc_rms > 0.0) line->adc_rms = c->adc_rms;
  if (c->ideal_tr) {
    line->rate_ppm = 0.0;
    line->start_phase = 0.0;
  }
  chan_line_update(line);

  tdr_model_cfg_t cfg;
  tdr_gen_cfg_default(&cfg.gen);
  tdr_link_cfg_default(&cfg.link);
  cfg.gen.format = (tdr_format_t)format;
  cfg.gen.frame_len = frame_len;
  if (c->mu_shift >= 0) cfg.gen.eq.mu_shift = (unsigned)c->mu_shift;
  if (c->cpe_window >= 0) cfg.gen.cpe.window = (unsigned)c->cpe_window;
  if (c->cpe_window_fine >= 0) cfg.gen.cpe.window_fine = (unsigned)c->cpe_window_fine;
  if (c->foe_block >= 0) cfg.gen.foe.block_log2 = (unsigned)c->foe_block;
  if (c->tr_kp > 0) {
    /* A narrower timing loop with the damping kept: ki and kc move twice as fast as kp */
    cfg.gen.tr.kp_shift = (unsigned)c->tr_kp;
    cfg.gen.tr.ki_shift = 2 * (unsigned)c->tr_kp + 3;
    cfg.gen.tr.kc_shift = 2 * (unsigned)c->tr_kp + 2;
  }
  chan_framer_init(framer, sym_per_clk, (int)cfg.link.report_delay, tx);

  tdr_model_t *model = tdr_model_new(sym_per_clk, &cfg);
  if (!model) exit(2);
  double h[2][2 * EQ_HALF + 1];
  double h_energy[2] = {s->h_energy, s->h9_energy};
  memcpy(h[0], s->h, sizeof(h[0]));
  memcpy(h[1], s->h9, sizeof(h[1]));
  memset(s, 0, sizeof(*s));
  memcpy(s->h, h[0], sizeof(h[0]));
  memcpy(s->h9, h[1], sizeof(h[1]));
  s->h_energy = h_energy[0];
  s->h9_energy = h_energy[1];
  s->eq_short = c->ideal_eq == 2;
  s->n = sym_per_clk;
  s->line = line;
  s->esn0_db = esn0_db;
  s->next_check = CPE_BLOCK;
  s->observe = c->ideal_cpe == 2;
  tdr_model_standin_t standin = {s, c->ideal_tr ? tr_standin : NULL, c->ideal_eq ? eq_standin : NULL,
                                 c->ideal_cpe ? cpe_standin : NULL};
  tdr_model_set_standin(model, &standin);

  tdr_model_ctl_t ctl;
  memset(&ctl, 0, sizeof(ctl));
  ctl.shadow = cfg.gen;
  ctl.link = cfg.link;
  tdr_model_out_t out;
  memset(&out, 0, sizeof(out));
  out.synth_word = 1u << 23;
  int8_t adc[4][CHAN_MAX_SAMPLES];
  long n = sym_per_clk;
  long up_at = -1;
  long settle = 4L * (long)frame_len / n;
  long measure_beats = (symbols + n - 1) / n;
  double ber = -1.0;

  for (long cycle = 0;; cycle++) {
    chan_framer_beat(framer, (uint64_t)cycle, out.axis.tvalid, out.axis.tdata, out.axis.tuser);
    if (up_at < 0 && out.axis.tvalid && !(out.axis.tuser & CHAN_USER_NOT_LOCKED)) up_at = cycle;
    if (up_at < 0 && cycle * n > LINK_TIMEOUT_SYMBOLS) break;
    if (up_at >= 0 && cycle == up_at + settle) {
      chan_framer_reset_counts(framer);
      /* Probe statistics over the measured symbols only */
      memset(s->signal_power, 0, sizeof(s->signal_power));
      memset(s->error_power, 0, sizeof(s->error_power));
      memset(s->leak, 0, sizeof(s->leak));
      memset(s->sent_power, 0, sizeof(s->sent_power));
      memset(s->psi_diff, 0, sizeof(s->psi_diff));
      memset(s->psi_count, 0, sizeof(s->psi_count));
      memset(s->slips, 0, sizeof(s->slips));
      s->low_blocks = 0;
      s->blocks = 0;
      memset(s->image_total, 0, sizeof(s->image_total));
      memset(s->image_blocks, 0, sizeof(s->image_blocks));
      s->cpe_error_power = 0.0;
      s->cpe_error_count = 0;
      s->cpe_error_large = 0;
    }
    if (up_at >= 0 && cycle == up_at + settle + measure_beats) {
      ber = framer->bits ? (double)framer->bit_errors / (double)framer->bits : 1.0;
      break;
    }
    ctl.cmd.snapshot = up_at >= 0 && cycle == up_at + settle + measure_beats - 16;
    uint16_t number = 0;
    int lane = 0;
    ctl.frame_valid = chan_framer_report(framer, (uint64_t)cycle, &number, &lane);
    ctl.frame_number = number;
    ctl.frame_lane = lane;
    chan_line_beat(line, (int)n, out.synth_word, out.lo_offset, adc);
    tdr_model_set_ctl(model, &ctl);
    tdr_acq_t before = out.acq;
    tdr_model_step(model, (const int8_t(*)[TDR_MAX_SAMPLES])adc, &out);
    if (getenv("LOSS_STUDY_TRACE") && out.acq != before) printf("    cycle %ld: acq %d\n", cycle, (int)out.acq);
  }
  if (c->ideal_cpe && s->replaced == 0) ber = -2.0;
  if (c->ideal_cpe == 2) {
    /* Taps at the end, and the noise power gain of each output */
    const tdr_eq_out_t *eq = tdr_model_eq_out(model);
    for (int f = 0; f < TDR_FILTERS; f++) {
      printf("  %-24s taps %d:", c->name, f);
      for (int j = 0; j < TDR_TAPS; j++) printf(" %6.0f%+6.0fj", (double)eq->taps[f][j].re, (double)eq->taps[f][j].im);
      printf("\n");
    }
    for (int o = 0; o < 2; o++) {
      double gain = 0.0;
      double out_band = 0.0;
      for (int p = 0; p < 2; p++) {
        for (int j = 0; j < TDR_TAPS; j++) {
          double re = eq->taps[2 * o + p][j].re / 8192.0;
          double im = eq->taps[2 * o + p][j].im / 8192.0;
          gain += re * re + im * im;
        }
        /* Response between 0.7 and 1.0 of the symbol rate, where there is no signal */
        for (int i = 0; i < 64; i++) {
          double f = 0.7 + 0.3 * (i + 0.5) / 64.0;
          for (int sign = -1; sign <= 1; sign += 2) {
            double complex h = 0.0;
            for (int j = 0; j < TDR_TAPS; j++)
              h += (eq->taps[2 * o + p][j].re + I * (double)eq->taps[2 * o + p][j].im) / 8192.0 *
                   cexp(-I * M_PI * sign * f * (4 - j));
            out_band += creal(h * conj(h)) / 128.0;
          }
        }
      }
      printf("  %-24s output %d tap power %.3f, mean power gain over 0.7 to 1.0 Rs %.3f\n", c->name, o, gain,
             out_band);
    }
  }
  if (c->ideal_cpe) {
    printf("  %-24s eq phase rms change over 1, 8, 32, 128, 512 symbols:", c->name);
    for (int l = 0; l < 5; l++) printf(" %.4f", s->psi_count[l] > 0 ? sqrt(s->psi_diff[l] / s->psi_count[l]) : -1.0);
    printf(" rad\n");
    printf("  %-24s IQ image x %.4f y %.4f (noise alone about %.4f)\n", c->name,
           s->image_total[0] / (s->image_blocks[0] + 1e-9), s->image_total[1] / (s->image_blocks[1] + 1e-9),
           sqrt(M_PI / 4.0 * s->error_power[0] / s->signal_power[0] / 512.0));
    printf("  %-24s cpe phase error against the true phase: rms %.4f rad, %ld of %ld beyond pi/8\n", c->name,
           s->cpe_error_count ? sqrt(s->cpe_error_power / s->cpe_error_count) : -1.0, s->cpe_error_large,
           s->cpe_error_count);
    printf("  %-24s cpe slips x %ld y %ld, blocks of 256 symbols below 13 dB: %ld of %ld\n", c->name, s->slips[0],
           s->slips[1], s->low_blocks, s->blocks);
    for (int pol = 0; pol < 2; pol++) {
      double count = s->sent_power[pol] > 0.0 ? s->sent_power[pol] : 1.0;
      printf("  %-24s pol %d snr %.2f dB, error on s(k-1) %.4f, s(k+1) %.4f, other pol %.4f, other pol (k-1) %.4f\n",
             c->name, pol, 10.0 * log10(s->signal_power[pol] / s->error_power[pol]), cabs(s->leak[pol][0]) / count,
             cabs(s->leak[pol][1]) / count, cabs(s->leak[pol][2]) / count, cabs(s->leak[pol][3]) / count);
    }
  }

  tdr_model_free(model);
  chan_line_record_free(line);
  chan_tx_free(tx);
  free(tx);
  free(line);
  free(framer);
  return ber;
}

/* Es/N0 where log BER crosses the target, bracketed in 0.5 dB steps from a guess */
static double crossing(const study_case_t *c, int sym_per_clk, long symbols, uint64_t seed, double guess,
                       study_t *s) {
  double low_db = 0.0;
  double low_ber = -1.0;
  double high_db = 0.0;
  double high_ber = -1.0;
  double esn0 = guess;
  for (int step = 0; step < 16; step++) {
    double ber = run_point(c, sym_per_clk, symbols, seed, esn0, s);
    printf("  %-24s esn0 %.1f ber %.4e\n", c->name, esn0, ber);
    fflush(stdout);
    if (ber < 0.0) return -1.0;
    if (ber > TARGET_BER) {
      low_db = esn0;
      low_ber = ber;
    } else {
      high_db = esn0;
      high_ber = ber;
    }
    if (low_ber > 0.0 && high_ber >= 0.0) break;
    esn0 += low_ber > 0.0 ? 0.5 : -0.5;
  }
  if (low_ber <= 0.0 || high_ber < 0.0) return -1.0;
  double a = log10(low_ber);
  double b = log10(high_ber > 0.0 ? high_ber : 1e-9);
  return low_db + (high_db - low_db) * (a - log10(TARGET_BER)) / (a - b);
}

/* Cases: name, phase noise, carrier, rate, rotation, ADC rms, ideal tr, eq, cpe, then the knobs
   mu_shift, cpe window, cpe fine window, foe block and tr's kp_shift (-1 or 0 keep the reset value) */
static const study_case_t cases[] = {
    {"link", 1, 1, 1, 1, 0, 0, 0, 0, -1, -1, -1, -1, 0},
    {"no-phase-noise", 0, 1, 1, 1, 0, 0, 0, 0, -1, -1, -1, -1, 0},
    {"no-carrier-offset", 1, 0, 1, 1, 0, 0, 0, 0, -1, -1, -1, -1, 0},
    {"no-rate-offset", 1, 1, 0, 1, 0, 0, 0, 0, -1, -1, -1, -1, 0},
    {"no-rotation", 1, 1, 1, 0, 0, 0, 0, 0, -1, -1, -1, -1, 0},
    {"adc-rms-24", 1, 1, 1, 1, 24, 0, 0, 0, -1, -1, -1, -1, 0},
    {"awgn", 0, 0, 0, 0, 0, 0, 0, 0, -1, -1, -1, -1, 0},
    {"link-ideal-tr", 1, 1, 0, 1, 0, 1, 0, 0, -1, -1, -1, -1, 0},
    {"link-ideal-eq", 1, 1, 1, 1, 0, 0, 1, 0, -1, -1, -1, -1, 0},
    {"link-ideal-eq9", 1, 1, 1, 1, 0, 0, 2, 0, -1, -1, -1, -1, 0},
    {"link-ideal-cpe", 1, 1, 1, 1, 0, 0, 0, 1, -1, -1, -1, -1, 0},
    {"link-ideal-eq-cpe", 1, 1, 1, 1, 0, 0, 1, 1, -1, -1, -1, -1, 0},
    {"link-ideal-tr-eq-cpe", 1, 1, 0, 1, 0, 1, 1, 1, -1, -1, -1, -1, 0},
    {"awgn-ideal-tr", 0, 0, 0, 0, 0, 1, 0, 0, -1, -1, -1, -1, 0},
    {"awgn-ideal-eq", 0, 0, 0, 0, 0, 0, 1, 0, -1, -1, -1, -1, 0},
    {"awgn-ideal-tr-eq", 0, 0, 0, 0, 0, 1, 1, 0, -1, -1, -1, -1, 0},
    {"awgn-ideal-tr-eq-cpe", 0, 0, 0, 0, 0, 1, 1, 1, -1, -1, -1, -1, 0},
    {"link-eq-mu-6", 1, 1, 1, 1, 0, 0, 0, 0, 6, -1, -1, -1, 0},
    {"link-eq-mu-8", 1, 1, 1, 1, 0, 0, 0, 0, 8, -1, -1, -1, 0},
    {"link-cpe-window-64", 1, 1, 1, 1, 0, 0, 0, 0, -1, 64, -1, -1, 0},
    {"link-cpe-window-128", 1, 1, 1, 1, 0, 0, 0, 0, -1, 128, -1, -1, 0},
    {"link-cpe-fine-64", 1, 1, 1, 1, 0, 0, 0, 0, -1, -1, 64, -1, 0},
    {"link-foe-block-12", 1, 1, 1, 1, 0, 0, 0, 0, -1, -1, -1, 12, 0},
    {"link-tr-gains-3", 1, 1, 1, 1, 0, 0, 0, 0, -1, -1, -1, -1, 3},
    {"link-tr-gains-4", 1, 1, 1, 1, 0, 0, 0, 0, -1, -1, -1, -1, 4},
    {"probe-link", 1, 1, 1, 1, 0, 0, 0, 2, -1, -1, -1, -1, 0},
    {"probe-no-rotation", 1, 1, 1, 0, 0, 0, 0, 2, -1, -1, -1, -1, 0},
    {"probe-link-ideal-eq", 1, 1, 1, 1, 0, 0, 1, 2, -1, -1, -1, -1, 0},
    {"probe-link-cpe-window-64", 1, 1, 1, 1, 0, 0, 0, 2, -1, 64, -1, -1, 0},
    {"probe-link-cpe-window-128", 1, 1, 1, 1, 0, 0, 0, 2, -1, 128, -1, -1, 0},
    {"probe-link-cpe-fine-0", 1, 1, 1, 1, 0, 0, 0, 2, -1, -1, 0, -1, 0},
};

int main(int argc, char **argv) {
  long symbols = argc > 1 ? atol(argv[1]) : 400000L;
  int sym_per_clk = argc > 2 ? atoi(argv[2]) : 8;
  uint64_t seed = argc > 3 ? (uint64_t)atoll(argv[3]) : 1;
  const char *only = argc > 4 ? argv[4] : NULL;
  double guess = argc > 5 ? atof(argv[5]) : 17.0;

  static study_t study;
  double penalty = design_zero_forcing(&study, 0.2);
  printf("zero-forcing receiver on the raised-cosine line: %.2f dB behind a matched Nyquist receiver\n",
         penalty);
  printf("nine-tap least-squares filter:");
  for (int j = -4; j <= 4; j++) printf(" %.4f", study.h9[j + EQ_HALF]);
  printf("\n");
  int failed = 0;
  for (size_t i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    if (only && strcmp(cases[i].name, only) != 0 && !(only[0] == '~' && strstr(cases[i].name, only + 1))) continue;
    double db = crossing(&cases[i], sym_per_clk, symbols, seed, guess, &study);
    if (db < 0.0) {
      printf("case %-24s crossing none\n", cases[i].name);
      failed++;
    } else {
      printf("case %-24s crossing %.2f\n", cases[i].name, db);
    }
    fflush(stdout);
  }
  return failed ? 1 : 0;
}
