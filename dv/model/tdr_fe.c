/* Model of the front end (tdr_fe) */
#include "tdr_model_int.h"

#define FE_HISTORY 32
#define FE_LANES 4
#define FE_SKEW_STEPS 64
#define FE_DC_DELAY 5
#define FE_TRAIN_DELAY 17
#define FE_POWER_DELAY 8
#define FE_GAIN_RESET 4096

typedef struct {
  unsigned dc_shift;
  int skew[FE_LANES];
  unsigned agc_target;
  unsigned agc_shift;
  unsigned los_threshold;
  unsigned los_hold;
} fe_settings_t;

/* What the unit holds in one cycle */
typedef struct {
  tdr_acc_t dc[FE_LANES];
  tdr_acc_t coefficient[2];
  tdr_acc_t gain[FE_LANES];
  fe_settings_t active;
} fe_cycle_t;

struct tdr_fe {
  int n;
  int log2_samples;
  int64_t cycle;
  fe_settings_t active;

  int8_t adc[FE_HISTORY][FE_LANES][TDR_MAX_SAMPLES];
  tdr_acc_t dc_value[FE_HISTORY][FE_LANES][TDR_MAX_SAMPLES];
  fe_cycle_t held[FE_HISTORY];
  tdr_acc_t correlation[FE_HISTORY][2];
  tdr_acc_t square[FE_HISTORY][FE_LANES];

  tdr_acc_t dc[FE_LANES];
  tdr_acc_t coefficient[2];
  tdr_acc_t gain[FE_LANES];
  unsigned power;
  unsigned count;
  /* A signal has been seen since reset or clear, so the gains may hold */
  int live;
  int los;
  /* Gain preset: the cycle that set live, the power sum and the target it is read against */
  int64_t live_cycle;
  unsigned psum;
  unsigned preset_target;
};

static void fe_default_settings(fe_settings_t *s)
{
  memset(s, 0, sizeof(*s));
  s->dc_shift = 8;
  s->agc_target = 16384;
  s->agc_shift = 9;
  s->los_threshold = 16;
  s->los_hold = 256;
}

static void fe_clear_state(tdr_fe_t *fe)
{
  fe->live = 0;
  fe->live_cycle = -1;
  fe->psum = 0;
  fe->preset_target = 0;
  fe->cycle = 0;
  memset(fe->adc, 0, sizeof(fe->adc));
  memset(fe->dc_value, 0, sizeof(fe->dc_value));
  memset(fe->held, 0, sizeof(fe->held));
  memset(fe->correlation, 0, sizeof(fe->correlation));
  memset(fe->square, 0, sizeof(fe->square));
  memset(fe->dc, 0, sizeof(fe->dc));
  memset(fe->coefficient, 0, sizeof(fe->coefficient));
  for (int lane = 0; lane < FE_LANES; lane++) {
    fe->gain[lane] = FE_GAIN_RESET;
  }
  for (int i = 0; i < FE_HISTORY; i++) {
    for (int lane = 0; lane < FE_LANES; lane++) {
      fe->held[i].gain[lane] = FE_GAIN_RESET;
    }
    fe->held[i].active = fe->active;
  }
  fe->power = 0;
  fe->count = 0;
  fe->los = 0;
}

void tdr_fe_reset(tdr_fe_t *fe)
{
  fe_default_settings(&fe->active);
  fe_clear_state(fe);
}

tdr_fe_t *tdr_fe_new(int sym_per_clk)
{
  tdr_fe_t *fe = calloc(1, sizeof(*fe));
  fe->n = sym_per_clk;
  while ((1 << fe->log2_samples) < 2 * sym_per_clk) {
    fe->log2_samples++;
  }
  tdr_fe_reset(fe);
  return fe;
}

void tdr_fe_free(tdr_fe_t *fe) { free(fe); }

static const fe_cycle_t *fe_held(const tdr_fe_t *fe, int64_t cycle)
{
  static fe_cycle_t reset;
  static int ready;
  if (cycle < 0) {
    if (!ready) {
      for (int lane = 0; lane < FE_LANES; lane++) {
        reset.gain[lane] = FE_GAIN_RESET;
      }
      ready = 1;
    }
    reset.active = fe->active;
    return &reset;
  }
  return &fe->held[cycle % FE_HISTORY];
}

/* DC-removed sample of beat b, j reaching into b-1 and b+1 */
static tdr_acc_t fe_v(const tdr_fe_t *fe, int64_t beat, int lane, int j)
{
  int samples = 2 * fe->n;
  if (j < 0) {
    beat--;
    j += samples;
  } else if (j >= samples) {
    beat++;
    j -= samples;
  }
  if (beat < 0) {
    return 0;
  }
  return fe->dc_value[beat % FE_HISTORY][lane][j];
}

static unsigned fe_satu16(tdr_acc_t value)
{
  return value < 0 ? 0u : (value > 65535 ? 65535u : (unsigned)value);
}

/* Largest gain g0 with psum * g0^2 <= target * 2^28, bit by bit from the top */
static tdr_acc_t fe_preset_gain(unsigned psum, unsigned target)
{
  uint64_t limit = (uint64_t)target << 28;
  uint64_t g0 = 0;
  for (int bit = 15; bit >= 0; bit--) {
    uint64_t trial = g0 | (UINT64_C(1) << bit);
    if ((uint64_t)psum * trial * trial <= limit) {
      g0 = trial;
    }
  }
  return (tdr_acc_t)g0;
}

void tdr_fe_step(tdr_fe_t *fe, const tdr_fe_in_t *in, tdr_fe_out_t *out)
{
  int n = fe->n;
  int samples = 2 * n;
  int64_t t = fe->cycle;
  int shift_mean = 8 - fe->log2_samples;

  /* Registers and settings in force during cycle t */
  fe_cycle_t *now = &fe->held[t % FE_HISTORY];
  memcpy(now->dc, fe->dc, sizeof(fe->dc));
  memcpy(now->coefficient, fe->coefficient, sizeof(fe->coefficient));
  memcpy(now->gain, fe->gain, sizeof(fe->gain));
  now->active = fe->active;

  /* Stage 1 and 2: the ADC block, then DC removal with the register of cycle b+1 */
  memcpy(fe->adc[t % FE_HISTORY], in->adc, sizeof(fe->adc[0]));
  int64_t stage2 = t - 1;
  if (stage2 >= 0) {
    for (int lane = 0; lane < FE_LANES; lane++) {
      for (int j = 0; j < samples; j++) {
        tdr_acc_t a = fe->adc[stage2 % FE_HISTORY][lane][j];
        fe->dc_value[stage2 % FE_HISTORY][lane][j] = a * 4 - TDR_SHR(fe->dc[lane] + 32, 6);
      }
    }
  }

  /*
   * Beat b = t-10 leaves in cycle t+1. Beat -1 already reaches into beat 0
   * through the skew interpolator, so every beat is computed.
   */
  int64_t b = t - 10;
  tdr_acc_t result[FE_LANES][TDR_MAX_SAMPLES];
  memset(result, 0, sizeof(result));
  {
    const fe_cycle_t *skew_cycle = fe_held(fe, b + 3);
    const fe_cycle_t *coefficient_cycle = fe_held(fe, b + 7);
    const fe_cycle_t *gain_cycle = fe_held(fe, b + 9);
    tdr_acc_t r[FE_LANES][TDR_MAX_SAMPLES];
    for (int lane = 0; lane < FE_LANES; lane++) {
      int shift = -skew_cycle->active.skew[lane];
      int base = shift >> 6;
      int u = shift & (FE_SKEW_STEPS - 1);
      for (int j = 0; j < samples; j++) {
        tdr_acc_t sum = 0;
        for (int i = 0; i < 4; i++) {
          sum += fe_v(fe, b, lane, j + base + i - 1) * tdr_lagrange_weight(i, u, FE_SKEW_STEPS);
        }
        r[lane][j] = (tdr_acc_t)TDR_SAT(TDR_SHR(sum + 8192, 14), 12);
      }
    }
    for (int pol = 0; pol < 2; pol++) {
      int lane_i = 2 * pol;
      int lane_q = 2 * pol + 1;
      for (int j = 0; j < samples; j++) {
        tdr_acc_t m = coefficient_cycle->coefficient[pol] * r[lane_i][j];
        tdr_acc_t value_i = r[lane_i][j];
        tdr_acc_t value_q = (tdr_acc_t)TDR_SAT(r[lane_q][j] - TDR_SHR(m + 8192, 14), 12);
        result[lane_i][j] =
            (tdr_acc_t)TDR_SAT(TDR_SHR(value_i * gain_cycle->gain[lane_i] + 8192, 14), TDR_SMP_W);
        result[lane_q][j] =
            (tdr_acc_t)TDR_SAT(TDR_SHR(value_q * gain_cycle->gain[lane_q] + 8192, 14), TDR_SMP_W);
      }
    }
  }

  /* Training sums of the output beat, used 17 clocks after it leaves */
  tdr_acc_t *correlation = fe->correlation[(t + 1) % FE_HISTORY];
  tdr_acc_t *square = fe->square[(t + 1) % FE_HISTORY];
  for (int pol = 0; pol < 2; pol++) {
    correlation[pol] = 0;
    for (int j = 0; j < samples; j++) {
      correlation[pol] += result[2 * pol][j] * result[2 * pol + 1][j];
    }
  }
  for (int lane = 0; lane < FE_LANES; lane++) {
    square[lane] = 0;
    for (int j = 0; j < samples; j++) {
      square[lane] += result[lane][j] * result[lane][j];
    }
  }

  /* DC update from the block sum of beat t-5 */
  fe_settings_t cfg = fe->active;
  int64_t dc_beat = t - FE_DC_DELAY;
  for (int lane = 0; lane < FE_LANES; lane++) {
    tdr_acc_t sum = 0;
    if (dc_beat >= 0) {
      for (int j = 0; j < samples; j++) {
        sum += fe->adc[dc_beat % FE_HISTORY][lane][j];
      }
    }
    tdr_acc_t mean = sum * (tdr_acc_t)(1 << shift_mean);
    fe->dc[lane] = fe->dc[lane] + TDR_SHR(mean - fe->dc[lane], cfg.dc_shift);
  }

  /*
   * Coefficient and gains from the output beat of cycle t-6. The error
   * registers reset to zero, so the first update is in cycle 1, and before
   * the first output beat the sums are zero.
   */
  int64_t trained = t - (FE_TRAIN_DELAY - 11);
  /*
   * Once a signal has been seen, the gains hold while the input power of this
   * cycle is below the loss-of-signal threshold. Output beats marked not
   * valid, those before beat 0, update neither the gains nor the coefficient.
   */
  unsigned below = fe->power < cfg.los_threshold;
  int trained_valid = t - FE_TRAIN_DELAY >= 0;
  int hold = (fe->live && below) || !trained_valid;

  /* Gain preset from the power of the 16 cycles after the signal is first seen */
  int64_t since = fe->live_cycle >= 0 ? t - fe->live_cycle : -1;
  if (since >= 1 && since <= 16) {
    fe->psum = (fe->psum + fe->power) & 0xfffffu;
  }
  if (since == 16) {
    fe->preset_target = cfg.agc_target;
  }
  if (t >= 1) {
    static const tdr_acc_t zero[FE_LANES];
    const fe_cycle_t *error_cycle = fe_held(fe, t - 1);
    const tdr_acc_t *old_correlation = trained >= 1 ? fe->correlation[trained % FE_HISTORY] : zero;
    const tdr_acc_t *old_square = trained >= 1 ? fe->square[trained % FE_HISTORY] : zero;
    for (int pol = 0; pol < 2 && trained_valid; pol++) {
      tdr_acc_t c_mean = TDR_SHR(old_correlation[pol], fe->log2_samples);
      fe->coefficient[pol] = (tdr_acc_t)TDR_SAT(fe->coefficient[pol] + TDR_SHR(c_mean, 6), 16);
    }
    for (int lane = 0; lane < FE_LANES; lane++) {
      tdr_acc_t error =
          (tdr_acc_t)error_cycle->active.agc_target - TDR_SHR(old_square[lane], fe->log2_samples);
      tdr_acc_t gain = fe->gain[lane] + TDR_SHR(error, cfg.agc_shift);
      if (!hold) {
        fe->gain[lane] = gain < 0 ? 0 : (gain > 65535 ? 65535 : gain);
      }
    }
  }
  if (since == 64) {
    tdr_acc_t preset = fe_preset_gain(fe->psum, fe->preset_target);
    for (int lane = 0; lane < FE_LANES; lane++) {
      fe->gain[lane] = preset;
    }
  }

  /* Loss of signal: power of beat t-8, then the hold counter of beat t-9 */
  tdr_acc_t total = 0;
  int64_t power_beat = t - FE_POWER_DELAY;
  if (power_beat >= 0) {
    for (int lane = 0; lane < FE_LANES; lane++) {
      for (int j = 0; j < samples; j++) {
        tdr_acc_t v = fe->dc_value[power_beat % FE_HISTORY][lane][j];
        total += v * v;
      }
    }
  }
  unsigned next_count = fe_satu16((tdr_acc_t)fe->count + 1);
  fe->los = below && next_count >= cfg.los_hold;
  fe->count = below ? next_count : 0;
  /* A power of zero is no signal, whatever the threshold */
  if (!below && fe->power != 0 && !fe->live) {
    fe->live = 1;
    fe->live_cycle = t;
  }
  fe->power = fe_satu16(TDR_SHR(total, fe->log2_samples + 6));

  if (in->cfg_load) {
    fe->active.dc_shift = in->cfg_pend.dc_shift;
    fe->active.skew[0] = in->cfg_pend.skew_xi;
    fe->active.skew[1] = in->cfg_pend.skew_xq;
    fe->active.skew[2] = in->cfg_pend.skew_yi;
    fe->active.skew[3] = in->cfg_pend.skew_yq;
    fe->active.agc_target = in->cfg_pend.agc_target;
    fe->active.agc_shift = in->cfg_pend.agc_shift;
    fe->active.los_threshold = in->cfg_pend.los_threshold;
    fe->active.los_hold = in->cfg_pend.los_hold;
  }

  memset(out, 0, sizeof(*out));
  out->valid = b >= 0;
  for (int j = 0; j < samples; j++) {
    out->data.x[j].re = (tdr_num_t)result[0][j];
    out->data.x[j].im = (tdr_num_t)result[1][j];
    out->data.y[j].re = (tdr_num_t)result[2][j];
    out->data.y[j].im = (tdr_num_t)result[3][j];
  }
  out->los = fe->los;
  out->power = fe->power;
  out->gain_x = (unsigned)fe->gain[0];
  out->gain_y = (unsigned)fe->gain[2];

  fe->cycle++;
  if (in->clear) {
    fe_clear_state(fe);
    memset(out, 0, sizeof(*out));
    out->gain_x = FE_GAIN_RESET;
    out->gain_y = FE_GAIN_RESET;
  }
}
