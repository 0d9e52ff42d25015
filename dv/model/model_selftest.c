/* Worked examples of the formats, rotator and interpolator, and checks of the model itself */
#include <stdio.h>

#include "tdr_model_int.h"

/* The register header spells the tap count its own way */
#undef TDR_TAPS
#include "tdr_regs.h"

static int passed;
static int failed;

static void check(int condition, const char *what, long seen, long expected)
{
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: %ld, expected %ld\n", what, seen, expected);
  }
}

static void check_rotate(void)
{
  tdr_cplx_t in = {256, 0};
  tdr_cplx_t out = tdr_rotate(in, 0x2000);
  check(out.re == 181, "rotate (256,0) by 0x2000, re", (long)out.re, 181);
  check(out.im == -181, "rotate (256,0) by 0x2000, im", (long)out.im, -181);
  tdr_cplx_t same = tdr_rotate(in, 0);
  check(same.re == 256, "rotate by 0 keeps re (c(0) = 16383)", (long)same.re, 256);
}

static void check_weights(void)
{
  static const int half[4] = {-1024, 9216, 9216, -1024};
  for (int i = 0; i < 4; i++) {
    check(tdr_lagrange_weight(i, 32, 64) == half[i], "Lagrange weight at u = 32 of 64",
          tdr_lagrange_weight(i, 32, 64), half[i]);
    check(tdr_lagrange_weight(i, 0, 128) == (i == 1 ? 16384 : 0), "Lagrange weight at u = 0",
          tdr_lagrange_weight(i, 0, 128), i == 1 ? 16384 : 0);
  }
  for (int u = 0; u < 128; u++) {
    int sum = 0;
    for (int i = 0; i < 4; i++) {
      sum += tdr_lagrange_weight(i, u, 128);
    }
    check(sum >= 16382 && sum <= 16386, "Lagrange weights sum to one", sum, 16384);
  }
}

static void check_fourth_power(void)
{
  tdr_cplx_t point = {256, 256};
  tdr_cplx_t v = tdr_fourth_power(point);
  check(v.re == -256 && v.im == 0, "fourth power of (256, 256)", (long)v.re, -256);
  long angle = (long)tdr_cordic_angle(300000, 300000);
  check(angle >= 8190 && angle <= 8194, "CORDIC angle of (300000, 300000)", angle, 8192);
  angle = (long)tdr_cordic_angle(-500000, 0);
  check(angle >= 32766 && angle <= 32770, "CORDIC angle of (-500000, 0)", angle, 32768);
  angle = (long)tdr_cordic_angle(0, -500000);
  check(angle >= 49150 && angle <= 49154, "CORDIC angle of (0, -500000)", angle, 49152);
}

/* det label of a point given by quadrant and magnitude bits */
static uint8_t label_of(int qx, int qy, int mx_re, int mx_im, int my_re, int my_im)
{
  static const int sign_re[4] = {0, 1, 1, 0};
  static const int sign_im[4] = {0, 0, 1, 1};
  return (uint8_t)(sign_re[qx] | (sign_im[qx] << 1) | (mx_re << 2) | (mx_im << 3) |
                   (sign_re[qy] << 4) | (sign_im[qy] << 5) | (my_re << 6) | (my_im << 7));
}

static void check_formats(void)
{
  /* PM-QPSK example from reset: bytes 0x6, 0xF, 0x0, 0x9 */
  static const int qpsk_q[4][2] = {{3, 1}, {1, 3}, {1, 3}, {2, 2}};
  static const int qpsk_byte[4] = {0x6, 0xF, 0x0, 0x9};
  int rx = 0;
  int ry = 0;
  for (int i = 0; i < 4; i++) {
    uint8_t label = label_of(qpsk_q[i][0], qpsk_q[i][1], 0, 0, 0, 0);
    int byte = tdr_dif_demap(TDR_FMT_PM_QPSK, label, rx, ry);
    check(byte == qpsk_byte[i], "PM-QPSK example byte", byte, qpsk_byte[i]);
    rx = qpsk_q[i][0];
    ry = qpsk_q[i][1];
  }

  /* PM-16-QAM example, points in units of b */
  static const int qam_point[4][4] = {{1, 1, 1, 1}, {-3, 3, 1, -1}, {-1, 3, -3, -3}, {3, -1, 1, -1}};
  static const int qam_byte[4] = {0x00, 0x2D, 0xE4, 0x1B};
  tdr_det_t *det = tdr_det_new(4);
  tdr_det_in_t in;
  tdr_det_out_t out;
  memset(&in, 0, sizeof(in));
  in.pend.format = TDR_FMT_PM_16QAM;
  in.pend.force = 1;
  in.data.side.valid = 1;
  for (int k = 0; k < 4; k++) {
    in.data.x[k].re = (tdr_num_t)(qam_point[k][0] * 114);
    in.data.x[k].im = (tdr_num_t)(qam_point[k][1] * 114);
    in.data.y[k].re = (tdr_num_t)(qam_point[k][2] * 114);
    in.data.y[k].im = (tdr_num_t)(qam_point[k][3] * 114);
  }
  for (int clock = 0; clock < tdr_det_latency(4); clock++) {
    tdr_det_step(det, &in, &out);
    in.pend.force = 0;
    in.data.side.valid = 0;
  }
  rx = 0;
  ry = 0;
  for (int k = 0; k < 4; k++) {
    uint8_t label = out.data.label[k];
    int byte = tdr_dif_demap(TDR_FMT_PM_16QAM, label, rx, ry);
    check(byte == qam_byte[k], "PM-16-QAM example byte", byte, qam_byte[k]);
    rx = (((label >> 1) & 1) << 1) | ((label ^ (label >> 1)) & 1);
    ry = (((label >> 5) & 1) << 1) | (((label >> 4) ^ (label >> 5)) & 1);
  }
  tdr_det_free(det);

  /* dif example: label 0x2B after quadrants (1, 2) gives 0x19 */
  int byte = tdr_dif_demap(TDR_FMT_PM_16QAM, 0x2B, 1, 2);
  check(byte == 0x19, "dif example byte", byte, 0x19);

  /* PS-QPSK example from reset: bytes 0x4, 0x3, 0x5, 0x0 */
  static const int ps_q[4][2] = {{0, 2}, {2, 0}, {3, 3}, {3, 3}};
  static const int ps_byte[4] = {0x4, 0x3, 0x5, 0x0};
  rx = 0;
  ry = 0;
  for (int i = 0; i < 4; i++) {
    uint8_t label = label_of(ps_q[i][0], ps_q[i][1], 0, 0, 0, 0);
    byte = tdr_dif_demap(TDR_FMT_PS_QPSK, label, rx, ry);
    check(byte == ps_byte[i], "PS-QPSK example byte", byte, ps_byte[i]);
    rx = ps_q[i][0];
    ry = ps_q[i][1];
  }
}

/* CMA on a rotated PM-QPSK channel converges and keeps the constellation */
static void check_eq_converges(void)
{
  int n = 8;
  tdr_eq_t *eq = tdr_eq_new(n);
  static tdr_eq_in_t in;
  static tdr_eq_out_t out;
  tdr_rng_t rng;
  tdr_rng_seed(&rng, 3);
  memset(&in, 0, sizeof(in));
  tdr_gen_cfg_default(&in.pend.cfg);
  in.pend.format = TDR_FMT_PM_QPSK;
  in.pend.cfg.eq.mu_shift = 5;
  double theta = 0.6;
  int converged = 0;
  for (int clock = 0; clock < 6000; clock++) {
    in.pend.force = clock == 0;
    in.side.valid = 1;
    in.side.acq = clock < 10 ? TDR_ACQ_TIMING : TDR_ACQ_EQUALIZE;
    for (int j = 0; j < 2 * n; j++) {
      double x_re = (j & 1) ? 0 : ((tdr_rng_next(&rng) & 1) ? 128 : -128);
      double x_im = (j & 1) ? 0 : ((tdr_rng_next(&rng) & 1) ? 128 : -128);
      double y_re = (j & 1) ? 0 : ((tdr_rng_next(&rng) & 1) ? 128 : -128);
      double y_im = (j & 1) ? 0 : ((tdr_rng_next(&rng) & 1) ? 128 : -128);
      in.data.x[j].re = (tdr_num_t)lround(cos(theta) * x_re - sin(theta) * y_re);
      in.data.x[j].im = (tdr_num_t)lround(cos(theta) * x_im - sin(theta) * y_im);
      in.data.y[j].re = (tdr_num_t)lround(sin(theta) * x_re + cos(theta) * y_re);
      in.data.y[j].im = (tdr_num_t)lround(sin(theta) * x_im + cos(theta) * y_im);
    }
    tdr_eq_step(eq, &in, &out);
    converged |= out.converged;
  }
  check(converged, "eq CMA converges on a rotated channel", converged, 1);
  long spread = 0;
  for (int k = 0; k < n; k++) {
    long magnitude = labs((long)out.data.x[k].re) + labs((long)out.data.x[k].im);
    spread = magnitude > spread ? labs(magnitude - 512) : spread;
  }
  check(spread < 80, "eq output near |re| + |im| = 512", spread, 0);
  tdr_eq_free(eq);
}

/*
 * A clear in clock c0 drops every beat inside a unit. Every clock carries a
 * valid beat with lane 0 erased. The beats that entered in c0 - L + 1 to c0
 * must leave invalid with no erasure, and the ones around them valid.
 */
typedef struct {
  int latency;
  int seen_valid[512];
  uint64_t seen_erase[512];
} drop_probe_t;

static void drop_probe_check(const drop_probe_t *probe, const char *unit, int clear_clock)
{
  char what[80];
  int wrong = 0;
  for (int clock = clear_clock - 2; clock <= clear_clock + probe->latency + 2; clock++) {
    int entered = clock - probe->latency;
    int dropped = entered > clear_clock - probe->latency && entered <= clear_clock;
    int expected = !dropped;
    if (probe->seen_valid[clock] != expected || (dropped && probe->seen_erase[clock] != 0)) {
      wrong++;
    }
  }
  snprintf(what, sizeof(what), "%s drops the beats inside it at a clear", unit);
  check(wrong == 0, what, wrong, 0);
}

static void check_clear_drops(void)
{
  int n = 8;
  int clear_clock = 200;
  int clocks = 400;
  tdr_pend_t pend;
  memset(&pend, 0, sizeof(pend));
  tdr_gen_cfg_default(&pend.cfg);
  pend.format = TDR_FMT_PM_QPSK;
  tdr_link_cfg_t link;
  tdr_link_cfg_default(&link);
  tdr_side_t side;
  tdr_side_clear(&side);
  side.valid = 1;
  side.acq = TDR_ACQ_UP;
  drop_probe_t probe;

  tdr_eq_t *eq = tdr_eq_new(n);
  static tdr_eq_in_t eq_in;
  static tdr_eq_out_t eq_out;
  memset(&eq_in, 0, sizeof(eq_in));
  memset(&probe, 0, sizeof(probe));
  probe.latency = tdr_eq_latency(n);
  eq_in.pend = pend;
  eq_in.side = side;
  eq_in.erase = 1;
  for (int clock = 0; clock < clocks; clock++) {
    eq_in.pend.force = clock == 0;
    eq_in.clear = clock == clear_clock;
    tdr_eq_step(eq, &eq_in, &eq_out);
    probe.seen_valid[clock + 1] = eq_out.data.side.valid;
    probe.seen_erase[clock + 1] = eq_out.data.erase;
  }
  drop_probe_check(&probe, "eq", clear_clock);
  tdr_eq_free(eq);

  tdr_pal_t *pal = tdr_pal_new(n);
  static tdr_pal_in_t pal_in;
  static tdr_pal_out_t pal_out;
  memset(&pal_in, 0, sizeof(pal_in));
  memset(&probe, 0, sizeof(probe));
  probe.latency = tdr_pal_latency(n);
  pal_in.pend = pend;
  pal_in.link = link;
  pal_in.data.side = side;
  pal_in.data.erase = 1;
  for (int clock = 0; clock < clocks; clock++) {
    pal_in.pend.force = clock == 0;
    pal_in.clear = clock == clear_clock;
    tdr_pal_step(pal, &pal_in, &pal_out);
    probe.seen_valid[clock + 1] = pal_out.data.side.valid;
    probe.seen_erase[clock + 1] = pal_out.data.erase;
  }
  drop_probe_check(&probe, "pal", clear_clock);
  tdr_pal_free(pal);

  tdr_foe_t *foe = tdr_foe_new(n);
  static tdr_foe_in_t foe_in;
  static tdr_foe_out_t foe_out;
  memset(&foe_in, 0, sizeof(foe_in));
  memset(&probe, 0, sizeof(probe));
  probe.latency = tdr_foe_latency(n);
  foe_in.pend = pend;
  foe_in.link = link;
  foe_in.data.side = side;
  foe_in.data.erase = 1;
  for (int clock = 0; clock < clocks; clock++) {
    foe_in.pend.force = clock == 0;
    foe_in.clear = clock == clear_clock;
    tdr_foe_step(foe, &foe_in, &foe_out);
    probe.seen_valid[clock + 1] = foe_out.data.side.valid;
    probe.seen_erase[clock + 1] = foe_out.data.erase;
  }
  drop_probe_check(&probe, "foe", clear_clock);
  tdr_foe_free(foe);

  tdr_cpe_t *cpe = tdr_cpe_new(n);
  static tdr_cpe_in_t cpe_in;
  static tdr_cpe_out_t cpe_out;
  memset(&cpe_in, 0, sizeof(cpe_in));
  memset(&probe, 0, sizeof(probe));
  probe.latency = tdr_cpe_latency(n);
  cpe_in.pend = pend;
  cpe_in.link = link;
  cpe_in.data.side = side;
  cpe_in.data.erase = 1;
  for (int clock = 0; clock < clocks; clock++) {
    cpe_in.pend.force = clock == 0;
    cpe_in.clear = clock == clear_clock;
    tdr_cpe_step(cpe, &cpe_in, &cpe_out);
    probe.seen_valid[clock + 1] = cpe_out.data.side.valid;
    probe.seen_erase[clock + 1] = cpe_out.data.erase;
  }
  drop_probe_check(&probe, "cpe", clear_clock);
  tdr_cpe_free(cpe);

  tdr_det_t *det = tdr_det_new(n);
  static tdr_det_in_t det_in;
  static tdr_det_out_t det_out;
  memset(&det_in, 0, sizeof(det_in));
  memset(&probe, 0, sizeof(probe));
  probe.latency = tdr_det_latency(n);
  det_in.pend = pend;
  det_in.data.side = side;
  det_in.data.erase = 1;
  for (int clock = 0; clock < clocks; clock++) {
    det_in.pend.force = clock == 0;
    det_in.clear = clock == clear_clock;
    tdr_det_step(det, &det_in, &det_out);
    probe.seen_valid[clock + 1] = det_out.data.side.valid;
    probe.seen_erase[clock + 1] = det_out.data.erase;
  }
  drop_probe_check(&probe, "det", clear_clock);
  tdr_det_free(det);

  tdr_dif_t *dif = tdr_dif_new(n);
  static tdr_dif_in_t dif_in;
  static tdr_dif_out_t dif_out;
  memset(&dif_in, 0, sizeof(dif_in));
  memset(&probe, 0, sizeof(probe));
  probe.latency = tdr_dif_latency(n);
  dif_in.pend = pend;
  dif_in.data.side = side;
  dif_in.data.erase = 1;
  for (int clock = 0; clock < clocks; clock++) {
    dif_in.pend.force = clock == 0;
    dif_in.clear = clock == clear_clock;
    tdr_dif_step(dif, &dif_in, &dif_out);
    probe.seen_valid[clock + 1] = dif_out.axis.tvalid;
    probe.seen_erase[clock + 1] = dif_out.erased;
  }
  drop_probe_check(&probe, "dif", clear_clock);
  tdr_dif_free(dif);
}

/* Reset counts as a hold cycle: a snapshot asked in cycle 0 completes at once */
static void check_eq_reset_hold(void)
{
  int n = 8;
  tdr_eq_t *eq = tdr_eq_new(n);
  static tdr_eq_in_t in;
  static tdr_eq_out_t out;
  memset(&in, 0, sizeof(in));
  tdr_gen_cfg_default(&in.pend.cfg);
  in.pend.force = 1;
  in.side.acq = TDR_ACQ_RESET;
  in.snapshot = 1;
  tdr_eq_step(eq, &in, &out);
  check(out.snapshot_done == 1, "eq snapshot done in cycle 1 after reset", out.snapshot_done, 1);
  check(out.taps[0][4].re == 9191 && out.taps[3][4].re == 9191 && out.taps[0][0].re == 646 &&
            out.taps[1][4].re == 0,
        "eq snapshot after reset holds the initial taps", out.taps[0][4].re, 9191);
  tdr_eq_free(eq);
}

/* A hold loads the set that start names, and a snapshot shows it */
static void eq_start_snapshot(int start, tdr_eq_out_t *out, int *done)
{
  tdr_eq_t *eq = tdr_eq_new(8);
  static tdr_eq_in_t in;
  memset(&in, 0, sizeof(in));
  tdr_gen_cfg_default(&in.pend.cfg);
  *done = -1;
  for (int clock = 0; clock < 8; clock++) {
    in.pend.force = clock == 0;
    in.side.acq = clock == 4 ? TDR_ACQ_TIMING : TDR_ACQ_EQUALIZE;
    in.start = clock == 4 ? start : TDR_START_DIRECT;
    in.snapshot = clock == 4;
    tdr_eq_step(eq, &in, out);
    if (out->snapshot_done) {
      *done = clock + 1;
      break;
    }
  }
  tdr_eq_free(eq);
}

static void check_eq_start_sets(void)
{
  static tdr_eq_out_t out;
  int done;
  eq_start_snapshot(TDR_START_LINEAR, &out, &done);
  check(done == 6, "eq snapshot of the linear hold in cycle 6", done, 6);
  check(out.taps[0][4].re == 6499 && out.taps[1][4].re == 6499 && out.taps[2][4].re == -6500 &&
            out.taps[3][4].re == 6499 && out.taps[0][0].re == 457 && out.taps[2][0].re == -458 &&
            out.taps[2][3].re == -3809 && out.taps[1][1].re == -1237 && out.taps[1][4].im == 0,
        "eq linear set in the snapshot", out.taps[2][4].re, -6500);
  eq_start_snapshot(TDR_START_CIRCULAR, &out, &done);
  check(done == 6, "eq snapshot of the circular hold in cycle 6", done, 6);
  check(out.taps[0][4].re == 6499 && out.taps[3][4].re == 6499 && out.taps[1][4].re == 0 &&
            out.taps[1][4].im == 6499 && out.taps[2][4].im == 6499 && out.taps[2][1].im == -1237 &&
            out.taps[0][4].im == 0 && out.taps[2][4].re == 0,
        "eq circular set in the snapshot", out.taps[2][4].im, 6499);
  eq_start_snapshot(3, &out, &done);
  check(done == 6 && out.taps[0][4].re == 9191 && out.taps[1][4].re == 0 && out.taps[1][4].im == 0,
        "eq code 3 loads the first set", out.taps[0][4].re, 9191);
}

/*
 * fe with a loss-of-signal threshold of 0: the zero beats of a reset pipeline
 * must not start the gain preset, and the first signal must.
 */
static void check_fe_zero_threshold(void)
{
  tdr_fe_t *fe = tdr_fe_new(8);
  static tdr_fe_in_t in;
  tdr_fe_out_t out;
  tdr_gen_cfg_t cfg;
  tdr_rng_t rng;
  tdr_rng_seed(&rng, 5);
  tdr_gen_cfg_default(&cfg);
  memset(&in, 0, sizeof(in));
  in.cfg_pend = cfg.fe;
  in.cfg_pend.los_threshold = 0;
  unsigned silent_gain = 0;
  for (int clock = 0; clock < 300; clock++) {
    in.cfg_load = clock == 0;
    for (int lane = 0; lane < TDR_ADC_LANES; lane++) {
      for (int j = 0; j < 16; j++) {
        /* Uniform over +/-55, an RMS of about 32 */
        in.adc[lane][j] = clock < 100 ? 0 : (int8_t)((int)(tdr_rng_next(&rng) % 111) - 55);
      }
    }
    tdr_fe_step(fe, &in, &out);
    if (clock == 99) {
      silent_gain = out.gain_x;
    }
  }
  check(silent_gain < 8192, "fe gain without a signal at a zero threshold, no preset", (long)silent_gain,
        4096);
  check(out.gain_x > 12000 && out.gain_x < 22000, "fe gain preset from the first signal",
        (long)out.gain_x, 16384);
  tdr_fe_free(fe);
}

/*
 * ctl forces the reset set in cycle 1. After a soft restart it stays in
 * ACQ_RESET in the clock of clear_o, even with tr_valid_i high, and leaves on
 * the first valid beat after it.
 */
static void check_ctl_restart(void)
{
  int n = 8;
  tdr_gen_cfg_t shadow;
  tdr_gen_cfg_reset(&shadow, n);
  tdr_ctl_t *ctl = tdr_ctl_new(n, &shadow);
  tdr_ctl_in_t in;
  memset(&in, 0, sizeof(in));
  in.shadow = shadow;
  tdr_link_cfg_default(&in.link);
  in.tr_valid = 1;
  int acquire_clock = -1;
  int clear_clock = -1;
  int left_in_clear = 0;
  int force_clock = -1;
  unsigned pend_length_0 = 1;
  for (int clock = 0; clock < 40; clock++) {
    const tdr_ctl_out_t *out = tdr_ctl_output(ctl);
    if (out->cfg_force && force_clock < 0) {
      force_clock = clock;
    }
    if (clock == 0) {
      pend_length_0 = out->cfg_pend.frame_len;
    }
    if (out->acquire && clock > 10) {
      acquire_clock = clock;
    }
    in.cmd.soft_restart = clock == 10;
    /* tr keeps its valid high up to the clear and raises it 3 clocks after */
    in.tr_valid = clear_clock < 0 || clock > clear_clock + 3;
    int in_clear = out->clear;
    if (in_clear) {
      clear_clock = clock;
      in.tr_valid = 1;
    }
    tdr_ctl_step(ctl, &in);
    if (in_clear && tdr_ctl_output(ctl)->acq != TDR_ACQ_RESET) {
      left_in_clear = 1;
    }
  }
  check(force_clock == 1 && pend_length_0 == 0,
        "reset force in cycle 1, with an all-zero pending set in cycle 0", force_clock, 1);
  check(clear_clock == 11, "ctl clear_o in the clock after the restart", clear_clock, 11);
  check(!left_in_clear, "ctl stays in ACQ_RESET in the clock of clear_o", left_in_clear, 0);
  check(acquire_clock == clear_clock + 5, "acquire_o after the first valid beat after the clear",
        acquire_clock, clear_clock + 5);
  tdr_ctl_free(ctl);
}

/* A silent input reaches loss of signal after los_hold beats */
static void check_chain_idle(void)
{
  tdr_model_t *model = tdr_model_new(8, NULL);
  static int8_t adc[TDR_ADC_LANES][TDR_MAX_SAMPLES];
  tdr_model_out_t out;
  int valid = 0;
  for (int clock = 0; clock < 1300; clock++) {
    tdr_model_step(model, (const int8_t(*)[TDR_MAX_SAMPLES])adc, &out);
    valid |= out.axis.tvalid;
  }
  check(out.synth_word <= 0xffffff, "chain synthesizer word in range", (long)out.synth_word, 0);
  check(out.acq == TDR_ACQ_RESET, "silent input holds ACQ_RESET after loss of signal", out.acq,
        TDR_ACQ_RESET);
  tdr_model_free(model);
  (void)valid;
}

/* ctl at N = 8 on a D = 16 link with frames of 2,000 symbols, every unit valid and locked */
static tdr_ctl_t *ctl_ideal_new(tdr_ctl_in_t *in)
{
  tdr_gen_cfg_t shadow;
  tdr_gen_cfg_reset(&shadow, 8);
  shadow.frame_len = 2000;
  memset(in, 0, sizeof(*in));
  in->shadow = shadow;
  tdr_link_cfg_default(&in->link);
  in->link.pol_delay = 16;
  in->tr_valid = 1;
  in->tr_locked = 1;
  in->eq_converged = 1;
  in->foe_locked = 1;
  in->cpe_locked = 1;
  return tdr_ctl_new(8, &shadow);
}

/*
 * ctl on an ideal stream: acquisition to search, a report, the predicted
 * frame marks, then an arm whose token lands on its frame with commit_y D
 * symbols later.
 */
static void check_ctl_frames(void)
{
  int n = 8;
  tdr_ctl_in_t in;
  tdr_ctl_t *ctl = ctl_ideal_new(&in);

  int out_latency = tdr_eq_latency(n) + tdr_pal_latency(n) + tdr_foe_latency(n) +
                    tdr_cpe_latency(n) + tdr_det_latency(n) + tdr_dif_latency(n);
  int64_t k_beats = in.link.report_delay + out_latency + 1;
  int64_t report_clock = -1;
  int64_t expected_start = -1;
  int64_t arm_clock = -1;
  int marks_right = 0;
  int marks_wrong = 0;
  int commit_x_index = -1;
  int commit_y_index = -1;
  int64_t index_of_clock[4000];
  for (int clock = 0; clock < 4000; clock++) {
    const tdr_ctl_out_t *out = tdr_ctl_output(ctl);
    /* Indices of the beat on side_o in this clock */
    index_of_clock[clock] = (int64_t)out->sym_count;
    if (out->side.valid && out->side.frame_x.valid) {
      int64_t index = (int64_t)out->sym_count + out->side.frame_x.lane;
      if (expected_start >= 0 && (index - expected_start) % 2000 == 0 && index >= expected_start) {
        marks_right++;
      } else {
        marks_wrong++;
      }
    }
    if (out->side.valid && out->side.commit_x.valid) {
      commit_x_index = (int)(out->sym_count + (uint64_t)out->side.commit_x.lane);
    }
    if (out->side.valid && out->side.commit_y.valid) {
      commit_y_index = (int)(out->sym_count + (uint64_t)out->side.commit_y.lane);
    }

    memset(&in.cmd, 0, sizeof(in.cmd));
    in.frame_valid = 0;
    /* foe locks only after acquisition, so its lock is fresh */
    in.foe_locked = clock >= 20;
    /* Frame 7 reported at lane 3 of the output beat of an earlier clock */
    if (report_clock < 0 && out->acq == TDR_ACQ_SEARCH && clock > 200) {
      report_clock = clock;
      in.frame_valid = 1;
      in.frame_number = 7;
      in.frame_lane = 3;
      /* ctl processes in this clock the beat shown on side_o in the next one */
      int64_t processed = index_of_clock[clock] + n;
      expected_start = processed - n * k_beats + 3 + 2000;
    }
    if (arm_clock < 0 && out->link_up && clock > report_clock + 10 && report_clock >= 0) {
      arm_clock = clock;
      in.cmd.arm = 1;
      in.cmd.arm_frame = 12;
    }
    tdr_ctl_step(ctl, &in);
  }
  check(report_clock > 0, "ctl reaches ACQ_SEARCH", report_clock, 1);
  check(marks_right >= 3 && marks_wrong == 0, "ctl frame marks on the reported grid", marks_wrong,
        0);
  long frame_12 = (long)(expected_start + 2000 * (12 - 8));
  check(commit_x_index == frame_12, "commit_x on the first symbol of frame 12", commit_x_index,
        frame_12);
  check(commit_y_index == frame_12 + 16, "commit_y D symbols later", commit_y_index, frame_12 + 16);
  tdr_ctl_free(ctl);
}

/* Pulses of ctl over one run of ctl_meeting, counted after the first arm */
typedef struct {
  int insert_clock;
  int refused;
  int late;
  int committed;
  int commit_done;
  int forces;
  int64_t commit_x_index;
  int pending_after;
} ctl_meeting_t;

enum { EXIT_NONE, EXIT_RESTART, EXIT_LOS, EXIT_TRACK };

/*
 * The ideal stream of check_ctl_frames with frame 12 armed after link-up. A
 * second arm of second_frame acts in clock arm_clock, det's output carries
 * the token in clock det_clock, and exit_kind takes the state out of ACQ_UP
 * in clock exit_clock. A negative clock leaves that event out.
 */
static void ctl_meeting(int arm_clock, unsigned second_frame, int det_clock, int exit_clock, int exit_kind,
                        ctl_meeting_t *result)
{
  tdr_ctl_in_t in;
  tdr_ctl_t *ctl = ctl_ideal_new(&in);
  memset(result, 0, sizeof(*result));
  result->insert_clock = -1;
  result->commit_x_index = -1;

  int report_clock = -1;
  int first_arm = -1;
  for (int clock = 0; clock < 3000; clock++) {
    const tdr_ctl_out_t *out = tdr_ctl_output(ctl);
    if (first_arm >= 0 && clock > first_arm + 1) {
      result->refused += out->arm_refused;
      result->late += out->arm_late;
      result->commit_done += out->commit_done;
      result->forces += out->cfg_force;
      if (out->committed) {
        result->committed++;
        result->insert_clock = clock - 1;
      }
    }
    if (out->side.valid && out->side.commit_x.valid) {
      result->commit_x_index = (int64_t)out->sym_count + out->side.commit_x.lane;
    }

    memset(&in.cmd, 0, sizeof(in.cmd));
    memset(&in.det_side, 0, sizeof(in.det_side));
    in.frame_valid = 0;
    in.fe_los = 0;
    in.tr_track_lost = 0;
    in.foe_locked = clock >= 20;
    if (report_clock < 0 && out->acq == TDR_ACQ_SEARCH && clock > 200) {
      report_clock = clock;
      in.frame_valid = 1;
      in.frame_number = 7;
      in.frame_lane = 3;
    }
    /* Arms are refused in the two clocks of the anchor */
    if (first_arm < 0 && report_clock >= 0 && out->link_up && clock > report_clock + 10) {
      first_arm = clock;
      in.cmd.arm = 1;
      in.cmd.arm_frame = 12;
    }
    if (clock == arm_clock) {
      in.cmd.arm = 1;
      in.cmd.arm_frame = second_frame;
    }
    in.det_side.commit_x.valid = clock == det_clock;
    if (clock == exit_clock) {
      in.cmd.soft_restart = exit_kind == EXIT_RESTART;
      in.fe_los = exit_kind == EXIT_LOS;
      in.tr_track_lost = exit_kind == EXIT_TRACK;
    }
    tdr_ctl_step(ctl, &in);
  }
  result->pending_after = tdr_ctl_output(ctl)->arm_pending;
  tdr_ctl_free(ctl);
}

/*
 * An arm in the clock in which the token is inserted is refused, whatever
 * frame it names, and the token stays on the armed frame. An exit from
 * ACQ_UP while the token is in dif forces the set without commit_done, and
 * an exit in the clock of commit_done finds no flight left to force.
 */
static void check_ctl_meetings(void)
{
  ctl_meeting_t base;
  ctl_meeting(-1, 0, -1, -1, EXIT_NONE, &base);
  check(base.committed == 1 && base.insert_clock > 0, "ctl meeting: frame 12 commits", base.committed, 1);

  static const unsigned second[3] = {12, 14, 11};
  for (int i = 0; i < 3; i++) {
    ctl_meeting_t run;
    ctl_meeting(base.insert_clock, second[i], -1, -1, EXIT_NONE, &run);
    check(run.refused == 1 && run.late == 0, "ctl meeting: an arm in the insertion clock is refused",
          run.refused, 1);
    check(run.committed == 1 && run.insert_clock == base.insert_clock,
          "ctl meeting: the token is inserted in the clock of the refused arm", run.insert_clock,
          base.insert_clock);
    check(run.commit_x_index == base.commit_x_index && !run.pending_after,
          "ctl meeting: commit_x stays on frame 12 and nothing is left pending", (long)run.commit_x_index,
          (long)base.commit_x_index);
  }

  int det_clock = base.insert_clock + 40;
  int dif = tdr_dif_latency(8);
  ctl_meeting_t flight;
  ctl_meeting(-1, 0, det_clock, -1, EXIT_NONE, &flight);
  check(flight.commit_done == 1 && flight.forces == 0, "ctl meeting: the flight ends with commit_done",
        flight.commit_done, 1);
  for (int kind = EXIT_RESTART; kind <= EXIT_TRACK; kind++) {
    for (int offset = 0; offset <= dif; offset++) {
      ctl_meeting_t run;
      ctl_meeting(-1, 0, det_clock, det_clock + offset, kind, &run);
      int in_dif = offset < dif;
      check(run.commit_done == !in_dif,
            in_dif ? "ctl meeting: an exit with the token in dif gives no commit_done"
                   : "ctl meeting: an exit in the clock of commit_done keeps it",
            run.commit_done, !in_dif);
      check(run.forces == in_dif && run.committed == 1,
            in_dif ? "ctl meeting: an exit with the token in dif forces the set"
                   : "ctl meeting: an exit after the flight forces nothing",
            run.forces, in_dif);
    }
  }
}

/*
 * Report candidate: after link-up a single report 8 symbols off the grid moves
 * nothing, and a second report that agrees with it moves the trackers.
 */
static void check_ctl_candidate(void)
{
  int n = 8;
  int length = 2000;
  tdr_gen_cfg_t shadow;
  tdr_gen_cfg_reset(&shadow, n);
  shadow.frame_len = (uint32_t)length;
  tdr_ctl_t *ctl = tdr_ctl_new(n, &shadow);
  tdr_ctl_in_t in;
  memset(&in, 0, sizeof(in));
  in.shadow = shadow;
  tdr_link_cfg_default(&in.link);
  in.tr_valid = 1;
  in.tr_locked = 1;
  in.eq_converged = 1;
  in.cpe_locked = 1;

  int out_latency = tdr_eq_latency(n) + tdr_pal_latency(n) + tdr_foe_latency(n) +
                    tdr_cpe_latency(n) + tdr_det_latency(n) + tdr_dif_latency(n);
  int64_t back = (int64_t)n * (in.link.report_delay + out_latency + 1);
  int64_t grid = -1;
  int64_t second_clock = -1;
  int reports = 0;
  int before_on = 0;
  int before_off = 0;
  int after_on = 0;
  int after_off = 0;
  for (int clock = 0; clock < 6000; clock++) {
    const tdr_ctl_out_t *out = tdr_ctl_output(ctl);
    int64_t shown = (int64_t)out->sym_count;
    if (out->side.valid && out->side.frame_x.valid && grid >= 0) {
      int64_t index = shown + out->side.frame_x.lane;
      int on_grid = (index - grid) % length == 0;
      int on_moved = (index - grid - n) % length == 0;
      if (second_clock < 0 || clock < second_clock + 4) {
        before_on += on_grid;
        before_off += !on_grid;
      } else if (clock > second_clock + 8) {
        after_on += on_moved;
        after_off += !on_moved;
      }
    }

    in.foe_locked = clock >= 20;
    in.frame_valid = 0;
    /* The report of this clock names a start back symbols before the beat ctl processes */
    int64_t start = shown + n - back;
    if (grid < 0 && out->acq == TDR_ACQ_SEARCH && clock > 200) {
      in.frame_valid = 1;
      in.frame_number = 7;
      in.frame_lane = 0;
      grid = start;
      reports++;
    } else if (grid >= 0 && out->link_up && start > grid && (start - grid) % length == n &&
               reports < 3 && clock > 1000) {
      /* Two reports of consecutive frames, both one beat late */
      in.frame_valid = 1;
      in.frame_number = (unsigned)(7 + (start - grid) / length);
      in.frame_lane = 0;
      reports++;
      if (reports == 3) {
        second_clock = clock;
      }
    }
    tdr_ctl_step(ctl, &in);
  }
  check(reports == 3, "ctl candidate: three reports sent", reports, 3);
  check(before_on >= 3 && before_off == 0, "ctl candidate: one late report moves no mark", before_off, 0);
  check(after_on >= 3 && after_off == 0, "ctl candidate: the confirming report moves the marks", after_off,
        0);
  tdr_ctl_free(ctl);
}

/*
 * Ambiguous reports against a candidate, the rows of ctl.rst's table. After
 * link-up on a grid, report A names a start one beat late (frame 8), so it
 * becomes the candidate, and report B names frame 9 where a drop makes it
 * ambiguous. kind 0: the drop is on the candidate's start, which agrees one
 * symbol earlier and anchors on the candidate. kind 1: the drop is just
 * before it, which agrees at the implied start. kind 2: A is ambiguous too,
 * which never agrees, so the marks stay on the grid.
 */
static void check_ctl_ambiguous(int kind)
{
  int n = 8;
  int64_t length = 2000;
  tdr_gen_cfg_t shadow;
  tdr_gen_cfg_reset(&shadow, n);
  shadow.frame_len = (uint32_t)length;
  tdr_ctl_t *ctl = tdr_ctl_new(n, &shadow);
  tdr_ctl_in_t in;
  memset(&in, 0, sizeof(in));
  in.shadow = shadow;
  tdr_link_cfg_default(&in.link);
  in.tr_valid = 1;
  in.tr_locked = 1;
  in.eq_converged = 1;
  in.cpe_locked = 1;

  int out_latency = tdr_eq_latency(n) + tdr_pal_latency(n) + tdr_foe_latency(n) +
                    tdr_cpe_latency(n) + tdr_det_latency(n) + tdr_dif_latency(n);
  int64_t back = (int64_t)n * (in.link.report_delay + out_latency + 1);
  int64_t grid = -1;
  int64_t late = 0;
  int64_t drops[2] = {-1, -1};
  int64_t expected = -1;
  int64_t second_clock = -1;
  int64_t first_mark = -1;
  int reports = 0;
  for (int clock = 0; clock < 6000; clock++) {
    const tdr_ctl_out_t *out = tdr_ctl_output(ctl);
    int64_t shown = (int64_t)out->sym_count;
    if (out->side.valid && out->side.frame_x.valid && second_clock >= 0 && clock > second_clock + 6 &&
        first_mark < 0) {
      first_mark = shown + out->side.frame_x.lane;
    }

    in.foe_locked = clock >= 20;
    in.frame_valid = 0;
    memset(&in.slip, 0, sizeof(in.slip));
    int64_t start = shown + n - back;
    int64_t processed = shown + n;
    if (grid < 0 && out->acq == TDR_ACQ_SEARCH && clock > 200) {
      in.frame_valid = 1;
      in.frame_number = 7;
      in.frame_lane = 0;
      grid = start;
      late = grid + length + n;
      int64_t candidate_start = late + length;
      drops[0] = kind == 2 ? late : -1;
      drops[1] = kind == 1 ? candidate_start - 1 : candidate_start;
      reports++;
    }
    for (int i = 0; i < 2 && grid >= 0; i++) {
      if (drops[i] >= processed && drops[i] < processed + n) {
        in.slip.valid = 1;
        in.slip.drop = 1;
        in.slip.lane = (int)(drops[i] - processed);
      }
    }
    if (grid >= 0 && reports == 1 && start == late) {
      in.frame_valid = 1;
      in.frame_number = 8;
      in.frame_lane = 0;
      reports++;
    } else if (grid >= 0 && reports == 2 && start == drops[1] - drops[1] % n) {
      in.frame_valid = 1;
      in.frame_number = 9;
      in.frame_lane = (unsigned)(drops[1] % n);
      second_clock = clock;
      reports++;
      /* Frame 10 where the table says; on the grid moved by both drops for kind 2 */
      expected = kind == 0 ? drops[1] + length - 1 : kind == 1 ? drops[1] + length : grid + 3 * length - 2;
    }
    tdr_ctl_step(ctl, &in);
  }
  check(reports == 3, "ctl ambiguous: three reports sent", reports, 3);
  check(first_mark == expected, kind == 0   ? "ctl ambiguous: drop on the candidate's start anchors on the candidate"
                                : kind == 1 ? "ctl ambiguous: drop before the candidate's start anchors on the report"
                                            : "ctl ambiguous: two ambiguous reports move nothing",
        (long)first_mark, (long)expected);
  tdr_ctl_free(ctl);
}

/*
 * After an escape, eq's convergence flag ends ACQ_EQUALIZE only once it has
 * been low since ACQ_TIMING. Here it never falls, so the state stays in
 * ACQ_EQUALIZE until the next escape, while the first acquisition takes it
 * at once.
 */
static void check_ctl_escape_converged(void)
{
  tdr_ctl_in_t in;
  tdr_ctl_t *ctl = ctl_ideal_new(&in);
  in.link.flip_timeout = 1500;
  in.foe_locked = 0;
  in.cpe_locked = 0;
  long carrier_before = 0;
  long carrier_after = 0;
  long equalize_after = 0;
  int escapes = 0;
  tdr_acq_t last = TDR_ACQ_RESET;
  for (long clock = 0; clock < 60000 && escapes < 2; clock++) {
    tdr_acq_t state = tdr_ctl_output(ctl)->acq;
    if (state == TDR_ACQ_TIMING && last != TDR_ACQ_RESET) {
      escapes++;
    }
    if (escapes == 0) {
      carrier_before += state == TDR_ACQ_CARRIER;
    } else if (escapes == 1) {
      carrier_after += state == TDR_ACQ_CARRIER;
      equalize_after += state == TDR_ACQ_EQUALIZE;
    }
    last = state;
    tdr_ctl_step(ctl, &in);
  }
  check(escapes == 2 && carrier_before == 16 * 1500 - 1,
        "ctl ends the first ACQ_EQUALIZE on the flag at once", carrier_before, 16 * 1500 - 1);
  check(carrier_after == 0 && equalize_after == 16 * 1500,
        "ctl waits for a fresh flag after an escape", equalize_after, 16 * 1500);
  tdr_ctl_free(ctl);
}

/*
 * An acquisition that stays down for 16 search timeouts escapes to
 * ACQ_TIMING, with eq's initial set moving on at every escape and back to
 * the first set after a soft restart.
 */
static void check_ctl_escape(void)
{
  tdr_ctl_in_t in;
  tdr_ctl_t *ctl = ctl_ideal_new(&in);
  in.link.flip_timeout = 1500;
  in.eq_converged = 0;
  in.foe_locked = 0;
  long limit = 16 * 1500;
  long entered = -1;
  long escape[3] = {-1, -1, -1};
  int start[3] = {-1, -1, -1};
  int escapes = 0;
  int reset_other = 0;
  int flips = 0;
  int acquires = 0;
  long restart_clock = -1;
  tdr_acq_t last = TDR_ACQ_RESET;
  for (long clock = 0; clock < 80000 && escapes < 3; clock++) {
    const tdr_ctl_out_t *out = tdr_ctl_output(ctl);
    tdr_acq_t state = out->acq;
    if (state == TDR_ACQ_EQUALIZE && last != TDR_ACQ_EQUALIZE) {
      entered = clock;
    }
    if (state == TDR_ACQ_TIMING && last == TDR_ACQ_EQUALIZE) {
      escape[escapes] = clock - 1 - entered;
    }
    if (out->side.acq == TDR_ACQ_TIMING && escape[escapes] >= 0) {
      start[escapes] = out->eq_start;
      escapes++;
    }
    if (out->side.acq == TDR_ACQ_RESET && out->eq_start != TDR_START_DIRECT) {
      reset_other++;
    }
    flips += out->assign_flip;
    acquires += out->acquire;
    in.cmd.soft_restart = escapes == 1 && restart_clock < 0;
    if (in.cmd.soft_restart) {
      restart_clock = clock;
    }
    last = state;
    tdr_ctl_step(ctl, &in);
  }
  check(escape[0] == limit - 1, "ctl escapes in the 24,000th clock of an acquisition", escape[0],
        limit - 1);
  check(escape[1] == limit - 1, "ctl escapes again after a soft restart", escape[1], limit - 1);
  check(escape[2] == limit - 1, "ctl escapes again 24,000 clocks after an escape", escape[2],
        limit - 1);
  check(start[0] == TDR_START_LINEAR && start[1] == TDR_START_LINEAR && start[2] == TDR_START_CIRCULAR,
        "ctl start code linear, linear after the restart, then circular",
        start[0] * 100 + start[1] * 10 + start[2], 112);
  check(reset_other == 0, "ctl start code direct on every ACQ_RESET beat", reset_other, 0);
  check(flips == 0 && acquires == 2, "ctl escapes without a flip or a timing preset",
        flips * 100 + acquires, 2);
  tdr_ctl_free(ctl);
}

/* Reset values of the shadow and link registers as the register header gives them */
static void check_register_resets(void)
{
  tdr_gen_cfg_t gen;
  tdr_link_cfg_t link;
  tdr_gen_cfg_reset(&gen, 8);
  tdr_link_cfg_default(&link);
  struct {
    const char *name;
    long model;
  } fields[] = {
      {"FORMAT", gen.format},
      {"FRAME_LEN", (long)gen.frame_len},
      {"FE_DC_SHIFT", gen.fe.dc_shift},
      {"FE_SKEW_XI", gen.fe.skew_xi},
      {"FE_AGC_TARGET", gen.fe.agc_target},
      {"FE_AGC_SHIFT", gen.fe.agc_shift},
      {"FE_LOS_THRESHOLD", gen.fe.los_threshold},
      {"FE_LOS_HOLD", gen.fe.los_hold},
      {"TR_KP_SHIFT", gen.tr.kp_shift},
      {"TR_KI_SHIFT", gen.tr.ki_shift},
      {"TR_KC_SHIFT", gen.tr.kc_shift},
      {"TR_PRESET_ENABLE", gen.tr.preset_enable},
      {"EQ_MU_SHIFT", gen.eq.mu_shift},
      {"EQ_BLOCK_LOG2", gen.eq.block_log2},
      {"EQ_RADIUS", gen.eq.radius},
      {"EQ_CONVERGE_THRESHOLD", gen.eq.converge_threshold},
      {"PAL_PPM_HOLD", gen.pal.ppm_hold},
      {"FOE_BLOCK_LOG2", gen.foe.block_log2},
      {"FOE_LO_ENABLE", gen.foe.lo_enable},
      {"FOE_LO_SHIFT", gen.foe.lo_shift},
      {"FOE_LO_SLEW", gen.foe.lo_slew},
      {"CPE_WINDOW", gen.cpe.window},
      {"CPE_WINDOW_FINE", gen.cpe.window_fine},
      {"CPE_SLIP_THRESHOLD", gen.cpe.slip_threshold},
      {"LINK_POL_DELAY", link.pol_delay},
      {"LINK_REPORT_DELAY", link.report_delay},
      {"LINK_FLIP_TIMEOUT", (long)link.flip_timeout},
  };
#define REGISTER_RESET(name, address, access, reset, mask) {#name, (long)(reset)},
  static const struct {
    const char *name;
    long reset;
  } registers[] = {TDR_REG_LIST(REGISTER_RESET)};
#undef REGISTER_RESET
  for (size_t i = 0; i < sizeof(fields) / sizeof(fields[0]); i++) {
    long reset = -1;
    for (size_t j = 0; j < sizeof(registers) / sizeof(registers[0]); j++) {
      if (strcmp(registers[j].name, fields[i].name) == 0) {
        reset = registers[j].reset;
      }
    }
    char what[64];
    snprintf(what, sizeof(what), "reset value of %s", fields[i].name);
    check(reset == fields[i].model, what, fields[i].model, reset);
  }

  /* CDC_COEF reads entry 0 of the active table after reset */
  tdr_model_t *model = tdr_model_new(8, NULL);
  int re;
  int im;
  tdr_model_cdc_entry(model, 0, 0, &re, &im);
  long word = (long)TDR_CDC_COEF_WORD(re, im);
  long reset = -1;
  for (size_t j = 0; j < sizeof(registers) / sizeof(registers[0]); j++) {
    if (strcmp(registers[j].name, "CDC_COEF") == 0) {
      reset = registers[j].reset;
    }
  }
  check(word == reset, "reset value of CDC_COEF", word, reset);
  tdr_model_free(model);
}

/*
 * pal's read offsets around two slips 8 symbols apart on a D = 32 link, as
 * in the examples of its specification. Every y symbol carries its input
 * position, so the offset can be read off the output.
 */
static void check_pal_close_slips(int second_drop)
{
  int n = 8;
  int delay = 32;
  int64_t first = 400;
  tdr_pal_t *pal = tdr_pal_new(n);
  static tdr_pal_in_t in;
  static tdr_pal_out_t out;
  memset(&in, 0, sizeof(in));
  tdr_gen_cfg_default(&in.pend.cfg);
  tdr_link_cfg_default(&in.link);
  in.link.pol_delay = (unsigned)delay;
  int latency = tdr_pal_latency(n);
  int wrong = 0;
  for (int64_t t = 0; t < 120; t++) {
    memset(&in.data, 0, sizeof(in.data));
    in.data.side.valid = 1;
    for (int k = 0; k < n; k++) {
      in.data.y[k].re = (tdr_num_t)((n * t + k) % 1024);
    }
    if (t == first / n) {
      in.data.side.slip.valid = 1;
      in.data.side.slip.lane = (int)(first % n);
    }
    if (t == (first + 8) / n) {
      in.data.side.slip.valid = 1;
      in.data.side.slip.lane = (int)((first + 8) % n);
      in.data.side.slip_drop = second_drop;
    }
    tdr_pal_step(pal, &in, &out);
    int64_t c = t - (latency - 1);
    for (int k = 0; k < n && c >= 0; k++) {
      int64_t position = n * c + k;
      int64_t back = position - first;
      if (back < -40 || back > 16) {
        continue;
      }
      int offset = (int)((out.data.y[k].re - (position + delay) % 1024 + 1536) % 1024) - 512;
      int erased = (int)((out.data.erase >> k) & 1);
      int want = 0;
      int want_erase = 0;
      if (!second_drop) {
        want = (back >= -25 && back <= -1) ? 2 : ((back >= -32 && back <= -26) || (back >= 0 && back <= 7)) ? 1 : 0;
      } else if (back >= -32 && back <= -26) {
        want = 1;
      } else if (back == -25) {
        want_erase = 1;
      } else if (back >= 0 && back <= 7) {
        want = -1;
      }
      /* The pair of the insert itself is erased by tr's mark, not by pal */
      if (want_erase ? !erased : (erased || offset != want)) {
        wrong++;
      }
    }
  }
  check(wrong == 0, second_drop ? "pal offsets around an insert and a drop 8 apart at D = 32"
                                : "pal offsets around two inserts 8 apart at D = 32",
        wrong, 0);
  tdr_pal_free(pal);
}

/*
 * A foe block of zeros is dropped. Tagged ACQ_RESET it must clear the lock in
 * the clock a signal block with that tag would, and change nothing else.
 */
#define FOE_TEST_CLOCKS 200
#define FOE_TEST_DROP_BEAT 80

static void run_foe_dropped(int kind, int *locked, int *freq, int *lo, int *ramp)
{
  int n = 8;
  tdr_foe_t *foe = tdr_foe_new(n);
  static tdr_foe_in_t in;
  static tdr_foe_out_t out;
  memset(&in, 0, sizeof(in));
  tdr_gen_cfg_default(&in.pend.cfg);
  in.pend.cfg.foe.block_log2 = 2;
  in.pend.cfg.foe.lo_enable = 1;
  in.pend.cfg.foe.lo_shift = 4;
  in.pend.format = TDR_FMT_PM_QPSK;
  tdr_link_cfg_default(&in.link);
  tdr_side_clear(&in.data.side);
  in.data.side.valid = 1;
  tdr_cplx_t point = {256, 256};

  for (int clock = 0; clock < FOE_TEST_CLOCKS; clock++) {
    in.pend.force = clock == 0;
    int zero = kind != 2 && clock >= FOE_TEST_DROP_BEAT && clock < FOE_TEST_DROP_BEAT + 4;
    in.data.side.acq = kind != 1 && clock == FOE_TEST_DROP_BEAT + 1 ? TDR_ACQ_RESET : TDR_ACQ_UP;
    for (int lane = 0; lane < n; lane++) {
      tdr_cplx_t symbol = tdr_rotate(point, (uint16_t)((clock * n + lane) * 500));
      in.data.x[lane] = zero ? (tdr_cplx_t){0, 0} : symbol;
      in.data.y[lane] = in.data.x[lane];
    }
    tdr_foe_step(foe, &in, &out);
    locked[clock] = out.locked;
    freq[clock] = out.freq;
    lo[clock] = out.lo_offset;
    ramp[clock] = out.ramp_x[1];
  }
  tdr_foe_free(foe);
}

static void check_foe_dropped_lock(void)
{
  static int locked[3][FOE_TEST_CLOCKS];
  static int freq[3][FOE_TEST_CLOCKS];
  static int lo[3][FOE_TEST_CLOCKS];
  static int ramp[3][FOE_TEST_CLOCKS];
  for (int kind = 0; kind < 3; kind++) {
    run_foe_dropped(kind, locked[kind], freq[kind], lo[kind], ramp[kind]);
  }

  int fall[3] = {-1, -1, -1};
  for (int kind = 0; kind < 3; kind++) {
    check(locked[kind][FOE_TEST_DROP_BEAT + 4], "foe locked before the dropped block", locked[kind][FOE_TEST_DROP_BEAT + 4],
          1);
    for (int clock = FOE_TEST_DROP_BEAT; clock < FOE_TEST_CLOCKS && fall[kind] < 0; clock++) {
      if (!locked[kind][clock]) {
        fall[kind] = clock;
      }
    }
  }
  check(fall[0] >= 0 && fall[0] == fall[2], "foe lock falls on a dropped ACQ_RESET block as on a signal one", fall[0],
        fall[2]);
  check(fall[1] < 0, "foe lock holds through a dropped block without the tag", fall[1], -1);
  check(locked[0][FOE_TEST_CLOCKS - 1], "foe locks again after the dropped block", locked[0][FOE_TEST_CLOCKS - 1], 1);

  /* Up to the next block's update, the tag changes only the lock */
  int last = fall[0] < 0 ? FOE_TEST_CLOCKS - 1 : fall[0] + 2;
  int differ = 0;
  for (int clock = 0; clock <= last; clock++) {
    differ += freq[0][clock] != freq[1][clock] || lo[0][clock] != lo[1][clock] || ramp[0][clock] != ramp[1][clock];
  }
  check(differ == 0, "foe estimate, LO word and ramp unchanged by the dropped block's tag", differ, 0);
  check(freq[0][last] != 0 && lo[0][last] != 0, "foe estimate and LO word are nonzero", freq[0][last], 500);
}

/*
 * Phase returned by cpe for noiseless PM-16-QAM at a fixed carrier phase,
 * checked modulo a quarter turn. With the middle ring alone the coarse stage
 * sees nothing, so the fine stage makes the whole estimate.
 */
static void cpe_fixed_phase(int middle_only, double angle, unsigned window_fine, long *worst, long *returns,
                            tdr_cpe_cases_t *cases)
{
  const int n = 8;
  const double level = 114.49017427860013;
  /* 3+j and 1+3j, then the other rings */
  static const int points[4][2] = {{3, 1}, {1, 3}, {1, 1}, {3, 3}};
  tdr_cpe_t *cpe = tdr_cpe_new(n);
  static tdr_cpe_in_t in;
  static tdr_cpe_out_t out;
  memset(&in, 0, sizeof(in));
  tdr_gen_cfg_default(&in.pend.cfg);
  in.pend.format = TDR_FMT_PM_16QAM;
  in.pend.cfg.format = TDR_FMT_PM_16QAM;
  in.pend.cfg.cpe.window_fine = window_fine;
  tdr_rng_t rng;
  tdr_rng_seed(&rng, 11);
  long expected = lround(angle / TDR_TWO_PI * 65536.0);
  *worst = 0;
  *returns = 0;
  for (int clock = 0; clock < 400; clock++) {
    in.pend.force = clock == 0;
    in.data.side.valid = clock >= 2;
    for (int k = 0; k < n; k++) {
      for (int pol = 0; pol < 2; pol++) {
        uint32_t bits = tdr_rng_next(&rng);
        const int *point = points[bits % (middle_only ? 2u : 4u)];
        double quarter = TDR_TWO_PI / 4.0 * (double)((bits >> 2) & 3u);
        double re = point[0] * level * cos(angle + quarter) - point[1] * level * sin(angle + quarter);
        double im = point[0] * level * sin(angle + quarter) + point[1] * level * cos(angle + quarter);
        tdr_cplx_t *symbol = pol == 0 ? &in.data.x[k] : &in.data.y[k];
        symbol->re = (tdr_num_t)lround(re);
        symbol->im = (tdr_num_t)lround(im);
      }
    }
    tdr_cpe_step(cpe, &in, &out);
    if (clock > 250 && out.phase_valid) {
      for (int u = 0; u < tdr_eq_update_lanes(n); u++) {
        for (int pol = 0; pol < 2; pol++) {
          long error = (long)(pol == 0 ? out.phase_x[u] : out.phase_y[u]) - expected;
          error = ((error + 8192) % 16384 + 16384) % 16384 - 8192;
          *worst = labs(error) > *worst ? labs(error) : *worst;
        }
        (*returns)++;
      }
    }
  }
  tdr_cpe_cases(cpe, cases);
  tdr_cpe_free(cpe);
}

static void check_cpe_fine_stage(void)
{
  static const double middle_angles[3] = {0.25, -0.2, 0.25 + TDR_TWO_PI / 4.0};
  long worst;
  long returns;
  tdr_cpe_cases_t cases;
  for (int i = 0; i < 3; i++) {
    cpe_fixed_phase(1, middle_angles[i], 20, &worst, &returns, &cases);
    check(returns > 0 && worst <= 24, "cpe middle ring alone: phase error of the fine stage (units)", worst, 24);
    check(cases.middle[0] > 0 && cases.middle[1] > 0, "cpe middle ring alone: symbols turned by s = -1",
          cases.middle[1], 1);
  }
  cpe_fixed_phase(1, 0.25, 0, &worst, &returns, &cases);
  long expected = lround(0.25 / TDR_TWO_PI * 65536.0);
  check(returns > 0 && worst == expected, "cpe middle ring alone with the fine stage off returns phase 0", worst,
        expected);
  /*
   * At 0.6 rad e has 39 in its low 6 bits, which the coarse derotation drops.
   * A turn back by -4*e would leave the two-stage estimate about 48 units high,
   * so we hold it to the fine stage's own 24.
   */
  for (unsigned window_fine = 0; window_fine <= 20; window_fine += 20) {
    cpe_fixed_phase(0, 0.6, window_fine, &worst, &returns, &cases);
    check(returns > 0 && worst <= 24, "cpe all rings at 0.6 rad: phase error (units)", worst, 24);
  }
}

int main(void)
{
  check_rotate();
  check_weights();
  check_fourth_power();
  check_formats();
  check_eq_converges();
  check_eq_reset_hold();
  check_eq_start_sets();
  check_fe_zero_threshold();
  check_clear_drops();
  check_pal_close_slips(0);
  check_pal_close_slips(1);
  check_ctl_restart();
  check_chain_idle();
  check_ctl_frames();
  check_ctl_meetings();
  check_ctl_candidate();
  check_ctl_escape();
  check_ctl_escape_converged();
  for (int kind = 0; kind < 3; kind++) {
    check_ctl_ambiguous(kind);
  }
  check_register_resets();
  check_foe_dropped_lock();
  check_cpe_fine_stage();
  printf("model selftest: %d passed, %d failed\n", passed, failed);
  return failed != 0;
}
