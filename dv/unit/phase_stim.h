/* PM-16-QAM symbols with a Wiener carrier phase and AWGN, and the phase-error statistics */
#ifndef PHASE_STIM_H
#define PHASE_STIM_H

#include "tdr_model_int.h"

#define PHASE_RING 16384

typedef struct {
  tdr_rng_t rng;
  double noise_sigma;
  double step_sigma;
  double common;
  double offset[2];
  /* 128-SP-QAM: y completes even D4 parity */
  int even_parity;
  /* Extra phase of y alone, radians */
  double y_turn;
  /* Applied phase in radians by position, per polarization */
  double applied[2][PHASE_RING];
  int64_t position;
} phase_stim_t;

typedef struct {
  double sum;
  double sum2;
  long count;
} phase_stats_t;

/* linewidth is the linewidth-symbol-time product */
void phase_stim_init(phase_stim_t *stim, uint64_t seed, double esn0_db, double linewidth);
/* Hold the carrier of both polarizations at angle, with no phase noise */
void phase_stim_hold(phase_stim_t *stim, double angle);
/* Next symbol of x and y, exact values at the symbol scale of the equalizer output */
void phase_stim_symbol(phase_stim_t *stim, double x[2], double y[2]);
double phase_stim_applied(const phase_stim_t *stim, int pol, int64_t position);
/* Round and saturate to sym_t */
int phase_stim_quantize(double value);

/* Error of an estimate in 2^16 per turn against the applied phase, modulo pi/2 */
void phase_stats_add(phase_stats_t *stats, uint16_t estimate, double applied);
double phase_stats_std(const phase_stats_t *stats);
double phase_stats_mean(const phase_stats_t *stats);

#endif
