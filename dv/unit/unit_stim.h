/* Stimulus for the unit testbenches: shaped dual-polarization signal at T/2 */
#ifndef UNIT_STIM_H
#define UNIT_STIM_H

#include "tdr_model_int.h"

#define STIM_SPAN 10
#define STIM_HISTORY (2 * STIM_SPAN + 4)

typedef struct {
  tdr_rng_t rng;

  /* Settings, times in symbol periods */
  double rolloff;
  double rms;
  double noise_rms;
  double sample_period;
  double sample_time;
  double phase_step;
  double jones[2][2][2];

  /* Transmitted symbols, a ring indexed by symbol number */
  double sym[STIM_HISTORY][2][2];
  int64_t next_symbol;
  double carrier_phase;
} stim_t;

void stim_init(stim_t *stim, uint64_t seed);
/* Rotation by theta between the polarizations and phi between x and y */
void stim_set_jones(stim_t *stim, double theta, double phi);
/* Symbol-rate offset of the sampling clock in ppm */
void stim_set_ppm(stim_t *stim, double ppm);
/* One complex sample per polarization at the current sampling instant */
void stim_sample(stim_t *stim, double *x_re, double *x_im, double *y_re, double *y_im);
/* A beat of samples quantized to smp_t */
void stim_beat(stim_t *stim, int samples, tdr_smp_beat_t *beat);

#endif
