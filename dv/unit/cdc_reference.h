/* Double-precision overlap-save reference for the tdr_cdc unit testbench */
#ifndef CDC_REFERENCE_H
#define CDC_REFERENCE_H

#include <complex.h>

/* Plain DFT of n points: out[k] = sum_m in[m] exp(sign * 2 pi j k m / n), unscaled */
void cdc_ref_dft(const double complex *in, double complex *out, int n, int sign);

/*
 * One overlap-save step at symbols per clock n: the 4n-point block of the
 * previous and the current beat (2n samples each, earliest first), each bin
 * multiplied by its coefficient, transformed back, and the last 2n samples
 * kept.
 */
void cdc_ref_block(int n, const double complex *previous, const double complex *current,
                   const double complex *coefficients, double complex *out);

/*
 * Ideal coefficients of the 4n bins for a fiber of k symbols of group delay
 * per symbol rate (tau(f) = -k f), with a delay of delay samples: the
 * inverse exp(-j pi k f^2) times exp(-j 2 pi f delay / 2), f the bin's
 * frequency in cycles per symbol, from -1 (bin 2n) up to 1.
 */
void cdc_ref_ideal(int n, double k, double delay, double complex *coefficients);

/* Response of the steady state to a unit sample at input position at, over output samples 0 to length - 1 */
void cdc_ref_impulse(int n, const double complex *coefficients, int at, int length, double complex *out);

#endif
