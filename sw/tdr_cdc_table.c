/* Coefficient table of the chromatic-dispersion equalizer (tdr_cdc) */
#include "tdr_cdc_table.h"

#include <math.h>

#define LIGHT_SPEED 299792458.0
/* Largest carrier offset either way, in symbol rates */
#define CARRIER_MARGIN 0.098

/* Reach per size in percent of the reach without margin, N = 4 to 64, from the model at roll-off 0.2 */
static const int reach_percent[] = {58, 72, 83, 90, 95};

static int size_index(int sym_per_clk)
{
  int index = 0;
  for (int size = 4; size <= 64; size *= 2, index++) {
    if (size == sym_per_clk) {
      return index;
    }
  }
  return -1;
}

int tdr_cdc_table(double dispersion_ps_nm, double symbol_rate, double wavelength, double rolloff,
                  int sym_per_clk, tdr_cdc_coef_t *table)
{
  if (size_index(sym_per_clk) < 0) {
    return -1;
  }
  int bins = 4 * sym_per_clk;
  double sample_rate = 2.0 * symbol_rate;
  double dispersion = dispersion_ps_nm * 1e-3;
  double b = M_PI * wavelength * wavelength * dispersion * sample_rate * sample_rate / LIGHT_SPEED;
  double edge = (1.0 + rolloff) / 4.0 + CARRIER_MARGIN / 2.0;

  for (int k = 0; k < bins; k++) {
    double nu = k < bins / 2 ? (double)k / bins : (double)k / bins - 1.0;
    double a = fabs(nu);
    /* Out of band the group delay runs back linearly to the centre, which it reaches at half the sample rate */
    double q = a <= edge ? nu * nu : edge / 2.0 - edge * (0.5 - a) * (0.5 - a) / (0.5 - edge);
    double theta = -M_PI * k / 2.0 - b * q;
    table[k].re = (int16_t)round(TDR_CDC_COEF_ONE * cos(theta));
    table[k].im = (int16_t)round(TDR_CDC_COEF_ONE * sin(theta));
  }
  return bins;
}

double tdr_cdc_reach_ps_nm(int sym_per_clk, double symbol_rate, double wavelength, double rolloff)
{
  int index = size_index(sym_per_clk);
  if (index < 0) {
    return 0.0;
  }
  double seconds_per_metre = sym_per_clk * LIGHT_SPEED /
                             (wavelength * wavelength * symbol_rate * symbol_rate * (1.0 + 2.0 * CARRIER_MARGIN + rolloff));
  return seconds_per_metre * 1e3 * reach_percent[index] / 100.0;
}
