/* Transaction-level reference model of the tdr receiver */
#ifndef TDR_MODEL_H
#define TDR_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Sizes */
#define TDR_MAX_SYM_PER_CLK 64
#define TDR_MAX_SAMPLES (2 * TDR_MAX_SYM_PER_CLK)
#define TDR_ADC_LANES 4
#define TDR_UPDATE_LANES_MAX 4
#define TDR_TAPS 9
#define TDR_FILTERS 4
#define TDR_QPSK_AMPLITUDE 256
#define TDR_MAX_POL_DELAY 32
#define TDR_MIN_POL_DELAY 8

/* ADC lane order in tdr_model_step */
enum { TDR_XI = 0, TDR_XQ = 1, TDR_YI = 2, TDR_YQ = 3 };

/*
 * The fixed-point build carries integers in tdr_num_t and matches the RTL bit
 * for bit. The double build (-DTDR_MODEL_DOUBLE) runs the same algorithms with
 * no rounding or saturation, at the same scale.
 */
#ifdef TDR_MODEL_DOUBLE
typedef double tdr_num_t;
#else
typedef int32_t tdr_num_t;
#endif

typedef struct {
  tdr_num_t re;
  tdr_num_t im;
} tdr_cplx_t;

/* tdr_pkg::format_e */
typedef enum {
  TDR_FMT_PM_QPSK = 0,
  TDR_FMT_PM_16QAM = 1,
  TDR_FMT_PS_QPSK = 2,
  TDR_FMT_SP_128QAM = 3,
  TDR_FMT_PPM_QPSK = 4
} tdr_format_t;

/* tdr_pkg::acq_e */
typedef enum {
  TDR_ACQ_RESET = 0,
  TDR_ACQ_TIMING = 1,
  TDR_ACQ_EQUALIZE = 2,
  TDR_ACQ_CARRIER = 3,
  TDR_ACQ_SEARCH = 4,
  TDR_ACQ_UP = 5
} tdr_acq_t;

/* Configuration, field for field as cfg_t and link_cfg_t in tdr_pkg */
typedef struct {
  unsigned dc_shift;
  int skew_xi;
  int skew_xq;
  int skew_yi;
  int skew_yq;
  unsigned agc_target;
  unsigned agc_shift;
  unsigned los_threshold;
  unsigned los_hold;
} tdr_fe_cfg_t;

typedef struct {
  unsigned kp_shift;
  unsigned ki_shift;
  unsigned kc_shift;
  unsigned preset_enable;
} tdr_tr_cfg_t;

typedef struct {
  unsigned mu_shift;
  unsigned block_log2;
  unsigned radius;
  unsigned converge_threshold;
} tdr_eq_cfg_t;

typedef struct {
  unsigned ppm_hold;
} tdr_pal_cfg_t;

typedef struct {
  unsigned block_log2;
  unsigned lo_enable;
  unsigned lo_shift;
  unsigned lo_slew;
} tdr_foe_cfg_t;

typedef struct {
  unsigned window;
  unsigned window_fine;
  unsigned slip_threshold;
} tdr_cpe_cfg_t;

typedef struct {
  tdr_format_t format;
  uint32_t frame_len;
  tdr_fe_cfg_t fe;
  tdr_tr_cfg_t tr;
  tdr_eq_cfg_t eq;
  tdr_pal_cfg_t pal;
  tdr_foe_cfg_t foe;
  tdr_cpe_cfg_t cpe;
} tdr_gen_cfg_t;

typedef struct {
  unsigned pol_delay;
  unsigned report_delay;
  uint32_t flip_timeout;
} tdr_link_cfg_t;

/*
 * Reset values of the registers that hold a generation and the link. The
 * timing loop shifts depend on the build, so tdr_gen_cfg_reset takes N and
 * tdr_gen_cfg_default gives the values of N = 8.
 */
void tdr_gen_cfg_reset(tdr_gen_cfg_t *cfg, int sym_per_clk);
void tdr_gen_cfg_default(tdr_gen_cfg_t *cfg);
void tdr_link_cfg_default(tdr_link_cfg_t *link);

/* Beat sideband, as side_t */
typedef struct {
  int valid;
  int lane;
} tdr_mark_t;

typedef struct {
  int valid;
  tdr_mark_t commit_x;
  tdr_mark_t commit_y;
  tdr_mark_t frame_x;
  tdr_mark_t frame_y;
  tdr_mark_t slip;
  int slip_drop;
  /* PPM pair phase of lane 0, from pal on */
  int pair_phase;
  tdr_acq_t acq;
} tdr_side_t;

/* Slip report of tr, as slip_t */
typedef struct {
  int valid;
  int drop;
  int lane;
} tdr_slip_t;

/* Sample beat: 2N complex samples per polarization, smp_t scale */
typedef struct {
  tdr_cplx_t x[TDR_MAX_SAMPLES];
  tdr_cplx_t y[TDR_MAX_SAMPLES];
} tdr_smp_beat_t;

/* Symbol beat: N complex symbols per polarization, sym_t scale */
typedef struct {
  tdr_cplx_t x[TDR_MAX_SYM_PER_CLK];
  tdr_cplx_t y[TDR_MAX_SYM_PER_CLK];
  uint64_t erase;
  tdr_side_t side;
} tdr_sym_beat_t;

/* Decisions of det, as decision_t */
typedef struct {
  uint8_t label[TDR_MAX_SYM_PER_CLK];
  uint8_t reliability[TDR_MAX_SYM_PER_CLK];
  uint64_t erase;
  tdr_side_t side;
} tdr_dec_beat_t;

/* Output stream beat */
typedef struct {
  int tvalid;
  uint16_t tdata[TDR_MAX_SYM_PER_CLK];
  uint8_t tuser;
} tdr_axis_beat_t;

/* Generation switch request at a unit from eq on (format_pend_i, cfg_pend_i, cfg_force_i) */
typedef struct {
  tdr_format_t format;
  tdr_gen_cfg_t cfg;
  int force;
} tdr_pend_t;

/*
 * Units. Every step function is one clock: it takes what the unit's input
 * ports carry in that clock and returns what its output ports carry after the
 * edge, so a unit's output appears <unit>_latency(N) calls after its input.
 * clear is the synchronous datapath clear: every beat inside the unit leaves
 * invalid, and the state returns to reset with the generations kept. All
 * units start in their reset state; tdr_<unit>_reset returns them there.
 */

/* tdr_fe */
typedef struct tdr_fe tdr_fe_t;
typedef struct {
  int8_t adc[TDR_ADC_LANES][TDR_MAX_SAMPLES];
  tdr_fe_cfg_t cfg_pend;
  int cfg_load;
  int clear;
} tdr_fe_in_t;
typedef struct {
  int valid;
  tdr_smp_beat_t data;
  int los;
  unsigned power;
  unsigned gain_x;
  unsigned gain_y;
} tdr_fe_out_t;
tdr_fe_t *tdr_fe_new(int sym_per_clk);
void tdr_fe_reset(tdr_fe_t *unit);
void tdr_fe_step(tdr_fe_t *unit, const tdr_fe_in_t *in, tdr_fe_out_t *out);
void tdr_fe_free(tdr_fe_t *unit);

/*
 * tdr_cdc. The table port (cdc_req_t) and its read data (cdc_coef_t) carry
 * Q1.14 coefficients. The data path keeps fe's smp_t scale.
 */
#define TDR_CDC_COEF_W 16
#define TDR_CDC_COEF_FRAC 14
#define TDR_CDC_INDEX_W 8
#define TDR_CDC_MAX_BINS (4 * TDR_MAX_SYM_PER_CLK)

typedef struct {
  int write;
  int swap;
  int read_standby;
  unsigned index;
  int re;
  int im;
} tdr_cdc_req_t;

typedef struct tdr_cdc tdr_cdc_t;
typedef struct {
  int valid;
  tdr_smp_beat_t data;
  tdr_cdc_req_t req;
} tdr_cdc_in_t;
typedef struct {
  int valid;
  tdr_smp_beat_t data;
  int coef_re;
  int coef_im;
  int swap_pending;
  int swap_done;
  int saturated;
} tdr_cdc_out_t;
tdr_cdc_t *tdr_cdc_new(int sym_per_clk);
void tdr_cdc_reset(tdr_cdc_t *unit);
void tdr_cdc_step(tdr_cdc_t *unit, const tdr_cdc_in_t *in, tdr_cdc_out_t *out);
void tdr_cdc_free(tdr_cdc_t *unit);
/* Entry bin of the active (0) or standby (1) table as it stands for the next step */
void tdr_cdc_table_entry(const tdr_cdc_t *unit, int standby, int bin, int *re, int *im);

/* tdr_tr */
typedef struct tdr_tr tdr_tr_t;
typedef struct {
  int valid;
  tdr_smp_beat_t data;
  tdr_tr_cfg_t cfg_pend;
  int cfg_load;
  int clear;
  int acquire;
  int los;
} tdr_tr_in_t;
typedef struct {
  int valid;
  tdr_smp_beat_t data;
  uint64_t erase;
  tdr_slip_t slip;
  uint32_t synth_word;
  int locked;
  int track_lost;
  int slip_drop;
  int slip_insert;
  int timing_error;
  /* tau used by the beat on the outputs, 0 while valid is low */
  tdr_num_t phase;
} tdr_tr_out_t;
tdr_tr_t *tdr_tr_new(int sym_per_clk);
void tdr_tr_reset(tdr_tr_t *unit);
void tdr_tr_step(tdr_tr_t *unit, const tdr_tr_in_t *in, tdr_tr_out_t *out);
void tdr_tr_free(tdr_tr_t *unit);

/* tdr_eq, and its adaptation rules */
typedef enum {
  TDR_RULE_NONE = 0,
  TDR_RULE_CMA = 1,
  TDR_RULE_RDE = 2,
  TDR_RULE_DD = 3,
  TDR_RULE_PAIR = 4,
  TDR_RULE_POWER = 5,
  TDR_RULE_PSCMA = 6
} tdr_eq_rule_t;

/* Initial sets of eq's hold, as eq_start_e in tdr_pkg */
typedef enum {
  TDR_START_DIRECT = 0,
  TDR_START_LINEAR = 1,
  TDR_START_CIRCULAR = 2
} tdr_eq_start_t;

typedef struct tdr_eq tdr_eq_t;
typedef struct {
  tdr_smp_beat_t data;
  uint64_t erase;
  tdr_side_t side;
  tdr_pend_t pend;
  tdr_link_cfg_t link;
  int clear;
  int pol_swap;
  uint16_t phase_x[TDR_UPDATE_LANES_MAX];
  uint16_t phase_y[TDR_UPDATE_LANES_MAX];
  int phase_valid;
  int snapshot;
  /* Initial set of the hold of this beat, a tdr_eq_start_t */
  int start;
} tdr_eq_in_t;
typedef struct {
  tdr_sym_beat_t data;
  tdr_cplx_t taps[TDR_FILTERS][TDR_TAPS];
  int converged;
  int singular;
  int snapshot_done;
  /*
   * Rules of the rows whose gradients formed the step that taps shows, bit r
   * for rule r of tdr_eq_rule_t, 0 when the snapshot shows a hold or rebuild.
   * The RTL has no such port.
   */
  unsigned snapshot_rules;
} tdr_eq_out_t;
tdr_eq_t *tdr_eq_new(int sym_per_clk);
void tdr_eq_reset(tdr_eq_t *unit);
void tdr_eq_step(tdr_eq_t *unit, const tdr_eq_in_t *in, tdr_eq_out_t *out);
void tdr_eq_free(tdr_eq_t *unit);

/* tdr_pal */
typedef struct tdr_pal tdr_pal_t;
typedef struct {
  tdr_sym_beat_t data;
  tdr_pend_t pend;
  tdr_link_cfg_t link;
  int clear;
  int pol_swap;
} tdr_pal_in_t;
typedef struct {
  tdr_sym_beat_t data;
  int lead_swap;
  int ppm_fix;
  int ppm_phase;
} tdr_pal_out_t;
tdr_pal_t *tdr_pal_new(int sym_per_clk);
void tdr_pal_reset(tdr_pal_t *unit);
void tdr_pal_step(tdr_pal_t *unit, const tdr_pal_in_t *in, tdr_pal_out_t *out);
void tdr_pal_free(tdr_pal_t *unit);

/* tdr_foe */
typedef struct tdr_foe tdr_foe_t;
typedef struct {
  tdr_sym_beat_t data;
  tdr_pend_t pend;
  tdr_link_cfg_t link;
  int clear;
  /* Carrier frequency returned by cpe (whole units in the fixed build) */
  double cpe_freq;
  int cpe_freq_valid;
} tdr_foe_in_t;
typedef struct {
  tdr_sym_beat_t data;
  uint16_t ramp_x[TDR_MAX_SYM_PER_CLK];
  uint16_t ramp_y[TDR_MAX_SYM_PER_CLK];
  int lo_offset;
  int locked;
  int freq;
} tdr_foe_out_t;
tdr_foe_t *tdr_foe_new(int sym_per_clk);
void tdr_foe_reset(tdr_foe_t *unit);
void tdr_foe_step(tdr_foe_t *unit, const tdr_foe_in_t *in, tdr_foe_out_t *out);
void tdr_foe_free(tdr_foe_t *unit);

/* tdr_cpe */
typedef struct tdr_cpe tdr_cpe_t;
typedef struct {
  tdr_sym_beat_t data;
  uint16_t ramp_x[TDR_MAX_SYM_PER_CLK];
  uint16_t ramp_y[TDR_MAX_SYM_PER_CLK];
  tdr_pend_t pend;
  tdr_link_cfg_t link;
  int clear;
} tdr_cpe_in_t;
typedef struct {
  tdr_sym_beat_t data;
  uint16_t phase_x[TDR_UPDATE_LANES_MAX];
  uint16_t phase_y[TDR_UPDATE_LANES_MAX];
  int phase_valid;
  /* Joint turn J of each lane of data */
  uint64_t turn;
  /* Carrier frequency from the slope of the total phase, whole units in the fixed build */
  double freq;
  int freq_valid;
  int locked;
  int slip_x;
  int slip_y;
  int pair_random;
} tdr_cpe_out_t;
tdr_cpe_t *tdr_cpe_new(int sym_per_clk);
void tdr_cpe_reset(tdr_cpe_t *unit);
void tdr_cpe_step(tdr_cpe_t *unit, const tdr_cpe_in_t *in, tdr_cpe_out_t *out);
void tdr_cpe_free(tdr_cpe_t *unit);

/* tdr_det */
typedef struct tdr_det tdr_det_t;
typedef struct {
  tdr_sym_beat_t data;
  tdr_pend_t pend;
  int clear;
} tdr_det_in_t;
typedef struct {
  tdr_dec_beat_t data;
  uint32_t error_x;
  uint32_t ref_x;
  uint32_t error_y;
  uint32_t ref_y;
} tdr_det_out_t;
tdr_det_t *tdr_det_new(int sym_per_clk);
void tdr_det_reset(tdr_det_t *unit);
void tdr_det_step(tdr_det_t *unit, const tdr_det_in_t *in, tdr_det_out_t *out);
void tdr_det_free(tdr_det_t *unit);

/* tdr_dif */
typedef struct tdr_dif tdr_dif_t;
typedef struct {
  tdr_dec_beat_t data;
  /* cpe's joint turn J of each lane, delayed with det */
  uint64_t turn;
  tdr_pend_t pend;
  int clear;
} tdr_dif_in_t;
typedef struct {
  tdr_axis_beat_t axis;
  int overrun;
  int erased;
} tdr_dif_out_t;
tdr_dif_t *tdr_dif_new(int sym_per_clk);
void tdr_dif_reset(tdr_dif_t *unit);
void tdr_dif_step(tdr_dif_t *unit, const tdr_dif_in_t *in, tdr_dif_out_t *out);
void tdr_dif_free(tdr_dif_t *unit);

/* Shared rotator (derotation by exp(-j*phase), ROTATE_LATENCY not included) */
tdr_cplx_t tdr_rotate(tdr_cplx_t value, uint16_t phase);

/*
 * Chain. The control inputs are what ctl sees from the register block in a
 * clock (ctl_cmd_t, the shadow registers and the units' copy of the link
 * registers) and the framer report at the top-level ports; tdr_model_set_ctl
 * gives them for the next tdr_model_step. tdr_model_step takes the four ADC
 * lanes of one clock, samples 0 to 2N-1 of each, and returns the output
 * stream and side outputs as the top-level ports carry them after that edge.
 * The first step is the first clock after the internal reset (behind the
 * reset synchronizer) is released, and tdr_model_reset returns every unit to
 * its reset state. mon is not modelled: the snapshot request reaches eq
 * directly, and its taps are read in tdr_model_eq_out.
 */
typedef struct {
  int arm;
  unsigned arm_frame;
  int disarm;
  int load_now;
  int soft_restart;
  /* eq's snapshot_i in this clock, the clock in which mon's snapshot_o is high */
  int snapshot;
  /* cdc's req_i in this clock, as csr drives it */
  tdr_cdc_req_t cdc_req;
} tdr_model_cmd_t;

typedef struct {
  tdr_gen_cfg_t shadow;
  tdr_link_cfg_t link;
  tdr_model_cmd_t cmd;
  int frame_valid;
  unsigned frame_number;
  int frame_lane;
} tdr_model_ctl_t;

typedef struct {
  tdr_gen_cfg_t gen;
  tdr_link_cfg_t link;
} tdr_model_cfg_t;

typedef struct {
  tdr_axis_beat_t axis;
  uint32_t synth_word;
  int lo_offset;
  tdr_acq_t acq;
  int link_up;
  uint64_t sym_count;
} tdr_model_out_t;

typedef struct tdr_model tdr_model_t;

/* cfg gives the shadow and link registers at reset; NULL takes the defaults */
tdr_model_t *tdr_model_new(int sym_per_clk, const tdr_model_cfg_t *cfg);
void tdr_model_reset(tdr_model_t *model);
void tdr_model_set_ctl(tdr_model_t *model, const tdr_model_ctl_t *ctl);
void tdr_model_step(tdr_model_t *model, const int8_t adc[TDR_ADC_LANES][TDR_MAX_SAMPLES],
                    tdr_model_out_t *out);
void tdr_model_free(tdr_model_t *model);
/* ctl_status_t as csr and mon see it in the clock after the last tdr_model_step */
typedef struct {
  tdr_acq_t acq;
  int link_up;
  int los;
  int arm_refused;
  int arm_late;
  int arm_cancelled;
  int committed;
  int commit_done;
  int load_done;
  int report;
  int report_mismatch;
  int assign_flip;
  int overrun;
  int track_lost;
} tdr_model_status_t;

void tdr_model_status(const tdr_model_t *model, tdr_model_status_t *status);

/*
 * ctl's x prediction and arm state as held for the next tdr_model_step, so
 * that a test can aim a command at a clock. The countdown is the distance
 * from lane 0 of the beat processed in that step to the predicted start.
 */
typedef struct {
  unsigned x_number;
  int64_t x_countdown;
  int arm_pending;
  int in_flight;
} tdr_model_ctl_state_t;

void tdr_model_ctl_state(const tdr_model_t *model, tdr_model_ctl_state_t *state);

/* Unit outputs of the last tdr_model_step, as the unit ports carry them */
const tdr_tr_out_t *tdr_model_tr_out(const tdr_model_t *model);
const tdr_eq_out_t *tdr_model_eq_out(const tdr_model_t *model);
const tdr_cpe_out_t *tdr_model_cpe_out(const tdr_model_t *model);
const tdr_det_out_t *tdr_model_det_out(const tdr_model_t *model);
const tdr_fe_out_t *tdr_model_fe_out(const tdr_model_t *model);
const tdr_cdc_out_t *tdr_model_cdc_out(const tdr_model_t *model);

/*
 * cdc's events since the last tdr_model_reset: swaps done (CDC_SWAP_COUNT,
 * which wraps at 32 bits) and output beats with the saturation pulse, the
 * count behind CNT_CDC_SATURATED before any CNT_CLEAR
 */
uint32_t tdr_model_cdc_swaps(const tdr_model_t *model);
uint64_t tdr_model_cdc_saturated(const tdr_model_t *model);
/* Entry of cdc's active (0) or standby (1) table as it stands for the next step */
void tdr_model_cdc_entry(const tdr_model_t *model, int standby, int bin, int *re, int *im);

/*
 * Stand-ins for loss studies, and for a mark that a test also forces on the
 * DUT. After every clock edge the chain hands each set function the unit's
 * inputs of that clock and its fresh outputs, which the function may rewrite
 * before the neighbours and ctl see them. The RTL has no counterpart, and a
 * chain without stand-ins is the bit-exact model.
 */
typedef struct {
  void *context;
  void (*tr)(void *context, const tdr_tr_in_t *in, tdr_tr_out_t *out);
  void (*eq)(void *context, const tdr_eq_in_t *in, tdr_eq_out_t *out);
  void (*cpe)(void *context, const tdr_cpe_in_t *in, tdr_cpe_out_t *out);
} tdr_model_standin_t;

/* NULL removes every stand-in */
void tdr_model_set_standin(tdr_model_t *model, const tdr_model_standin_t *standin);

/* Per-unit latencies in clocks, as in tdr_pkg */
int tdr_fe_latency(int sym_per_clk);
int tdr_cdc_latency(int sym_per_clk);
/* Pipeline stages of one transform of tdr_cdc (F) */
int tdr_cdc_stages(int sym_per_clk);
int tdr_tr_latency(int sym_per_clk);
int tdr_ctl_latency(int sym_per_clk);
int tdr_eq_latency(int sym_per_clk);
int tdr_pal_latency(int sym_per_clk);
int tdr_foe_latency(int sym_per_clk);
int tdr_cpe_latency(int sym_per_clk);
int tdr_det_latency(int sym_per_clk);
int tdr_dif_latency(int sym_per_clk);
int tdr_total_latency(int sym_per_clk);
/* Clocks from a synthesizer word's edge to the ADC block it first times */
#define TDR_SYNTH_RESPONSE 4
/* Clocks from a synthesizer word's edge to the first beat it affects at tr's input */
int tdr_tr_synth_delay(int sym_per_clk);
int tdr_eq_update_lanes(int sym_per_clk);
/* Clocks from a beat leaving eq to the return of its carrier phase */
int tdr_return_delay(int sym_per_clk);

#ifdef __cplusplus
}
#endif

#endif
