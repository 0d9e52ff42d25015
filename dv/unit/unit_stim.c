/* Shaped PM-QPSK source for the unit testbenches */
#include "unit_stim.h"

static double raised_cosine(double t, double rolloff)
{
  if (fabs(t) < 1e-12) {
    return 1.0;
  }
  double edge = 2.0 * rolloff * t;
  if (fabs(fabs(edge) - 1.0) < 1e-9) {
    return (M_PI / 4.0) * sin(M_PI * t) / (M_PI * t);
  }
  return sin(M_PI * t) / (M_PI * t) * cos(M_PI * rolloff * t) / (1.0 - edge * edge);
}

void stim_init(stim_t *stim, uint64_t seed)
{
  memset(stim, 0, sizeof(*stim));
  tdr_rng_seed(&stim->rng, seed);
  stim->rolloff = 0.2;
  stim->rms = 128.0;
  stim->noise_rms = 0.0;
  stim->sample_period = 0.5;
  stim->sample_time = 0.0;
  stim->next_symbol = -STIM_SPAN - 2;
  stim_set_jones(stim, 0.0, 0.0);
}

void stim_set_jones(stim_t *stim, double theta, double phi)
{
  double c = cos(theta);
  double s = sin(theta);
  /* [[c, -s e^-j phi], [s e^j phi, c]] as (re, im) */
  stim->jones[0][0][0] = c;
  stim->jones[0][0][1] = 0.0;
  stim->jones[0][1][0] = -s * cos(phi);
  stim->jones[0][1][1] = s * sin(phi);
  stim->jones[1][0][0] = s * cos(phi);
  stim->jones[1][0][1] = s * sin(phi);
  stim->jones[1][1][0] = c;
  stim->jones[1][1][1] = 0.0;
}

void stim_set_ppm(stim_t *stim, double ppm) { stim->sample_period = 0.5 * (1.0 + ppm * 1e-6); }

static void stim_fill(stim_t *stim, double until)
{
  while ((double)stim->next_symbol <= until) {
    int slot = (int)(((stim->next_symbol % STIM_HISTORY) + STIM_HISTORY) % STIM_HISTORY);
    for (int pol = 0; pol < 2; pol++) {
      uint32_t bits = tdr_rng_next(&stim->rng);
      stim->sym[slot][pol][0] = (bits & 1) ? -1.0 : 1.0;
      stim->sym[slot][pol][1] = (bits & 2) ? -1.0 : 1.0;
    }
    stim->next_symbol++;
  }
}

void stim_sample(stim_t *stim, double *x_re, double *x_im, double *y_re, double *y_im)
{
  double t = stim->sample_time;
  double pol[2][2] = {{0.0, 0.0}, {0.0, 0.0}};
  stim_fill(stim, t + STIM_SPAN + 1);

  int64_t first = (int64_t)floor(t) - STIM_SPAN;
  for (int64_t k = first; k <= first + 2 * STIM_SPAN + 1; k++) {
    int slot = (int)(((k % STIM_HISTORY) + STIM_HISTORY) % STIM_HISTORY);
    double weight = raised_cosine(t - (double)k, stim->rolloff);
    for (int p = 0; p < 2; p++) {
      pol[p][0] += weight * stim->sym[slot][p][0];
      pol[p][1] += weight * stim->sym[slot][p][1];
    }
  }

  double out[2][2];
  for (int row = 0; row < 2; row++) {
    out[row][0] = 0.0;
    out[row][1] = 0.0;
    for (int col = 0; col < 2; col++) {
      double jr = stim->jones[row][col][0];
      double ji = stim->jones[row][col][1];
      out[row][0] += jr * pol[col][0] - ji * pol[col][1];
      out[row][1] += jr * pol[col][1] + ji * pol[col][0];
    }
  }

  /* Carrier rotation and noise */
  double c = cos(stim->carrier_phase);
  double s = sin(stim->carrier_phase);
  for (int row = 0; row < 2; row++) {
    double re = out[row][0] * c - out[row][1] * s;
    double im = out[row][0] * s + out[row][1] * c;
    out[row][0] = re * stim->rms + stim->noise_rms * tdr_rng_gauss(&stim->rng);
    out[row][1] = im * stim->rms + stim->noise_rms * tdr_rng_gauss(&stim->rng);
  }
  stim->carrier_phase += stim->phase_step * stim->sample_period;

  *x_re = out[0][0];
  *x_im = out[0][1];
  *y_re = out[1][0];
  *y_im = out[1][1];
  stim->sample_time += stim->sample_period;
}

static tdr_num_t stim_quantize(double value)
{
  return (tdr_num_t)tdr_sat((int64_t)lround(value), TDR_SMP_W);
}

void stim_beat(stim_t *stim, int samples, tdr_smp_beat_t *beat)
{
  memset(beat, 0, sizeof(*beat));
  for (int i = 0; i < samples; i++) {
    double x_re, x_im, y_re, y_im;
    stim_sample(stim, &x_re, &x_im, &y_re, &y_im);
    beat->x[i].re = stim_quantize(x_re);
    beat->x[i].im = stim_quantize(x_im);
    beat->y[i].re = stim_quantize(y_re);
    beat->y[i].im = stim_quantize(y_im);
  }
}
