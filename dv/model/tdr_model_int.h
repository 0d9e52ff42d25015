/* Helpers shared by the unit models */
#ifndef TDR_MODEL_INT_H
#define TDR_MODEL_INT_H

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "tdr_model.h"

#define TDR_ADC_W 8
#define TDR_SMP_W 10
#define TDR_SYM_W 12
#define TDR_TAP_W 16
#define TDR_PHASE_W 16
#define TDR_ROTATE_LATENCY 3
#define TDR_TWO_PI 6.283185307179586

/* Accumulators: exact integers, or doubles in the double build */
#ifdef TDR_MODEL_DOUBLE
typedef double tdr_acc_t;
#define TDR_SHR(value, shift) ((value) / (double)((int64_t)1 << (shift)))
#define TDR_RSHR(value, shift) ((value) / (double)((int64_t)1 << (shift)))
#define TDR_SAT(value, width) (value)
#else
typedef int64_t tdr_acc_t;
#define TDR_SHR(value, shift) tdr_floor_shift((int64_t)(value), (shift))
#define TDR_RSHR(value, shift) tdr_round_shift((int64_t)(value), (shift))
#define TDR_SAT(value, width) tdr_sat((int64_t)(value), (width))
#endif

static inline int tdr_min(int a, int b) { return a < b ? a : b; }
static inline int tdr_max(int a, int b) { return a > b ? a : b; }

/* Saturate to a signed width */
static inline int64_t tdr_sat(int64_t value, int width)
{
  int64_t high = ((int64_t)1 << (width - 1)) - 1;
  int64_t low = -((int64_t)1 << (width - 1));
  return value > high ? high : (value < low ? low : value);
}

/* Arithmetic right shift with round to nearest, ties towards plus infinity */
static inline int64_t tdr_round_shift(int64_t value, int shift)
{
  if (shift <= 0) {
    return value * ((int64_t)1 << -shift);
  }
  return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

/* Plain arithmetic right shift, rounding towards minus infinity */
static inline int64_t tdr_floor_shift(int64_t value, int shift)
{
  return shift <= 0 ? value * ((int64_t)1 << -shift) : value >> shift;
}

/* Narrowing of a computed value to a datapath width: rounded and saturated in
 * the fixed-point build, left alone in the double build. */
#ifdef TDR_MODEL_DOUBLE
#define TDR_NARROW(value, shift, width) ((double)(value) / (double)((int64_t)1 << (shift)))
#else
#define TDR_NARROW(value, shift, width) ((tdr_num_t)tdr_sat(tdr_round_shift((int64_t)(value), (shift)), (width)))
#endif

static inline uint16_t tdr_phase_wrap(int64_t phase) { return (uint16_t)(phase & 0xffff); }

/* Signed view of a phase difference, in [-2^15, 2^15) */
static inline int tdr_phase_signed(int64_t phase)
{
  return (int)(int16_t)(uint16_t)(phase & 0xffff);
}

/* Beat-wide delay line of fixed depth, a ring of whole structures */
typedef struct {
  size_t size;
  int depth;
  int head;
  unsigned char *slots;
  unsigned char *held;
} tdr_pipe_t;

void tdr_pipe_init(tdr_pipe_t *pipe, size_t size, int depth);
void tdr_pipe_clear(tdr_pipe_t *pipe);
/* Push this clock's value and return the one pushed depth clocks earlier */
void tdr_pipe_step(tdr_pipe_t *pipe, const void *in, void *out);
void tdr_pipe_free(tdr_pipe_t *pipe);

void tdr_side_clear(tdr_side_t *side);

/*
 * A clear drops every beat inside a unit: each beat that entered at or before
 * the clear clock leaves invalid. tdr_drop_step is called once per clock and
 * says whether the beat leaving after this edge is one of them.
 */
typedef struct {
  int latency;
  int left;
} tdr_drop_t;

static inline void tdr_drop_init(tdr_drop_t *drop, int latency)
{
  drop->latency = latency;
  drop->left = 0;
}

static inline int tdr_drop_step(tdr_drop_t *drop, int clear)
{
  if (clear) {
    drop->left = drop->latency;
  }
  if (drop->left > 0) {
    drop->left--;
    return 1;
  }
  return 0;
}

/* Bits of a generation that a unit uses, with its boundary in the beat */
typedef struct {
  tdr_format_t format_old;
  tdr_format_t format_new;
  tdr_gen_cfg_t cfg_old;
  tdr_gen_cfg_t cfg_new;
  int bound_valid;
  int bound_lane;
  tdr_format_t active_format;
  tdr_gen_cfg_t active_cfg;
} tdr_gen_track_t;

void tdr_gen_track_reset(tdr_gen_track_t *track);
/* One clock of tdr_gen_track for the beat with commit mark commit */
void tdr_gen_track_step(tdr_gen_track_t *track, const tdr_pend_t *pend, tdr_mark_t commit);
/* Format and configuration that lane uses in the current beat */
tdr_format_t tdr_gen_format(const tdr_gen_track_t *track, int lane);
const tdr_gen_cfg_t *tdr_gen_cfg(const tdr_gen_track_t *track, int lane);

/* Control unit: inputs and registered outputs of one clock */
typedef struct {
  int tr_valid;
  tdr_slip_t slip;
  int frame_valid;
  unsigned frame_number;
  int frame_lane;
  int fe_los;
  int tr_locked;
  int tr_track_lost;
  int eq_converged;
  int eq_singular;
  int pal_lead_swap;
  int foe_locked;
  int cpe_locked;
  int cpe_pair_random;
  int dif_overrun;
  tdr_side_t det_side;
  tdr_gen_cfg_t shadow;
  tdr_link_cfg_t link;
  tdr_model_cmd_t cmd;
} tdr_ctl_in_t;

typedef struct {
  tdr_side_t side;
  tdr_gen_cfg_t cfg_pend;
  int cfg_force;
  int cfg_load;
  int clear;
  int acquire;
  int pol_swap;
  /* eq's initial set for the beat on side, a tdr_eq_start_t */
  int eq_start;
  uint64_t sym_count;
  tdr_acq_t acq;
  int link_up;
  int track_lost;
  int in_flight;
  int arm_pending;
  int arm_accepted;
  int arm_refused;
  int arm_late;
  int arm_cancelled;
  int committed;
  int load_done;
  int assign_flip;
  int commit_done;
  int report;
  int report_mismatch;
  int los;
  int overrun;
} tdr_ctl_out_t;

typedef struct tdr_ctl tdr_ctl_t;
tdr_ctl_t *tdr_ctl_new(int sym_per_clk, const tdr_gen_cfg_t *shadow);
void tdr_ctl_reset(tdr_ctl_t *ctl, const tdr_gen_cfg_t *shadow);
/* One clock; the outputs of the next clock are then in tdr_ctl_output */
void tdr_ctl_step(tdr_ctl_t *ctl, const tdr_ctl_in_t *in);
const tdr_ctl_out_t *tdr_ctl_output(const tdr_ctl_t *ctl);
void tdr_ctl_state(const tdr_ctl_t *ctl, tdr_model_ctl_state_t *state);
void tdr_ctl_free(tdr_ctl_t *ctl);

/* Return delay taken from the package instead of the model's latencies */
void tdr_eq_set_return_delay(tdr_eq_t *eq, int return_delay);
void tdr_cpe_set_return_delay(tdr_cpe_t *cpe, int return_delay);

/* cpe's stage offsets in clocks after the input: A_c, A_e, A_f and A_u */
int tdr_cpe_coarse_read(int sym_per_clk);
int tdr_cpe_coarse_done(int sym_per_clk);
int tdr_cpe_fine_read(int sym_per_clk);
int tdr_cpe_unwrap(int sym_per_clk);

/* Fine-stage cases that cpe's model met since its reset, for the unit testbench */
typedef struct {
  /* Middle-ring symbols turned by s = +1 and s = -1 */
  long middle[2];
  /* Fine inputs with a component at the 12-bit rail */
  long rail;
  /* Neighbouring coarse estimates on either side of +/-pi/4 */
  long straddle;
} tdr_cpe_cases_t;

void tdr_cpe_cases(const tdr_cpe_t *cpe, tdr_cpe_cases_t *cases);

/* foe's LO integrator L and slewed word S as held for the next step */
void tdr_foe_lo(const tdr_foe_t *foe, int64_t *integrator, int64_t *slewed);

/* Fourth power and its selection by format (foe and cpe) */
tdr_cplx_t tdr_fourth_power(tdr_cplx_t s);
int tdr_fourth_selected(tdr_format_t format, tdr_cplx_t s);
/* Vectoring CORDIC of foe and cpe, angle of (x, y) in 2^16 per turn */
tdr_acc_t tdr_cordic_angle(tdr_acc_t x, tdr_acc_t y);

/* Coefficients of tdr_rotate for a phase, in Q14 (exact in the double build) */
void tdr_rotate_coefficients(uint16_t phase, tdr_acc_t *c, tdr_acc_t *s);

/* Cubic Lagrange interpolator weight i at u / steps in Q14 */
int tdr_lagrange_weight(int i, int u, int steps);

/* Bits of one lane from its det label and the reference quadrants */
uint8_t tdr_dif_demap(tdr_format_t format, uint8_t label, int rx, int ry);

/* Deterministic generator for stimulus (xoshiro128**) */
typedef struct {
  uint32_t s[4];
} tdr_rng_t;

void tdr_rng_seed(tdr_rng_t *rng, uint64_t seed);
uint32_t tdr_rng_next(tdr_rng_t *rng);
double tdr_rng_uniform(tdr_rng_t *rng);
double tdr_rng_gauss(tdr_rng_t *rng);

#endif
