/* Model of the adaptive equalizer (tdr_eq) */
#include "tdr_model_int.h"

#define EQ_MASTER_W 24
#define EQ_MASTER_FRACTION 8
#define EQ_FILTER_FRACTION 13
#define EQ_ERROR_SHIFT 12
#define EQ_COUNTER_MASK 0x7fff
#define EQ_SINGULAR_LIMIT 4096
#define EQ_SINGULAR_RUN 8
#define EQ_FILTER_IDLE 65535
#define EQ_QAM_RADIUS 43254
#define EQ_WEIGHT_MAX 65535
#define EQ_TEST_DELAY 4
#define EQ_GRADIENT_DELAY 18
#define EQ_PAIR_SHIFT 11
#define EQ_PAIR_RUN 16
/* From a row's return to the edge that counts its pair costs */
#define EQ_PAIR_DELAY 6

enum {
  RULE_NONE = TDR_RULE_NONE,
  RULE_CMA = TDR_RULE_CMA,
  RULE_RDE = TDR_RULE_RDE,
  RULE_DD = TDR_RULE_DD,
  RULE_PAIR = TDR_RULE_PAIR,
  RULE_POWER = TDR_RULE_POWER,
  RULE_PSCMA = TDR_RULE_PSCMA
};

/* Beats of input samples and outputs kept for the lead fields of PS-CMA */
#define EQ_LEAD_BEATS 16
enum { XX = 0, XY = 1, YX = 2, YY = 3 };

typedef struct {
  int rule[2];
  tdr_num_t radius[2];
  int qam[2];
  int flag;
  /* The update lane opens a slot pair in that output */
  int first[2];
} lane_info_t;

typedef struct {
  int64_t beat;
  tdr_cplx_t regressor[TDR_UPDATE_LANES_MAX][2][TDR_TAPS];
  tdr_cplx_t output[TDR_UPDATE_LANES_MAX][2];
  lane_info_t info[TDR_UPDATE_LANES_MAX];
  /* Neighbours of the update lane in each output, and the pair count bit */
  tdr_cplx_t next[TDR_UPDATE_LANES_MAX][2];
  tdr_cplx_t prev[TDR_UPDATE_LANES_MAX][2];
  int count;
  /* Lead fields: the leading output, its regressors and symbol D symbols back */
  int lead;
  tdr_cplx_t lead_regressor[TDR_UPDATE_LANES_MAX][2][TDR_TAPS];
  tdr_cplx_t lead_symbol[TDR_UPDATE_LANES_MAX];
  /* Relative phase of the aligned pair, from the return two cycles before this row's */
  uint16_t psi[TDR_UPDATE_LANES_MAX];
  /* Carrier phase of each output, registered when the row returns */
  uint16_t phase[TDR_UPDATE_LANES_MAX][2];
  int phase_valid;
} eq_row_t;

typedef struct {
  tdr_cplx_t x[TDR_MAX_SYM_PER_CLK];
  tdr_cplx_t y[TDR_MAX_SYM_PER_CLK];
  uint64_t erase;
  tdr_side_t side;
} eq_out_beat_t;

typedef tdr_acc_t tap_acc_t[TDR_FILTERS][TDR_TAPS][2];

struct tdr_eq {
  int n;
  int lanes;
  int lane_index[TDR_UPDATE_LANES_MAX];
  int return_delay;

  /* Input beats t-2, t-1 and t, zeroed by a clear */
  tdr_cplx_t input[3][2][TDR_MAX_SAMPLES];
  lane_info_t prev_info[TDR_UPDATE_LANES_MAX];
  int prev_count;
  int prev_swap;
  uint64_t prev_erase;
  tdr_side_t prev_side;

  tdr_gen_track_t track[2];
  tap_acc_t master;

  eq_row_t *rows;
  int row_count;

  int64_t cycle;
  int64_t last_disrupt;

  /* Block delayed LMS */
  tap_acc_t accumulator;
  unsigned counter;
  int step1_valid;
  int step1_shift;
  /* The block of each step stage ended on a gradient, so its test counts */
  int step1_counts;
  int step2_counts;
  int step3_counts;
  tap_acc_t step1_sum;
  int step2_valid;
  tap_acc_t step2_sum;
  int step2_shift;
  int step3_valid;
  tap_acc_t step3_delta;
  int hold_q;
  int start_q;

  /* Rules of the rows in the accumulator and in each step stage, one bit per rule */
  unsigned acc_rules;
  unsigned step1_rules;
  unsigned step2_rules;
  unsigned step3_rules;
  unsigned snapshot_rules;

  /* Singularity tests in flight, by the cycle they are counted in */
  int test_valid[EQ_TEST_DELAY + 2];
  int test_small[EQ_TEST_DELAY + 2];
  int small_count;

  /* PPM pair phase of transmitted x, its run counter, D and the last lane of the last beat */
  int pair_phase;
  int pair_run;
  int delay;
  int64_t last_clear;
  int64_t last_toggle;
  tdr_cplx_t last_out[2];
  /* psi of the returns in the last two cycles */
  uint16_t psi_history[2][TDR_UPDATE_LANES_MAX];

  /* Input samples as the filter saw them, and outputs, by beat */
  int64_t sample_beat[EQ_LEAD_BEATS];
  tdr_cplx_t samples[EQ_LEAD_BEATS][2][TDR_MAX_SAMPLES];
  int64_t output_beat[EQ_LEAD_BEATS];
  tdr_cplx_t outputs[EQ_LEAD_BEATS][2][TDR_MAX_SYM_PER_CLK];

  tdr_acc_t filtered;
  int snapshot_pending;
  tdr_cplx_t taps_out[TDR_FILTERS][TDR_TAPS];
  int converged;
  int singular;
  int snapshot_done;

  tdr_pipe_t out_pipe;
  tdr_drop_t drop;
};

/* Lowpass of the line pulse on the direct filters, DC gain 2.0 */
static void eq_initial_taps(tap_acc_t master)
{
  static const int32_t lowpass[TDR_TAPS] = {165590,  -447541, -176316, 1378849, 2353137,
                                            1378849, -176316, -447541, 165590};
  memset(master, 0, sizeof(tap_acc_t));
  for (int j = 0; j < TDR_TAPS; j++) {
    master[XX][j][0] = (tdr_acc_t)lowpass[j];
    master[YY][j][0] = (tdr_acc_t)lowpass[j];
  }
}

/*
 * The same lowpass over sqrt(2) through a 45-degree rotation, linear with
 * real cross filters or circular with imaginary ones. Other codes load the
 * first set.
 */
static void eq_start_taps(tap_acc_t master, int start)
{
  static const int32_t rotated[TDR_TAPS] = {117090, -316459, -124674, 974993, 1663919,
                                            974993, -124674, -316459, 117090};
  if (start != TDR_START_LINEAR && start != TDR_START_CIRCULAR) {
    eq_initial_taps(master);
    return;
  }
  memset(master, 0, sizeof(tap_acc_t));
  for (int j = 0; j < TDR_TAPS; j++) {
    master[XX][j][0] = (tdr_acc_t)rotated[j];
    master[YY][j][0] = (tdr_acc_t)rotated[j];
    if (start == TDR_START_LINEAR) {
      master[XY][j][0] = (tdr_acc_t)rotated[j];
      master[YX][j][0] = -(tdr_acc_t)rotated[j];
    } else {
      master[XY][j][1] = (tdr_acc_t)rotated[j];
      master[YX][j][1] = (tdr_acc_t)rotated[j];
    }
  }
}

static tdr_num_t eq_filter_tap(tdr_acc_t master)
{
  return (tdr_num_t)TDR_SHR(master, EQ_MASTER_FRACTION);
}

static tdr_acc_t eq_negate(tdr_acc_t value) { return (tdr_acc_t)TDR_SAT(-value, EQ_MASTER_W); }

void tdr_eq_reset(tdr_eq_t *eq)
{
  memset(eq->input, 0, sizeof(eq->input));
  memset(eq->prev_info, 0, sizeof(eq->prev_info));
  eq->prev_count = 0;
  eq->prev_erase = 0;
  eq->pair_phase = 0;
  eq->pair_run = 0;
  eq->delay = 0;
  eq->last_clear = -1;
  eq->last_toggle = -1;
  memset(eq->last_out, 0, sizeof(eq->last_out));
  memset(eq->psi_history, 0, sizeof(eq->psi_history));
  eq->prev_swap = 0;
  memset(eq->samples, 0, sizeof(eq->samples));
  memset(eq->outputs, 0, sizeof(eq->outputs));
  for (int i = 0; i < EQ_LEAD_BEATS; i++) {
    eq->sample_beat[i] = -1;
    eq->output_beat[i] = -1;
  }
  tdr_side_clear(&eq->prev_side);
  tdr_gen_track_reset(&eq->track[0]);
  tdr_gen_track_reset(&eq->track[1]);
  eq_initial_taps(eq->master);
  memset(eq->rows, 0, sizeof(eq_row_t) * (size_t)eq->row_count);
  for (int i = 0; i < eq->row_count; i++) {
    eq->rows[i].beat = -1;
  }
  eq->cycle = 0;
  /* Rows from before reset never reach the accumulator */
  eq->last_disrupt = -1;
  memset(eq->accumulator, 0, sizeof(tap_acc_t));
  eq->counter = 0;
  eq->step1_valid = 0;
  eq->step1_shift = 0;
  eq->step2_valid = 0;
  eq->step2_shift = 0;
  eq->step3_valid = 0;
  eq->step1_counts = 0;
  eq->step2_counts = 0;
  eq->step3_counts = 0;
  eq->acc_rules = 0;
  eq->step1_rules = 0;
  eq->step2_rules = 0;
  eq->step3_rules = 0;
  eq->snapshot_rules = 0;
  /* Reset counts as a hold cycle, so the edge that ends cycle 0 restarts */
  eq->hold_q = 1;
  eq->start_q = TDR_START_DIRECT;
  memset(eq->test_valid, 0, sizeof(eq->test_valid));
  memset(eq->test_small, 0, sizeof(eq->test_small));
  eq->small_count = 0;
  eq->filtered = EQ_FILTER_IDLE;
  eq->snapshot_pending = 0;
  memset(eq->taps_out, 0, sizeof(eq->taps_out));
  eq->converged = 0;
  eq->singular = 0;
  eq->snapshot_done = 0;
  tdr_pipe_clear(&eq->out_pipe);
  eq->drop.left = 0;
}

tdr_eq_t *tdr_eq_new(int sym_per_clk)
{
  tdr_eq_t *eq = calloc(1, sizeof(*eq));
  eq->n = sym_per_clk;
  eq->lanes = tdr_eq_update_lanes(sym_per_clk);
  for (int u = 0; u < eq->lanes; u++) {
    eq->lane_index[u] = u * sym_per_clk / eq->lanes;
  }
  eq->return_delay = tdr_return_delay(sym_per_clk);
  eq->row_count = eq->return_delay + EQ_GRADIENT_DELAY + 4;
  eq->rows = calloc((size_t)eq->row_count, sizeof(eq_row_t));
  /* Beat c is filtered in the call for cycle c+1 and leaves in cycle c+7 */
  tdr_pipe_init(&eq->out_pipe, sizeof(eq_out_beat_t), tdr_eq_latency(sym_per_clk) - 2);
  tdr_drop_init(&eq->drop, tdr_eq_latency(sym_per_clk));
  tdr_eq_reset(eq);
  return eq;
}

void tdr_eq_set_return_delay(tdr_eq_t *eq, int return_delay)
{
  free(eq->rows);
  eq->return_delay = return_delay;
  eq->row_count = return_delay + EQ_GRADIENT_DELAY + 4;
  eq->rows = calloc((size_t)eq->row_count, sizeof(eq_row_t));
  tdr_eq_reset(eq);
}

void tdr_eq_free(tdr_eq_t *eq)
{
  if (eq == NULL) {
    return;
  }
  tdr_pipe_free(&eq->out_pipe);
  free(eq->rows);
  free(eq);
}

static int eq_rule(tdr_format_t format, tdr_acq_t acq)
{
  int held = acq == TDR_ACQ_RESET || acq == TDR_ACQ_TIMING;
  switch (format) {
    case TDR_FMT_PM_QPSK:
      return RULE_CMA;
    case TDR_FMT_PS_QPSK:
      return (acq >= TDR_ACQ_SEARCH || held) ? RULE_PSCMA : RULE_CMA;
    case TDR_FMT_PM_16QAM:
    case TDR_FMT_SP_128QAM:
      if (acq == TDR_ACQ_CARRIER) {
        return RULE_RDE;
      }
      return (acq >= TDR_ACQ_SEARCH || held) ? RULE_DD : RULE_CMA;
    case TDR_FMT_PPM_QPSK:
      return (acq == TDR_ACQ_EQUALIZE || held) ? RULE_PAIR : RULE_POWER;
    default:
      return RULE_NONE;
  }
}

static tdr_acc_t eq_power(tdr_cplx_t v) { return (tdr_acc_t)v.re * v.re + (tdr_acc_t)v.im * v.im; }

/* Sample of a beat kept for the lead regressors, zero when it is gone or cleared */
static tdr_cplx_t eq_kept_sample(const tdr_eq_t *eq, int64_t beat, int pol, int index)
{
  int samples = 2 * eq->n;
  if (index < 0) {
    beat--;
    index += samples;
  } else if (index >= samples) {
    beat++;
    index -= samples;
  }
  tdr_cplx_t zero = {0, 0};
  if (beat < 0 || eq->sample_beat[beat % EQ_LEAD_BEATS] != beat) {
    return zero;
  }
  return eq->samples[beat % EQ_LEAD_BEATS][pol][index];
}

/* Pair energy error of y with the other slot of its pair */
static tdr_acc_t eq_pair_error(tdr_cplx_t y, tdr_cplx_t partner)
{
  return (tdr_acc_t)TDR_SAT(32768 - TDR_SHR(eq_power(y) + eq_power(partner), 3), 16);
}

/* Sample i of beat c = t-1, reaching into beats c-1 and c+1 */
static tdr_cplx_t eq_sample(const tdr_eq_t *eq, int pol, int index)
{
  int samples = 2 * eq->n;
  if (index < 0) {
    return eq->input[0][pol][samples + index];
  }
  if (index >= samples) {
    return eq->input[2][pol][index - samples];
  }
  return eq->input[1][pol][index];
}

static tdr_cplx_t eq_lane_output(const tdr_eq_t *eq, const tdr_num_t taps[TDR_FILTERS][TDR_TAPS][2],
                                 int output, int lane)
{
  tdr_acc_t sum_re = 0;
  tdr_acc_t sum_im = 0;
  for (int pol = 0; pol < 2; pol++) {
    int filter = output * 2 + pol;
    for (int j = 0; j < TDR_TAPS; j++) {
      tdr_cplx_t s = eq_sample(eq, pol, 2 * lane + 4 - j);
      tdr_acc_t hr = taps[filter][j][0];
      tdr_acc_t hi = taps[filter][j][1];
      sum_re += hr * s.re - hi * s.im;
      sum_im += hr * s.im + hi * s.re;
    }
  }
  tdr_cplx_t y;
#ifdef TDR_MODEL_DOUBLE
  y.re = sum_re / 8192.0;
  y.im = sum_im / 8192.0;
#else
  y.re = (tdr_num_t)tdr_sat(tdr_round_shift(sum_re, EQ_FILTER_FRACTION), TDR_SYM_W);
  y.im = (tdr_num_t)tdr_sat(tdr_round_shift(sum_im, EQ_FILTER_FRACTION), TDR_SYM_W);
#endif
  return y;
}

/* Modulus error d and error e of one stored output */
static tdr_acc_t eq_modulus_error(tdr_cplx_t y, int rule, tdr_num_t radius)
{
  tdr_acc_t m = TDR_SHR((tdr_acc_t)y.re * y.re + (tdr_acc_t)y.im * y.im, 2);
  tdr_acc_t target = radius;
  if (rule == RULE_RDE || rule == RULE_DD) {
    target = m < 19661 ? 6554 : (m < 45875 ? 32768 : 58982);
  }
  return (tdr_acc_t)TDR_SAT(target - m, 16);
}

static tdr_acc_t eq_abs(tdr_acc_t value) { return value < 0 ? -value : value; }

/* Nearest 16-QAM level of a component in the carrier frame */
static tdr_acc_t eq_level(tdr_num_t v)
{
  if (v >= 229) {
    return 343;
  }
  if (v >= 0) {
    return 114;
  }
  return v > -229 ? -114 : -343;
}

/* Decision-directed error, formed in the carrier frame and rotated back */
static void eq_dd_error(tdr_cplx_t y, uint16_t phase, tdr_acc_t error[2])
{
  tdr_cplx_t z = tdr_rotate(y, phase);
  tdr_cplx_t q;
  q.re = (tdr_num_t)TDR_SAT(eq_level(z.re) - (tdr_acc_t)z.re, TDR_SYM_W);
  q.im = (tdr_num_t)TDR_SAT(eq_level(z.im) - (tdr_acc_t)z.im, TDR_SYM_W);
  tdr_cplx_t back = tdr_rotate(q, (uint16_t)((65536 - phase) & 0xffff));
  error[0] = 16 * (tdr_acc_t)back.re;
  error[1] = 16 * (tdr_acc_t)back.im;
}

/* Gradient of one history row, and the convergence weights of lane 0 */
static void eq_row_gradient(const tdr_eq_t *eq, const eq_row_t *row, tap_acc_t gradient,
                            tdr_acc_t weight[2])
{
  memset(gradient, 0, sizeof(tap_acc_t));
  for (int u = 0; u < eq->lanes; u++) {
    tdr_acc_t error[2][2];
    for (int out = 0; out < 2; out++) {
      tdr_cplx_t y = row->output[u][out];
      int rule = row->info[u].rule[out];
      int pair = rule == RULE_PAIR || rule == RULE_POWER;
      if (rule == RULE_PSCMA) {
        /* The aligned pair in the polarization-switched basis, psi = 0 */
        int lead = row->lead;
        tdr_acc_t a_re = row->lead_symbol[u].re;
        tdr_acc_t a_im = row->lead_symbol[u].im;
        tdr_acc_t b_re = row->output[u][1 - lead].re;
        tdr_acc_t b_im = row->output[u][1 - lead].im;
        tdr_acc_t c;
        tdr_acc_t s;
        tdr_rotate_coefficients(row->psi[u], &c, &s);
        /* b turned by -psi and a by +psi, without rounding */
        tdr_acc_t b_turned_re = b_re * c + b_im * s;
        tdr_acc_t b_turned_im = b_im * c - b_re * s;
        tdr_acc_t a_turned_re = a_re * c - a_im * s;
        tdr_acc_t a_turned_im = a_im * c + a_re * s;

        /* Basis on psi (q = 0) and on psi plus a quarter turn (q = 1), one rounding each */
        tdr_acc_t hyp[2][8];
        tdr_acc_t hyp_mu[2];
        tdr_acc_t hyp_mv[2];
        for (int q = 0; q < 2; q++) {
          tdr_acc_t br = q ? b_turned_im : b_turned_re;
          tdr_acc_t bi = q ? -b_turned_re : b_turned_im;
          tdr_acc_t ar = q ? -a_turned_im : a_turned_re;
          tdr_acc_t ai = q ? a_turned_re : a_turned_im;
          hyp[q][0] = TDR_RSHR(16384 * a_re + br, 14);
          hyp[q][1] = TDR_RSHR(16384 * a_im + bi, 14);
          hyp[q][2] = TDR_RSHR(16384 * a_re - br, 14);
          hyp[q][3] = TDR_RSHR(16384 * a_im - bi, 14);
          hyp[q][4] = TDR_RSHR(16384 * b_re + ar, 14);
          hyp[q][5] = TDR_RSHR(16384 * b_im + ai, 14);
          hyp[q][6] = TDR_RSHR(ar - 16384 * b_re, 14);
          hyp[q][7] = TDR_RSHR(ai - 16384 * b_im, 14);
          hyp_mu[q] = TDR_SHR(hyp[q][0] * hyp[q][0] + hyp[q][1] * hyp[q][1], 4);
          hyp_mv[q] = TDR_SHR(hyp[q][2] * hyp[q][2] + hyp[q][3] * hyp[q][3], 4);
        }
        tdr_acc_t weaker0 = hyp_mu[0] < hyp_mv[0] ? hyp_mu[0] : hyp_mv[0];
        tdr_acc_t weaker1 = hyp_mu[1] < hyp_mv[1] ? hyp_mu[1] : hyp_mv[1];
        int q = weaker1 < weaker0;
        tdr_acc_t u_re = hyp[q][0];
        tdr_acc_t u_im = hyp[q][1];
        tdr_acc_t v_re = hyp[q][2];
        tdr_acc_t v_im = hyp[q][3];
        tdr_acc_t ub_re = hyp[q][4];
        tdr_acc_t ub_im = hyp[q][5];
        tdr_acc_t vb_re = hyp[q][6];
        tdr_acc_t vb_im = hyp[q][7];
        tdr_acc_t mu = hyp_mu[q];
        tdr_acc_t mv = hyp_mv[q];
        tdr_acc_t d_u = (tdr_acc_t)TDR_SAT(32768 - mu - 2 * mv, 16);
        tdr_acc_t d_v = (tdr_acc_t)TDR_SAT(32768 - mv - 2 * mu, 16);
        if (u == 0) {
          weight[out] = eq_abs(mu >= mv ? d_u : d_v);
        }
        if (!row->info[u].flag) {
          error[out][0] = 0;
          error[out][1] = 0;
        } else if (out == lead) {
          error[out][0] = (tdr_acc_t)TDR_SAT(TDR_SHR(u_re * d_u + v_re * d_v, EQ_ERROR_SHIFT), 16);
          error[out][1] = (tdr_acc_t)TDR_SAT(TDR_SHR(u_im * d_u + v_im * d_v, EQ_ERROR_SHIFT), 16);
        } else {
          /* The lagging output's error in its own frame */
          error[out][0] = (tdr_acc_t)TDR_SAT(TDR_SHR(ub_re * d_u - vb_re * d_v, EQ_ERROR_SHIFT), 16);
          error[out][1] = (tdr_acc_t)TDR_SAT(TDR_SHR(ub_im * d_u - vb_im * d_v, EQ_ERROR_SHIFT), 16);
        }
        continue;
      }
      tdr_cplx_t partner = row->info[u].first[out] ? row->next[u][out] : row->prev[u][out];
      tdr_acc_t d;
      tdr_acc_t pair_error = 0;
      if (pair) {
        pair_error = eq_pair_error(y, partner);
        if (rule == RULE_PAIR) {
          d = pair_error;
        } else {
          tdr_acc_t target = eq_power(y) >= eq_power(partner) ? 32768 : 0;
          d = (tdr_acc_t)TDR_SAT(target - TDR_SHR(eq_power(y), 3), 16);
        }
      } else {
        d = eq_modulus_error(y, rule == RULE_NONE ? RULE_CMA : rule, row->info[u].radius[out]);
      }
      if (u == 0) {
        /* The 16-QAM formats weigh the ring distance, whatever the rule */
        if (pair) {
          weight[out] = eq_abs(pair_error);
        } else if (row->info[u].qam[out]) {
          tdr_acc_t ring = 3 * eq_abs(eq_modulus_error(y, RULE_RDE, 0));
          weight[out] = ring > EQ_WEIGHT_MAX ? EQ_WEIGHT_MAX : ring;
        } else {
          weight[out] = eq_abs(d);
        }
      }
      if (!row->info[u].flag || rule == RULE_NONE || (rule == RULE_DD && !row->phase_valid)) {
        error[out][0] = 0;
        error[out][1] = 0;
      } else if (rule == RULE_DD) {
        eq_dd_error(y, row->phase[u][out], error[out]);
      } else if (pair) {
        error[out][0] = (tdr_acc_t)TDR_SAT(TDR_SHR((tdr_acc_t)y.re * d, EQ_PAIR_SHIFT), 16);
        error[out][1] = (tdr_acc_t)TDR_SAT(TDR_SHR((tdr_acc_t)y.im * d, EQ_PAIR_SHIFT), 16);
      } else {
        error[out][0] = TDR_SHR((tdr_acc_t)y.re * d, EQ_ERROR_SHIFT);
        error[out][1] = TDR_SHR((tdr_acc_t)y.im * d, EQ_ERROR_SHIFT);
      }
    }
    for (int filter = 0; filter < TDR_FILTERS; filter++) {
      int out = filter / 2;
      int pol = filter % 2;
      int lead_input = row->info[u].rule[out] == RULE_PSCMA && out == row->lead;
      for (int j = 0; j < TDR_TAPS; j++) {
        tdr_cplx_t r = lead_input ? row->lead_regressor[u][pol][j] : row->regressor[u][pol][j];
        gradient[filter][j][0] += error[out][0] * r.re + error[out][1] * r.im;
        gradient[filter][j][1] += error[out][1] * r.re - error[out][0] * r.im;
      }
    }
  }
}

static int eq_singular_test(const tap_acc_t master)
{
  tdr_acc_t tap[TDR_FILTERS][2];
  for (int f = 0; f < TDR_FILTERS; f++) {
    tap[f][0] = eq_filter_tap(master[f][4][0]);
    tap[f][1] = eq_filter_tap(master[f][4][1]);
  }
  tdr_acc_t re = tap[XX][0] * tap[YY][0] - tap[XX][1] * tap[YY][1] -
                 (tap[XY][0] * tap[YX][0] - tap[XY][1] * tap[YX][1]);
  tdr_acc_t im = tap[XX][0] * tap[YY][1] + tap[XX][1] * tap[YY][0] -
                 (tap[XY][0] * tap[YX][1] + tap[XY][1] * tap[YX][0]);
  re = TDR_SHR(re, EQ_FILTER_FRACTION);
  im = TDR_SHR(im, EQ_FILTER_FRACTION);
  return eq_abs(re) + eq_abs(im) < EQ_SINGULAR_LIMIT;
}

static void eq_rebuild(tap_acc_t master)
{
  tap_acc_t old;
  memcpy(old, master, sizeof(tap_acc_t));
  for (int k = 0; k < TDR_TAPS; k++) {
    master[YY][k][0] = old[XX][TDR_TAPS - 1 - k][0];
    master[YY][k][1] = eq_negate(old[XX][TDR_TAPS - 1 - k][1]);
    master[YX][k][0] = eq_negate(old[XY][TDR_TAPS - 1 - k][0]);
    master[YX][k][1] = old[XY][TDR_TAPS - 1 - k][1];
  }
}

void tdr_eq_step(tdr_eq_t *eq, const tdr_eq_in_t *in, tdr_eq_out_t *out)
{
  int n = eq->n;
  int64_t t = eq->cycle;

  /* Generations of the two outputs */
  tdr_mark_t mark_x = in->side.commit_x;
  tdr_mark_t mark_y = in->side.commit_y;
  tdr_gen_track_step(&eq->track[0], &in->pend, in->pol_swap ? mark_y : mark_x);
  tdr_gen_track_step(&eq->track[1], &in->pend, in->pol_swap ? mark_x : mark_y);

  /*
   * Block size, step and threshold follow output 0's generation in force for
   * the input beat. In the commit beat that is the pending one (new_o of the
   * tracker), the literal reading of a per-beat setting.
   */
  const tdr_gen_cfg_t *cfg_now = &eq->track[0].cfg_new;
  unsigned block_log2 = cfg_now->eq.block_log2;
  unsigned mu_shift = cfg_now->eq.mu_shift;
  unsigned threshold = cfg_now->eq.converge_threshold;

  /* Rules of this beat's update lanes */
  lane_info_t info[TDR_UPDATE_LANES_MAX];
  for (int u = 0; u < eq->lanes; u++) {
    int lane = eq->lane_index[u];
    for (int o = 0; o < 2; o++) {
      tdr_format_t format = tdr_gen_format(&eq->track[o], lane);
      info[u].rule[o] = eq_rule(format, in->side.acq);
      info[u].qam[o] = format == TDR_FMT_PM_16QAM || format == TDR_FMT_SP_128QAM;
      info[u].radius[o] = info[u].qam[o] ? EQ_QAM_RADIUS : (tdr_num_t)tdr_gen_cfg(&eq->track[o], lane)->eq.radius;
    }
    info[u].flag = in->side.valid && !((in->erase >> lane) & 1);
  }

  /* Pair phase of each lane of the input beat for transmitted x, then per output */
  int phase[TDR_MAX_SYM_PER_CLK];
  int commit = in->side.commit_x.valid;
  int commit_lane = in->side.commit_x.lane;
  int slip = in->side.slip.valid;
  int slip_lane = in->side.slip.lane;
  for (int k = 0; k < n; k++) {
    int p = (commit && commit_lane <= k) ? (commit_lane & 1) : (in->pend.force ? 0 : eq->pair_phase);
    if (slip && slip_lane <= k && !(commit && slip_lane < commit_lane && commit_lane <= k)) {
      p ^= 1;
    }
    phase[k] = p;
  }
  int odd_delay = eq->delay & 1;
  int count = in->side.valid && in->side.acq != TDR_ACQ_RESET && in->side.acq != TDR_ACQ_TIMING &&
              !in->side.commit_x.valid && !in->side.commit_y.valid && !in->side.slip.valid &&
              !in->pend.force && !in->clear;
  for (int u = 0; u < eq->lanes; u++) {
    int p = phase[eq->lane_index[u]];
    info[u].first[0] = !(p ^ (in->pol_swap & odd_delay));
    info[u].first[1] = !(p ^ (!in->pol_swap && odd_delay));
    count &= !((in->erase >> eq->lane_index[u]) & 1);
    for (int o = 0; o < 2; o++) {
      count &= info[u].rule[o] == RULE_PAIR || info[u].rule[o] == RULE_POWER;
    }
  }

  /* Input registers, zeroed by a clear */
  memmove(eq->input[0], eq->input[1], sizeof(eq->input[0]) * 2);
  memcpy(eq->input[2][0], in->data.x, sizeof(eq->input[2][0]));
  memcpy(eq->input[2][1], in->data.y, sizeof(eq->input[2][1]));
  if (in->clear) {
    memset(eq->input, 0, sizeof(eq->input));
    for (int i = 0; i < EQ_LEAD_BEATS; i++) {
      eq->sample_beat[i] = -1;
    }
  }
  eq->sample_beat[t % EQ_LEAD_BEATS] = t;
  memcpy(eq->samples[t % EQ_LEAD_BEATS], eq->input[2], sizeof(eq->samples[0]));

  /* Filter beat t-1 with the taps in force during cycle t */
  tdr_num_t taps[TDR_FILTERS][TDR_TAPS][2];
  for (int f = 0; f < TDR_FILTERS; f++) {
    for (int j = 0; j < TDR_TAPS; j++) {
      taps[f][j][0] = eq_filter_tap(eq->master[f][j][0]);
      taps[f][j][1] = eq_filter_tap(eq->master[f][j][1]);
    }
  }
  eq_out_beat_t beat;
  memset(&beat, 0, sizeof(beat));
  for (int k = 0; k < n; k++) {
    beat.x[k] = eq_lane_output(eq, taps, 0, k);
    beat.y[k] = eq_lane_output(eq, taps, 1, k);
  }
  beat.erase = eq->prev_erase;
  beat.side = eq->prev_side;

  eq_row_t *row = &eq->rows[(t - 1 + eq->row_count) % eq->row_count];
  row->beat = t - 1;
  for (int u = 0; u < eq->lanes; u++) {
    int lane = eq->lane_index[u];
    for (int pol = 0; pol < 2; pol++) {
      for (int j = 0; j < TDR_TAPS; j++) {
        row->regressor[u][pol][j] = eq_sample(eq, pol, 2 * lane + 4 - j);
      }
    }
    row->output[u][0] = beat.x[lane];
    row->output[u][1] = beat.y[lane];
    row->info[u] = eq->prev_info[u];
    row->next[u][0] = beat.x[lane + 1];
    row->next[u][1] = beat.y[lane + 1];
    if (lane > 0) {
      row->prev[u][0] = beat.x[lane - 1];
      row->prev[u][1] = beat.y[lane - 1];
    } else if (t - 2 >= 0 && t - 2 > eq->last_clear) {
      row->prev[u][0] = eq->last_out[0];
      row->prev[u][1] = eq->last_out[1];
    } else {
      memset(row->prev[u], 0, sizeof(row->prev[u]));
    }
  }
  row->count = eq->prev_count;
  eq->output_beat[(t - 1) % EQ_LEAD_BEATS] = t - 1;
  memcpy(eq->outputs[(t - 1) % EQ_LEAD_BEATS][0], beat.x, sizeof(beat.x));
  memcpy(eq->outputs[(t - 1) % EQ_LEAD_BEATS][1], beat.y, sizeof(beat.y));
  row->lead = eq->prev_swap;
  for (int u = 0; u < eq->lanes; u++) {
    int64_t lead_position = (int64_t)n * (t - 1) + eq->lane_index[u] - eq->delay;
    int64_t lead_beat = lead_position >= 0 ? lead_position / n : -1;
    int lead_lane = lead_position >= 0 ? (int)(lead_position % n) : 0;
    for (int pol = 0; pol < 2; pol++) {
      for (int j = 0; j < TDR_TAPS; j++) {
        row->lead_regressor[u][pol][j] =
            lead_beat >= 0 ? eq_kept_sample(eq, lead_beat, pol, 2 * lead_lane + 4 - j) : (tdr_cplx_t){0, 0};
      }
    }
    memset(&row->lead_symbol[u], 0, sizeof(row->lead_symbol[u]));
    if (lead_beat >= 0 && lead_beat > eq->last_clear &&
        eq->output_beat[lead_beat % EQ_LEAD_BEATS] == lead_beat) {
      row->lead_symbol[u] = eq->outputs[lead_beat % EQ_LEAD_BEATS][row->lead][lead_lane];
    }
  }
  eq->last_out[0] = beat.x[n - 1];
  eq->last_out[1] = beat.y[n - 1];

  memcpy(eq->prev_info, info, sizeof(info));
  eq->prev_count = count;
  eq->prev_swap = in->pol_swap;
  eq->prev_erase = in->erase;
  eq->prev_side = in->side;

  /* The row of beat t - 7 - RB returns now with the carrier phases of this cycle */
  int64_t returning = t - tdr_eq_latency(eq->n) - eq->return_delay;
  if (returning >= 0) {
    eq_row_t *back = &eq->rows[returning % eq->row_count];
    if (back->beat == returning) {
      for (int u = 0; u < eq->lanes; u++) {
        back->phase[u][0] = in->pol_swap ? in->phase_y[u] : in->phase_x[u];
        back->phase[u][1] = in->pol_swap ? in->phase_x[u] : in->phase_y[u];
      }
      back->phase_valid = in->phase_valid;
      memcpy(back->psi, eq->psi_history[1], sizeof(back->psi));
    }
  }

  /* psi of this cycle's return, used by the row that returns two cycles later */
  memcpy(eq->psi_history[1], eq->psi_history[0], sizeof(eq->psi_history[0]));
  for (int u = 0; u < eq->lanes; u++) {
    eq->psi_history[0][u] = in->phase_valid ? (uint16_t)(in->phase_y[u] - in->phase_x[u]) : 0;
  }

  /* Accumulator term of beat c = t - RB - 13 */
  tap_acc_t gradient;
  memset(gradient, 0, sizeof(gradient));
  int lane0_counts = 0;
  tdr_acc_t weight[2] = {0, 0};
  int64_t c = t - eq->return_delay - EQ_GRADIENT_DELAY;
  const eq_row_t *old_row = c >= 0 ? &eq->rows[c % eq->row_count] : NULL;
  int gate = old_row != NULL && old_row->beat == c && eq->last_disrupt < c;
  unsigned row_rules = 0;
  if (gate) {
    eq_row_gradient(eq, old_row, gradient, weight);
    for (int u = 0; u < eq->lanes; u++) {
      for (int o = 0; o < 2; o++) {
        int rule = old_row->info[u].rule[o];
        if (old_row->info[u].flag && rule != RULE_NONE && !(rule == RULE_DD && !old_row->phase_valid)) {
          row_rules |= 1u << rule;
        }
      }
    }
    int rule0 = old_row->info[0].rule[0];
    lane0_counts = old_row->info[0].flag && rule0 != RULE_NONE &&
                   !(rule0 == RULE_DD && !old_row->phase_valid);
  }

  /*
   * The hold flag is registered, so a hold cycle restarts the adaptation at
   * the edge that ends the next cycle. A rebuild is a restart edge as well.
   */
  int hold_now = in->clear || in->side.acq == TDR_ACQ_RESET || in->side.acq == TDR_ACQ_TIMING;
  int hold = eq->hold_q;
  int start = eq->start_q;
  eq->hold_q = hold_now;
  eq->start_q = in->start;
  int slot = (int)(t % (EQ_TEST_DELAY + 2));
  int rebuild = 0;
  if (eq->test_valid[slot]) {
    int count = eq->test_small[slot] ? eq->small_count + 1 : 0;
    eq->small_count = count;
    rebuild = count >= EQ_SINGULAR_RUN;
    eq->test_valid[slot] = 0;
  }

  int converged_next = eq->filtered < (tdr_acc_t)threshold;
  int wrote = 0;
  unsigned written_rules = 0;
  eq->snapshot_pending |= in->snapshot;

  if (hold) {
    eq_start_taps(eq->master, start);
    rebuild = 0;
  } else if (rebuild) {
    eq_rebuild(eq->master);
  }

  if (hold || rebuild) {
    memset(eq->accumulator, 0, sizeof(tap_acc_t));
    eq->counter = 0;
    eq->small_count = 0;
    memset(eq->test_valid, 0, sizeof(eq->test_valid));
    eq->step1_valid = 0;
    eq->step2_valid = 0;
    eq->step3_valid = 0;
    eq->acc_rules = 0;
    eq->last_disrupt = t;
    wrote = 1;
    if (hold) {
      eq->filtered = EQ_FILTER_IDLE;
    }
  } else {
    /* Step stage 3 writes the master taps */
    if (eq->step3_valid) {
      for (int f = 0; f < TDR_FILTERS; f++) {
        for (int j = 0; j < TDR_TAPS; j++) {
          for (int part = 0; part < 2; part++) {
            eq->master[f][j][part] =
                (tdr_acc_t)TDR_SAT(eq->master[f][j][part] + eq->step3_delta[f][j][part], EQ_MASTER_W);
          }
        }
      }
      wrote = 1;
      written_rules = eq->step3_rules;
      /* A step of a block that added only zeros is not tested */
      int test_slot = (int)((t + 1 + EQ_TEST_DELAY) % (EQ_TEST_DELAY + 2));
      eq->test_valid[test_slot] = eq->step3_counts;
      eq->test_small[test_slot] = eq_singular_test(eq->master);
    }

    /* Stage 2 shifts, stage 1 adds the rounding half */
    eq->step3_valid = eq->step2_valid;
    eq->step3_counts = eq->step2_counts;
    eq->step3_rules = eq->step2_rules;
    eq->step2_rules = eq->step1_rules;
    if (eq->step2_valid) {
      int s = eq->step2_shift;
      for (int f = 0; f < TDR_FILTERS; f++) {
        for (int j = 0; j < TDR_TAPS; j++) {
          for (int part = 0; part < 2; part++) {
            eq->step3_delta[f][j][part] =
                s == 0 ? eq->step2_sum[f][j][part] : (tdr_acc_t)TDR_RSHR(eq->step2_sum[f][j][part], s);
          }
        }
      }
    }
    eq->step2_valid = eq->step1_valid;
    eq->step2_counts = eq->step1_counts;
    if (eq->step1_valid) {
      memcpy(eq->step2_sum, eq->step1_sum, sizeof(tap_acc_t));
      eq->step2_shift = eq->step1_shift;
    }

    /* Accumulate, and close the block */
    unsigned mask = (1u << block_log2) - 1u;
    int block_end = (eq->counter & mask) == mask;
    for (int f = 0; f < TDR_FILTERS; f++) {
      for (int j = 0; j < TDR_TAPS; j++) {
        for (int part = 0; part < 2; part++) {
          eq->accumulator[f][j][part] += gradient[f][j][part];
        }
      }
    }
    eq->acc_rules |= row_rules;
    eq->step1_valid = block_end;
    eq->step1_counts = block_end && c > eq->last_disrupt;
    if (block_end) {
      eq->step1_rules = eq->acc_rules;
      eq->acc_rules = 0;
      memcpy(eq->step1_sum, eq->accumulator, sizeof(tap_acc_t));
      eq->step1_shift = (int)(mu_shift + block_log2);
      memset(eq->accumulator, 0, sizeof(tap_acc_t));
    }
    eq->counter = (eq->counter + 1) & EQ_COUNTER_MASK;

    if (lane0_counts) {
      tdr_acc_t sample = TDR_SHR(weight[0] + weight[1], 1);
      eq->filtered = eq->filtered + TDR_SHR(sample - eq->filtered, 6);
    }
  }

  eq->snapshot_done = 0;
  if (wrote && eq->snapshot_pending) {
    for (int f = 0; f < TDR_FILTERS; f++) {
      for (int j = 0; j < TDR_TAPS; j++) {
        eq->taps_out[f][j].re = eq_filter_tap(eq->master[f][j][0]);
        eq->taps_out[f][j].im = eq_filter_tap(eq->master[f][j][1]);
      }
    }
    eq->snapshot_pending = 0;
    eq->snapshot_done = 1;
    eq->snapshot_rules = written_rules;
  }
  eq->singular = rebuild;
  eq->converged = converged_next;

  /*
   * Pair phase correction from the row that returned six cycles ago, and the
   * held phase that the next input beat starts from.
   */
  int toggle = 0;
  int64_t counted = t - EQ_PAIR_DELAY - tdr_eq_latency(n) - eq->return_delay;
  if (counted >= 1 && counted > eq->last_clear && counted > eq->last_toggle) {
    const eq_row_t *pair_row = &eq->rows[counted % eq->row_count];
    if (pair_row->beat == counted && pair_row->count) {
      tdr_acc_t cost_followed = 0;
      tdr_acc_t cost_other = 0;
      for (int u = 0; u < eq->lanes; u++) {
        for (int o = 0; o < 2; o++) {
          int first = pair_row->info[u].first[o];
          tdr_cplx_t y = pair_row->output[u][o];
          cost_followed += eq_abs(eq_pair_error(y, first ? pair_row->next[u][o] : pair_row->prev[u][o]));
          cost_other += eq_abs(eq_pair_error(y, first ? pair_row->prev[u][o] : pair_row->next[u][o]));
        }
      }
      if (cost_other < cost_followed) {
        eq->pair_run++;
        if (eq->pair_run >= EQ_PAIR_RUN) {
          eq->pair_run = 0;
          toggle = 1;
        }
      } else if (cost_other > cost_followed) {
        eq->pair_run = 0;
      }
    }
  }
  eq->pair_phase = phase[n - 1] ^ toggle;
  if (toggle) {
    eq->last_toggle = t;
  }
  if (in->clear) {
    eq->pair_phase = 0;
    eq->pair_run = 0;
    eq->last_clear = t;
  }
  eq->delay = tdr_min((int)in->link.pol_delay, TDR_MAX_POL_DELAY);

  /* Outputs after the edge */
  eq_out_beat_t leaving;
  tdr_pipe_step(&eq->out_pipe, &beat, &leaving);
  memset(out, 0, sizeof(*out));
  memcpy(out->data.x, leaving.x, sizeof(leaving.x));
  memcpy(out->data.y, leaving.y, sizeof(leaving.y));
  out->data.erase = leaving.erase;
  out->data.side = leaving.side;
  if (tdr_drop_step(&eq->drop, in->clear)) {
    out->data.side.valid = 0;
    out->data.erase = 0;
  }
  memcpy(out->taps, eq->taps_out, sizeof(eq->taps_out));
  out->converged = eq->converged;
  out->singular = eq->singular;
  out->snapshot_done = eq->snapshot_done;
  out->snapshot_rules = eq->snapshot_rules;

  eq->cycle++;
}
