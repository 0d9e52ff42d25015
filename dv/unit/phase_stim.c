/* PM-16-QAM phase stimulus and phase-error statistics */
#include "phase_stim.h"

#define PHASE_LEVEL 114.49017427860013

void phase_stim_init(phase_stim_t *stim, uint64_t seed, double esn0_db, double linewidth)
{
  memset(stim, 0, sizeof(*stim));
  tdr_rng_seed(&stim->rng, seed * 2654435761u + 17u);
  /* Mean power per polarization is 131072 */
  stim->noise_sigma = sqrt(131072.0 / (2.0 * pow(10.0, esn0_db / 10.0)));
  stim->step_sigma = sqrt(TDR_TWO_PI * linewidth);
  stim->common = TDR_TWO_PI * tdr_rng_uniform(&stim->rng);
  stim->offset[0] = TDR_TWO_PI * tdr_rng_uniform(&stim->rng);
  stim->offset[1] = TDR_TWO_PI * tdr_rng_uniform(&stim->rng);
}

void phase_stim_hold(phase_stim_t *stim, double angle)
{
  stim->step_sigma = 0.0;
  stim->common = angle;
  stim->offset[0] = 0.0;
  stim->offset[1] = 0.0;
}

static double phase_level(uint32_t bits) { return ((bits & 2) ? 3.0 : 1.0) * ((bits & 1) ? -1.0 : 1.0) * PHASE_LEVEL; }

void phase_stim_symbol(phase_stim_t *stim, double x[2], double y[2])
{
  stim->common += stim->step_sigma * tdr_rng_gauss(&stim->rng);
  int slot = (int)(stim->position % PHASE_RING);
  int parity = 0;
  for (int pol = 0; pol < 2; pol++) {
    double *out = pol == 0 ? x : y;
    uint32_t bits = tdr_rng_next(&stim->rng) & 15u;
    /* Parity of a level is its sign bit XOR its magnitude bit */
    if (stim->even_parity && pol == 1) {
      int rest = ((bits ^ (bits >> 1)) & 1) ^ (((bits >> 2) ^ (bits >> 3)) & 1);
      if ((parity ^ rest) != 0) {
        bits ^= 8u;
      }
    }
    parity = ((bits ^ (bits >> 1)) & 1) ^ (((bits >> 2) ^ (bits >> 3)) & 1);
    double re = phase_level(bits);
    double im = phase_level(bits >> 2);
    double phase = stim->common + stim->offset[pol] + (pol == 1 ? stim->y_turn : 0.0);
    double c = cos(phase);
    double s = sin(phase);
    out[0] = re * c - im * s + stim->noise_sigma * tdr_rng_gauss(&stim->rng);
    out[1] = re * s + im * c + stim->noise_sigma * tdr_rng_gauss(&stim->rng);
    stim->applied[pol][slot] = phase;
  }
  stim->position++;
}

double phase_stim_applied(const phase_stim_t *stim, int pol, int64_t position)
{
  return stim->applied[pol][position % PHASE_RING];
}

int phase_stim_quantize(double value)
{
  long rounded = lround(value);
  return (int)(rounded > 2047 ? 2047 : (rounded < -2048 ? -2048 : rounded));
}

void phase_stats_add(phase_stats_t *stats, uint16_t estimate, double applied)
{
  double quarter = TDR_TWO_PI / 4.0;
  double error = fmod(TDR_TWO_PI * estimate / 65536.0 - applied, quarter);
  if (error >= quarter / 2.0) {
    error -= quarter;
  } else if (error < -quarter / 2.0) {
    error += quarter;
  }
  stats->sum += error;
  stats->sum2 += error * error;
  stats->count++;
}

double phase_stats_mean(const phase_stats_t *stats)
{
  return stats->count > 0 ? stats->sum / (double)stats->count : 0.0;
}

double phase_stats_std(const phase_stats_t *stats)
{
  if (stats->count < 2) {
    return 0.0;
  }
  double mean = phase_stats_mean(stats);
  double variance = stats->sum2 / (double)stats->count - mean * mean;
  return variance > 0.0 ? sqrt(variance) : 0.0;
}
