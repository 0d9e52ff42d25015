/* Double-precision overlap-save reference, sharing no code with the model */
#include "cdc_reference.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

/* Roots of unity of the last size asked for, exp(-2 pi j m / n) */
static double complex *roots;
static int roots_size;

void cdc_ref_dft(const double complex *in, double complex *out, int n, int sign)
{
  if (roots_size != n) {
    free(roots);
    roots = malloc((size_t)n * sizeof(*roots));
    if (!roots) abort();
    for (int m = 0; m < n; m++) {
      roots[m] = cexp(-2.0 * M_PI * I * (double)m / n);
    }
    roots_size = n;
  }
  for (int k = 0; k < n; k++) {
    double complex sum = 0.0;
    for (int m = 0; m < n; m++) {
      /* Reduce the product first so that the angle stays exact */
      long turn = ((long)k * m) % n;
      sum += in[m] * (sign < 0 ? roots[turn] : conj(roots[turn]));
    }
    out[k] = sum;
  }
}

void cdc_ref_block(int n, const double complex *previous, const double complex *current,
                   const double complex *coefficients, double complex *out)
{
  int size = 4 * n;
  double complex *block = malloc((size_t)size * sizeof(*block));
  double complex *bins = malloc((size_t)size * sizeof(*bins));
  if (!block || !bins) abort();
  memcpy(block, previous, (size_t)(2 * n) * sizeof(*block));
  memcpy(block + 2 * n, current, (size_t)(2 * n) * sizeof(*block));
  cdc_ref_dft(block, bins, size, -1);
  for (int k = 0; k < size; k++) {
    bins[k] *= coefficients[k];
  }
  cdc_ref_dft(bins, block, size, 1);
  for (int j = 0; j < 2 * n; j++) {
    out[j] = block[2 * n + j] / size;
  }
  free(block);
  free(bins);
}

void cdc_ref_ideal(int n, double k, double delay, double complex *coefficients)
{
  int size = 4 * n;
  for (int bin = 0; bin < size; bin++) {
    int signed_bin = bin < size / 2 ? bin : bin - size;
    /* Two samples per symbol: bin b is b * 2 / size cycles per symbol */
    double f = 2.0 * signed_bin / size;
    coefficients[bin] = cexp(-I * M_PI * (k * f * f + f * delay));
  }
}

void cdc_ref_impulse(int n, const double complex *coefficients, int at, int length, double complex *out)
{
  int beat = 2 * n;
  int beats = (length + beat - 1) / beat;
  double complex *input = calloc((size_t)(beats + 1) * beat, sizeof(*input));
  double complex *kept = malloc((size_t)beat * sizeof(*kept));
  if (!input || !kept) abort();
  /* Sample at of beat 1 on, beat 0 being the one before the first output */
  if (at >= 0 && at < beats * beat) {
    input[beat + at] = 1.0;
  }
  for (int b = 0; b < beats; b++) {
    cdc_ref_block(n, input + b * beat, input + (b + 1) * beat, coefficients, kept);
    for (int j = 0; j < beat && b * beat + j < length; j++) {
      out[b * beat + j] = kept[j];
    }
  }
  free(input);
  free(kept);
}
