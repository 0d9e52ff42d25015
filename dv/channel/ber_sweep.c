/*
 * BER crossing of the chain model over the link model. Built once against
 * the fixed-point model and once against the double model, so the two
 * crossings can be compared; the RTL matches the fixed-point build beat for
 * beat in the top-level runs.
 */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tdr_channel.h"
#include "tdr_model.h"

#define TARGET_BER 3.8e-3
#define LINK_TIMEOUT_SYMBOLS 1000000L

typedef struct {
  int sym_per_clk;
  int format;
  uint32_t frame_len;
  int pol_delay;
  long symbols;
  uint64_t seed;
} sweep_t;

/* BER of one point, or a negative value if the link never came up */
static double run_point(const sweep_t *sweep, double esn0_db, double *bits_out) {
  chan_tx_t *tx = calloc(1, sizeof(*tx));
  chan_line_t *line = calloc(1, sizeof(*line));
  chan_framer_t *framer = calloc(1, sizeof(*framer));
  if (!tx || !line || !framer) exit(2);
  if (chan_tx_init(tx, sweep->seed, sweep->format, sweep->frame_len, sweep->pol_delay) != 0) exit(2);

  /* Impairments of the live-traffic use case */
  chan_line_init(line, tx, sweep->seed);
  chan_rng_t draw;
  chan_rng_seed(&draw, sweep->seed * 7 + 3);
  line->esn0_db = esn0_db;
  line->carrier_offset = (chan_rng_uniform(&draw) < 0.5 ? -1.0 : 1.0) * 0.078;
  line->rate_ppm = (chan_rng_uniform(&draw) < 0.5 ? -1.0 : 1.0) * 50.0;
  line->linewidth = 1e-5;
  line->start_phase = chan_rng_uniform(&draw);
  chan_line_random_jones(line);
  chan_line_update(line);

  /* The timing loop shifts and the frequency estimator block depend on N,
     so the reset values of this build are taken, as in the top-level runs */
  tdr_model_cfg_t cfg;
  tdr_gen_cfg_reset(&cfg.gen, sweep->sym_per_clk);
  tdr_link_cfg_default(&cfg.link);
  /* The reset flip timeout is in clocks. Hold the same number of symbols at
     every N, so that a wrong first assignment flips within the bring-up
     limit of 10^6 symbols above N = 8 as well. */
  cfg.link.flip_timeout = cfg.link.flip_timeout * 8u / (unsigned)sweep->sym_per_clk;
  cfg.gen.format = (tdr_format_t)sweep->format;
  cfg.gen.frame_len = sweep->frame_len;
  cfg.link.pol_delay = (unsigned)sweep->pol_delay;
  chan_framer_init(framer, sweep->sym_per_clk, (int)cfg.link.report_delay, tx);

  tdr_model_t *model = tdr_model_new(sweep->sym_per_clk, &cfg);
  if (!model) exit(2);
  tdr_model_ctl_t ctl;
  memset(&ctl, 0, sizeof(ctl));
  ctl.shadow = cfg.gen;
  ctl.link = cfg.link;

  tdr_model_out_t out;
  memset(&out, 0, sizeof(out));
  out.synth_word = 1u << 23;
  int8_t adc[4][CHAN_MAX_SAMPLES];
  long n = sweep->sym_per_clk;
  long up_at = -1;
  long settle = 4L * (long)sweep->frame_len / n;
  long measure_beats = (sweep->symbols + n - 1) / n;
  double ber = -1.0;

  for (long cycle = 0;; cycle++) {
    chan_framer_beat(framer, (uint64_t)cycle, out.axis.tvalid, out.axis.tdata, out.axis.tuser);
    if (up_at < 0 && out.axis.tvalid && !(out.axis.tuser & CHAN_USER_NOT_LOCKED)) up_at = cycle;
    if (up_at < 0 && cycle * n > LINK_TIMEOUT_SYMBOLS) break;
    if (up_at >= 0 && cycle == up_at + settle) chan_framer_reset_counts(framer);
    if (up_at >= 0 && cycle == up_at + settle + measure_beats) {
      ber = framer->bits ? (double)framer->bit_errors / (double)framer->bits : 1.0;
      *bits_out = (double)framer->bits;
      break;
    }

    uint16_t number = 0;
    int lane = 0;
    ctl.frame_valid = chan_framer_report(framer, (uint64_t)cycle, &number, &lane);
    ctl.frame_number = number;
    ctl.frame_lane = lane;
    chan_line_beat(line, (int)n, out.synth_word, out.lo_offset, adc);
    tdr_model_set_ctl(model, &ctl);
    tdr_model_step(model, (const int8_t(*)[TDR_MAX_SAMPLES])adc, &out);
  }

  tdr_model_free(model);
  chan_tx_free(tx);
  free(tx);
  free(line);
  free(framer);
  return ber;
}

int main(int argc, char **argv) {
  if (argc < 4) {
    fprintf(stderr, "usage: %s FORMAT START_DB STOP_DB [SYMBOLS [SYM_PER_CLK [SEED]]]\n", argv[0]);
    return 2;
  }
  sweep_t sweep = {8, atoi(argv[1]), 0, 0, 1000000L, 1};
  double start = atof(argv[2]);
  double stop = atof(argv[3]);
  if (argc > 4) sweep.symbols = atol(argv[4]);
  if (argc > 5) sweep.sym_per_clk = atoi(argv[5]);
  if (argc > 6) sweep.seed = (uint64_t)atoll(argv[6]);
  /* Above N = 8 the frame must span the report delay and the pipeline, as
     in the top-level runs, so that every framer report can be placed */
  {
    tdr_link_cfg_t link;
    tdr_link_cfg_default(&link);
    long n = sweep.sym_per_clk;
    long least = n * ((long)link.report_delay + tdr_total_latency(sweep.sym_per_clk) + 4);
    sweep.frame_len = n <= 8 ? 2048 : (int)(1024 * ((least + 1023) / 1024));
  }
  sweep.pol_delay = sweep.format == CHAN_PS_QPSK ? 16 : 0;

  tdr_gen_cfg_t loop;
  tdr_gen_cfg_reset(&loop, sweep.sym_per_clk);
  printf("format %d N %d kp_shift %u ki_shift %u kc_shift %u foe_block_log2 %u\n", sweep.format,
         sweep.sym_per_clk, loop.tr.kp_shift, loop.tr.ki_shift, loop.tr.kc_shift, loop.foe.block_log2);

  /*
   * A wide range is bracketed first, down from the top in 1 dB steps on a
   * tenth of the symbols, because every point costs a link bring-up and a
   * link that does not come up costs its whole timeout. The 0.1 dB walk
   * then starts at the highest whole step above the target.
   */
  if (stop - start > 1.0) {
    sweep_t quick = sweep;
    quick.symbols = sweep.symbols / 10 > 20000 ? sweep.symbols / 10 : 20000;
    double above = start;
    for (double esn0 = stop; esn0 >= start - 1e-9; esn0 -= 1.0) {
      double bits = 0.0;
      double ber = run_point(&quick, esn0, &bits);
      if (ber < 0.0)
        printf("format %d bracket %.1f no link within %ld symbols\n", sweep.format, esn0, LINK_TIMEOUT_SYMBOLS);
      else
        printf("format %d bracket %.1f ber %.4e bits %.0f\n", sweep.format, esn0, ber, bits);
      fflush(stdout);
      if (ber < 0.0 || ber > TARGET_BER) {
        above = esn0;
        break;
      }
    }
    start = above;
  }

  /*
   * Walk up in 0.1 dB steps and interpolate log BER at the target. A point
   * whose link does not come up counts as above the target. When the first
   * point below the target follows such a point there is nothing to
   * interpolate from, so that point itself is taken, which overstates the
   * crossing by less than 0.1 dB.
   */
  double previous_db = 0.0;
  double previous_ber = -1.0;
  int previous_up = 0;
  int steps = (int)lround((stop - start) * 10.0);
  for (int step = 0; step <= steps; step++) {
    double esn0 = start + 0.1 * step;
    double bits = 0.0;
    double ber = run_point(&sweep, esn0, &bits);
    if (ber < 0.0) {
      printf("format %d esn0 %.1f no link within %ld symbols\n", sweep.format, esn0, LINK_TIMEOUT_SYMBOLS);
      fflush(stdout);
      previous_db = esn0;
      previous_up = 0;
      continue;
    }
    printf("format %d esn0 %.1f ber %.4e bits %.0f\n", sweep.format, esn0, ber, bits);
    fflush(stdout);
    if (ber <= TARGET_BER && step == 0) {
      printf("format %d crossing none: BER is already below the target at %.1f dB\n", sweep.format, esn0);
      return 1;
    }
    if (ber <= TARGET_BER && !previous_up) {
      printf("format %d crossing %.2f (first point below the target, no link at %.1f dB)\n", sweep.format,
             esn0, previous_db);
      return 0;
    }
    if (ber <= TARGET_BER && previous_ber > TARGET_BER) {
      double low = log10(previous_ber);
      double high = log10(ber > 0.0 ? ber : 1e-9);
      double crossing = previous_db + 0.1 * (low - log10(TARGET_BER)) / (low - high);
      printf("format %d crossing %.2f\n", sweep.format, crossing);
      return 0;
    }
    previous_db = esn0;
    previous_ber = ber;
    previous_up = 1;
  }
  printf("format %d crossing none: BER stays above the target or the link stays down up to %.1f dB\n",
         sweep.format, stop);
  return 1;
}
