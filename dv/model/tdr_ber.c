/* AWGN bit error rate of the symbol chain (pal, foe, cpe, det, dif) */
#include <stdio.h>

#include "tdr_model_int.h"

#define BER_WARMUP 40000
#define BER_PHASE 0.5
#define BER_OFFSET 1e-4
#define BER_FOE_BLOCK_LOG2 12

typedef struct {
  uint8_t *bits;
  int64_t count;
} ber_sent_t;

static void ber_point(int quadrant, tdr_cplx_t *point)
{
  static const int sign_re[4] = {1, -1, -1, 1};
  static const int sign_im[4] = {1, 1, -1, -1};
  point->re = (tdr_num_t)(sign_re[quadrant] * TDR_QPSK_AMPLITUDE);
  point->im = (tdr_num_t)(sign_im[quadrant] * TDR_QPSK_AMPLITUDE);
}

/* Gray bit pair (b0, b1) to the quadrant change d */
static int ber_change(int bits) { return (((bits >> 1) & 1) << 1) | (((bits >> 1) ^ bits) & 1); }

/* PM-16-QAM point of quadrant q and inner bits (w0, w1), in units of b */
static void ber_point_16qam(int quadrant, int inner, double *re, double *im)
{
  double a = (inner & 1) ? 3.0 : 1.0;
  double c = (inner & 2) ? 3.0 : 1.0;
  for (int turn = 0; turn < quadrant; turn++) {
    double next_a = -c;
    c = a;
    a = next_a;
  }
  *re = a * TDR_QPSK_AMPLITUDE / sqrt(5.0);
  *im = c * TDR_QPSK_AMPLITUDE / sqrt(5.0);
}

/*
 * Runs PM-QPSK or PM-16-QAM symbols at the equalizer output scale through the
 * chain with a carrier phase and offset and white noise at esn0_db per
 * polarization, and counts bit errors after the warm-up. Returns 0 on success.
 */
int tdr_ber_run(int format, double esn0_db, long symbols, uint64_t seed, int sym_per_clk,
                long *bit_errors, long *bits)
{
  if ((format != TDR_FMT_PM_QPSK && format != TDR_FMT_PM_16QAM) || sym_per_clk < 4 ||
      sym_per_clk > TDR_MAX_SYM_PER_CLK) {
    return 1;
  }
  int qam = format == TDR_FMT_PM_16QAM;
  int bits_per_symbol = qam ? 8 : 4;
  unsigned bit_mask = (1u << bits_per_symbol) - 1u;
  int n = sym_per_clk;
  long beats = (symbols + n - 1) / n;
  tdr_rng_t rng;
  tdr_rng_seed(&rng, seed);

  double es = 2.0 * TDR_QPSK_AMPLITUDE * TDR_QPSK_AMPLITUDE;
  double sigma = sqrt(es / pow(10.0, esn0_db / 10.0) / 2.0);

  ber_sent_t sent = {calloc((size_t)(beats * n), 1), beats * n};
  tdr_pal_t *pal = tdr_pal_new(n);
  tdr_foe_t *foe = tdr_foe_new(n);
  tdr_cpe_t *cpe = tdr_cpe_new(n);
  tdr_det_t *det = tdr_det_new(n);
  tdr_dif_t *dif = tdr_dif_new(n);

  tdr_pend_t pend;
  memset(&pend, 0, sizeof(pend));
  tdr_gen_cfg_default(&pend.cfg);
  pend.format = (tdr_format_t)format;
  pend.cfg.format = (tdr_format_t)format;
  /*
   * A block of 2^12 beats keeps the frequency estimate still enough for these
   * windows. At the reset value of 2^8 beats its jitter costs PM-16-QAM about
   * 0.1 dB more, which leaves too little of the tolerance. Only a third of the
   * 16-QAM points carry the coarse estimate, so that window is longer. The
   * two-stage estimate is taken over the fine window, so it is as long. At
   * the reset fine window of 20 the crossing moves 0.2 dB later.
   */
  pend.cfg.foe.block_log2 = BER_FOE_BLOCK_LOG2;
  if (qam) {
    pend.cfg.cpe.window = 128;
    pend.cfg.cpe.window_fine = 128;
  }
  tdr_link_cfg_t link;
  tdr_link_cfg_default(&link);

  static tdr_pal_in_t pal_in;
  static tdr_pal_out_t pal_out;
  static tdr_foe_in_t foe_in;
  static tdr_foe_out_t foe_out;
  static tdr_cpe_in_t cpe_in;
  static tdr_cpe_out_t cpe_out;
  static tdr_det_in_t det_in;
  static tdr_det_out_t det_out;
  static tdr_dif_in_t dif_in;
  static tdr_dif_out_t dif_out;
  memset(&pal_out, 0, sizeof(pal_out));
  memset(&foe_out, 0, sizeof(foe_out));
  memset(&cpe_out, 0, sizeof(cpe_out));
  memset(&det_out, 0, sizeof(det_out));

  int reference[2] = {0, 0};
  double phase = BER_PHASE;
  int64_t index = 0;
  int64_t received = 0;
  long errors = 0;
  long compared = 0;
  long flush = beats + 200;

  for (long clock = 0; clock < flush; clock++) {
    memset(&pal_in, 0, sizeof(pal_in));
    if (clock < beats) {
      pal_in.data.side.valid = 1;
      pal_in.data.side.acq = TDR_ACQ_UP;
      for (int k = 0; k < n; k++, index++) {
        uint32_t data = tdr_rng_next(&rng) & bit_mask;
        sent.bits[index] = (uint8_t)data;
        for (int pol = 0; pol < 2; pol++) {
          double point_re;
          double point_im;
          if (qam) {
            int field = (int)(data >> (4 * pol));
            reference[pol] = (reference[pol] + ber_change(field & 3)) & 3;
            ber_point_16qam(reference[pol], (field >> 2) & 3, &point_re, &point_im);
          } else {
            tdr_cplx_t point;
            reference[pol] = (reference[pol] + ber_change((int)(data >> (2 * pol)) & 3)) & 3;
            ber_point(reference[pol], &point);
            point_re = point.re;
            point_im = point.im;
          }
          double c = cos(phase);
          double s = sin(phase);
          double re = point_re * c - point_im * s + sigma * tdr_rng_gauss(&rng);
          double im = point_re * s + point_im * c + sigma * tdr_rng_gauss(&rng);
          tdr_cplx_t noisy = {(tdr_num_t)re, (tdr_num_t)im};
          if (pol == 0) {
            pal_in.data.x[k] = noisy;
          } else {
            pal_in.data.y[k] = noisy;
          }
        }
        phase += TDR_TWO_PI * BER_OFFSET;
      }
    }
    pal_in.pend = pend;
    pal_in.pend.force = clock == 0;
    pal_in.link = link;

    /* Each unit takes the output its neighbour showed in this clock */
    foe_in.data = pal_out.data;
    foe_in.pend = pal_in.pend;
    foe_in.link = link;
    foe_in.cpe_freq = cpe_out.freq;
    foe_in.cpe_freq_valid = cpe_out.freq_valid;
    cpe_in.data = foe_out.data;
    memcpy(cpe_in.ramp_x, foe_out.ramp_x, sizeof(cpe_in.ramp_x));
    memcpy(cpe_in.ramp_y, foe_out.ramp_y, sizeof(cpe_in.ramp_y));
    cpe_in.pend = pal_in.pend;
    cpe_in.link = link;
    det_in.data = cpe_out.data;
    det_in.pend = pal_in.pend;
    dif_in.data = det_out.data;
    dif_in.pend = pal_in.pend;

    tdr_dif_step(dif, &dif_in, &dif_out);
    tdr_det_step(det, &det_in, &det_out);
    tdr_cpe_step(cpe, &cpe_in, &cpe_out);
    tdr_foe_step(foe, &foe_in, &foe_out);
    tdr_pal_step(pal, &pal_in, &pal_out);

    if (dif_out.axis.tvalid) {
      for (int k = 0; k < n; k++, received++) {
        if (received < BER_WARMUP || received >= sent.count) {
          continue;
        }
        unsigned diff = (dif_out.axis.tdata[k] ^ sent.bits[received]) & bit_mask;
        errors += __builtin_popcount(diff);
        compared += bits_per_symbol;
      }
    }
  }

  tdr_pal_free(pal);
  tdr_foe_free(foe);
  tdr_cpe_free(cpe);
  tdr_det_free(det);
  tdr_dif_free(dif);
  free(sent.bits);
  *bit_errors = errors;
  *bits = compared;
  return received >= sent.count ? 0 : 2;
}
