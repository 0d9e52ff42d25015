/* Coefficient table of the chromatic-dispersion equalizer (tdr_cdc) */
#ifndef TDR_CDC_TABLE_H
#define TDR_CDC_TABLE_H

#include <stdint.h>

#define TDR_CDC_TABLE_MAX_BINS 256
#define TDR_CDC_COEF_ONE 16384

typedef struct {
  int16_t re;
  int16_t im;
} tdr_cdc_coef_t;

/*
 * Fills the 4 * sym_per_clk bins for an accumulated dispersion in ps/nm at a
 * symbol rate in Bd, a carrier wavelength in m and a transmit roll-off.
 * Returns the number of bins, or -1 for a size the unit does not have.
 */
int tdr_cdc_table(double dispersion_ps_nm, double symbol_rate, double wavelength, double rolloff,
                  int sym_per_clk, tdr_cdc_coef_t *table);

/*
 * Largest accumulated dispersion in ps/nm at which every output lane keeps
 * 30 dB of signal over the wrapped residue, for a signal at a carrier offset
 * of up to 0.098 symbol rates either way. It is a fixed fraction per size of
 * the dispersion whose delay spread over the band and the offsets is N
 * symbols, rounded down to a whole percent from the model's figures at
 * roll-off 0.2. Returns 0 for a size the unit does not have.
 */
double tdr_cdc_reach_ps_nm(int sym_per_clk, double symbol_rate, double wavelength, double rolloff);

#endif
