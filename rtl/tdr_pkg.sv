// Shared types, configuration, sideband and latencies of the receiver
package tdr_pkg;

  // Widths that do not depend on the symbols per clock
  localparam int ADC_W = 8;
  localparam int SMP_W = 10;
  localparam int SYM_W = 12;
  localparam int PHASE_W = 16;
  localparam int LANE_W = 6;
  localparam int MIN_SYM_PER_CLK = 4;
  localparam int MAX_SYM_PER_CLK = 64;
  localparam int FRAME_NUM_W = 16;
  localparam int FRAME_LEN_W = 24;
  localparam int SYNTH_W = 24;
  localparam int LO_W = 16;
  localparam int FREQ_W = 16;
  localparam int COUNT_W = 48;
  localparam int RELIABILITY_W = 4;
  localparam int BITS_W = 8;
  localparam int AXIS_SYM_W = 16;
  localparam int AXIS_USER_W = 6;
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int DELAY_W = 6;
  localparam int MAX_POL_DELAY = 32;
  localparam int MIN_POL_DELAY = 8;

  // Symbol scale at the equalizer output: PM-QPSK component amplitude
  localparam int QPSK_AMPLITUDE = 256;

  typedef logic signed [ADC_W-1:0] adc_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [PHASE_W-1:0] phase_t;

  typedef struct packed {
    logic signed [SMP_W-1:0] re;
    logic signed [SMP_W-1:0] im;
  } smp_t;

  typedef struct packed {
    logic signed [SYM_W-1:0] re;
    logic signed [SYM_W-1:0] im;
  } sym_t;

  typedef enum logic [2:0] {
    FMT_PM_QPSK   = 3'd0,
    FMT_PM_16QAM  = 3'd1,
    FMT_PS_QPSK   = 3'd2,
    FMT_SP_128QAM = 3'd3,
    FMT_PPM_QPSK  = 3'd4
  } format_e;

  typedef enum logic [2:0] {
    ACQ_RESET    = 3'd0,
    ACQ_TIMING   = 3'd1,
    ACQ_EQUALIZE = 3'd2,
    ACQ_CARRIER  = 3'd3,
    ACQ_SEARCH   = 3'd4,
    ACQ_UP       = 3'd5
  } acq_e;

  // Initial taps that eq loads at a hold, chosen by ctl's acquisition escape
  typedef enum logic [1:0] {
    START_DIRECT   = 2'd0,
    START_LINEAR   = 2'd1,
    START_CIRCULAR = 2'd2
  } eq_start_e;

  // Beat sideband
  typedef struct packed {
    logic  valid;
    lane_t lane;
  } mark_t;

  // Every beat carries this with its data. Before the polarization aligner the
  // x and y marks refer to the transmitted polarizations; after it they
  // coincide and only the x marks are used. pair_phase is zero before pal.
  typedef struct packed {
    logic  valid;
    mark_t commit_x;
    mark_t commit_y;
    mark_t frame_x;
    mark_t frame_y;
    mark_t slip;
    logic  slip_drop;
    // PPM pair phase from pal on: lane 0 of the beat opens a slot pair when 0
    logic  pair_phase;
    acq_e  acq;
  } side_t;

  localparam side_t SIDE_IDLE = side_t'(0);

  // Slip report from timing recovery, valid in the cycle its beat leaves tr
  typedef struct packed {
    logic  valid;
    logic  drop;
    lane_t lane;
  } slip_t;

  // Decided symbol from det to dif
  typedef struct packed {
    logic [BITS_W-1:0] label;
    logic [RELIABILITY_W-1:0] reliability;
  } decision_t;

  // Unit configuration, one set per generation
  typedef struct packed {
    logic [3:0] dc_shift;
    logic signed [7:0] skew_xi;
    logic signed [7:0] skew_xq;
    logic signed [7:0] skew_yi;
    logic signed [7:0] skew_yq;
    logic [15:0] agc_target;
    logic [3:0] agc_shift;
    logic [15:0] los_threshold;
    logic [15:0] los_hold;
  } fe_cfg_t;

  typedef struct packed {
    logic [4:0] kp_shift;
    logic [4:0] ki_shift;
    logic [4:0] kc_shift;
    logic preset_enable;
  } tr_cfg_t;

  typedef struct packed {
    logic [3:0]  mu_shift;
    logic [3:0]  block_log2;
    logic [15:0] radius;
    logic [15:0] converge_threshold;
  } eq_cfg_t;

  typedef struct packed {logic [15:0] ppm_hold;} pal_cfg_t;

  typedef struct packed {
    logic [3:0] block_log2;
    logic lo_enable;
    logic [3:0] lo_shift;
    logic [15:0] lo_slew;
  } foe_cfg_t;

  typedef struct packed {
    logic [8:0] window;
    logic [8:0] window_fine;
    logic [PHASE_W-1:0] slip_threshold;
  } cpe_cfg_t;

  // One generation: what software arms and ctl commits on a frame boundary
  typedef struct packed {
    format_e format;
    logic [FRAME_LEN_W-1:0] frame_len;
    fe_cfg_t fe;
    tr_cfg_t tr;
    eq_cfg_t eq;
    pal_cfg_t pal;
    foe_cfg_t foe;
    cpe_cfg_t cpe;
  } cfg_t;

  // Link settings, changed only through reacquisition
  typedef struct packed {
    logic [DELAY_W-1:0] pol_delay;
    logic [15:0] report_delay;
    logic [23:0] flip_timeout;
  } link_cfg_t;

  // Unit status: levels and single-cycle event pulses
  typedef struct packed {
    logic los;
    logic [15:0] power;
    logic [15:0] gain_xi;
    logic [15:0] gain_xq;
    logic [15:0] gain_yi;
    logic [15:0] gain_yq;
  } fe_stat_t;

  // Farrow phase of timing recovery, in 2^-18 sample
  localparam int TR_PHASE_W = 20;

  typedef struct packed {
    logic locked;
    logic track_lost;
    logic slip_drop;
    logic slip_insert;
    logic signed [15:0] timing_error;
    logic [SYNTH_W-1:0] synth_word;
    logic signed [TR_PHASE_W-1:0] phase;
  } tr_stat_t;

  typedef struct packed {
    logic converged;
    logic singular;
    logic snapshot_done;
  } eq_stat_t;

  typedef struct packed {
    logic lead_swap;
    logic ppm_fix;
    logic ppm_phase;
  } pal_stat_t;

  typedef struct packed {
    logic locked;
    logic signed [FREQ_W-1:0] freq;
  } foe_stat_t;

  typedef struct packed {
    logic locked;
    logic slip_x;
    logic slip_y;
    logic pair_random;
  } cpe_stat_t;

  typedef struct packed {
    logic [31:0] error_x;
    logic [31:0] ref_x;
    logic [31:0] error_y;
    logic [31:0] ref_y;
  } evm_t;

  typedef struct packed {
    logic overrun;
    logic erased;
  } dif_stat_t;

  // Equalizer taps: 9 taps of four complex filters
  localparam int TAP_W = 16;
  localparam int TAPS = 9;
  localparam int FILTERS = 4;

  typedef struct packed {
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
  } tap_t;

  typedef tap_t [FILTERS-1:0][TAPS-1:0] tap_set_t;

  // Equalizer update lanes per beat
  function automatic int eq_update_lanes(int sym_per_clk);
    return (sym_per_clk >= 16) ? 4 : 2;
  endfunction

  // Chromatic-dispersion equalizer: table entries in Q1.14, one per bin of
  // up to 256 bins
  localparam int CDC_COEF_W = 16;
  localparam int CDC_COEF_FRAC = 14;
  localparam int CDC_INDEX_W = 8;

  typedef struct packed {
    logic signed [CDC_COEF_W-1:0] re;
    logic signed [CDC_COEF_W-1:0] im;
  } cdc_coef_t;

  // Table access, acting at the end of the cycle
  typedef struct packed {
    logic write;
    logic swap;
    logic read_standby;
    logic [CDC_INDEX_W-1:0] index;
    cdc_coef_t data;
  } cdc_req_t;

  typedef struct packed {
    logic swap_pending;
    logic swap_done;
    logic saturated;
  } cdc_stat_t;

  // Butterfly and twiddle stages of one transform of 4N points
  function automatic int cdc_transform_stages(int sym_per_clk);
    int points_log2;
    points_log2 = $clog2(sym_per_clk) + 2;
    return (points_log2 % 2 == 0) ? 2 * points_log2 - 2 : 2 * points_log2 - 1;
  endfunction

  // Input register, FFT, table product, inverse FFT and output register
  function automatic int cdc_latency(int sym_per_clk);
    return 2 * cdc_transform_stages(sym_per_clk) + 4;
  endfunction

  // fe works on its samples in groups of eight, and each group takes the
  // soft restart from a copy of ctl's clear register of its own
  localparam int FE_GROUP = 8;

  function automatic int fe_clear_copies(int sym_per_clk);
    return 2 * sym_per_clk / FE_GROUP;
  endfunction

  // Per-unit latencies in clocks
  // Several units take the same number of clocks at every N, and their
  // argument only keeps the common signature
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int fe_latency(int sym_per_clk);
    return 11;
  endfunction

  // Timing loop delay in clocks, from a Farrow phase to its correction
  localparam int TR_LOOP_DELAY = 12;

  // Clocks from a synthesizer word's edge to the ADC block it first times
  localparam int SYNTH_RESPONSE = 4;

  // Clocks from a synthesizer word's edge to the first beat it affects at
  // tr's input, the delay that tr's predictor compensates
  function automatic int tr_synth_delay(int sym_per_clk);
    return SYNTH_RESPONSE + fe_latency(sym_per_clk) + cdc_latency(sym_per_clk);
  endfunction

  function automatic int tr_latency(int sym_per_clk);
    return 6;
  endfunction

  // Sideband insertion by ctl, between tr and eq
  function automatic int ctl_latency(int sym_per_clk);
    return 1;
  endfunction

  function automatic int eq_latency(int sym_per_clk);
    return 7;
  endfunction

  // One symbol beyond the largest delay, read after an inserted symbol
  function automatic int pal_latency(int sym_per_clk);
    return 2 + (MAX_POL_DELAY + sym_per_clk) / sym_per_clk;
  endfunction

  // Clocks through tdr_rotate, and its Q1.14 coefficients
  localparam int ROTATE_LATENCY = 3;
  // Added by the table registers of tdr_rotate
  localparam int ROTATE_TABLE_STAGES = 3;
  localparam int ROTATE_COEF_W = 15;
  localparam int ROTATE_COEF_FRAC = 14;

  // Input register and rotator
  function automatic int foe_latency(int sym_per_clk);
    return 1 + ROTATE_LATENCY;
  endfunction

  // Look-ahead of 128 symbols, prefix tree, CORDIC, unwrap and rotator
  function automatic int cpe_latency(int sym_per_clk);
    return 93 + 3 * (($clog2(sym_per_clk) + 1) / 2) + 256 / sym_per_clk + 1 + 14 / sym_per_clk;
  endfunction

  function automatic int det_latency(int sym_per_clk);
    return 3;
  endfunction

  function automatic int dif_latency(int sym_per_clk);
    return 3;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int total_latency(int sym_per_clk);
    return fe_latency(sym_per_clk) + cdc_latency(sym_per_clk) + tr_latency(sym_per_clk) +
        ctl_latency(sym_per_clk) + eq_latency(sym_per_clk) + pal_latency(sym_per_clk) +
        foe_latency(sym_per_clk) + cpe_latency(sym_per_clk) + det_latency(sym_per_clk) +
        dif_latency(sym_per_clk);
  endfunction

  // Clocks from a beat leaving eq to the return of its carrier phase from
  // cpe, even so that the eq history splits into two one-port banks. cpe
  // returns the phase before its joint lock, 84 + 2*TQ + 256/N clocks after
  // the beat enters, so the lock's look-ahead does not lengthen the loop.
  function automatic int return_delay(int sym_per_clk);
    int beats;
    beats = pal_latency(sym_per_clk) + foe_latency(sym_per_clk) + 84 +
        2 * (($clog2(sym_per_clk) + 1) / 2) + 256 / sym_per_clk +
        (MAX_POL_DELAY + sym_per_clk - 1) / sym_per_clk + ROTATE_LATENCY + 2;
    return beats + (beats % 2);
  endfunction

endpackage
