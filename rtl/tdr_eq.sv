// Adaptive 2x2 butterfly equalizer with 9 taps at half the symbol period
//
// Each of the N output lanes filters the 9 samples centred on its symbol in
// both polarizations with taps copied from one master set. A few update lanes
// per beat are written to a history that returns them together with the
// carrier phase from cpe, and their gradients under the rule of the format
// and acquisition state are accumulated over a block and stepped into the
// master taps. A hold reloads the initial set that ctl picks, and a singularity guard
// rebuilds the y filters. For PM-2-PPM-QPSK we keep the slot-pair phase of
// transmitted x and toggle it when the other phase keeps the lower cost, and
// for PS-CMA the rows also carry the leading output D symbols back.
module tdr_eq
  import tdr_pkg::*;
  import tdr_eq_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic                                         clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                         clear_i,
    input  smp_t      [               2*SYM_PER_CLK-1:0] x_i,
    input  smp_t      [               2*SYM_PER_CLK-1:0] y_i,
    input  logic      [                 SYM_PER_CLK-1:0] erase_i,
    input  side_t                                        side_i,
    input  format_e                                      format_pend_i,
    input  eq_cfg_t                                      cfg_pend_i,
    input  logic                                         cfg_force_i,
    input  link_cfg_t                                    link_i,
    input  logic                                         pol_swap_i,
    input  phase_t    [eq_update_lanes(SYM_PER_CLK)-1:0] phase_x_i,
    input  phase_t    [eq_update_lanes(SYM_PER_CLK)-1:0] phase_y_i,
    input  logic                                         phase_valid_i,
    input  logic                                         snapshot_i,
    input  eq_start_e                                    start_i,
    output sym_t      [                 SYM_PER_CLK-1:0] x_o,
    output sym_t      [                 SYM_PER_CLK-1:0] y_o,
    output logic      [                 SYM_PER_CLK-1:0] erase_o,
    output side_t                                        side_o,
    output tap_set_t                                     taps_o,
    output eq_stat_t                                     stat_o
);

  `include "tdr_assert.svh"

  localparam int N = SYM_PER_CLK;
  localparam int SAMPLES = 2 * N;
  localparam int UPDATE_LANES = eq_update_lanes(N);
  localparam int LANE_STRIDE = N / UPDATE_LANES;
  localparam int LATENCY = eq_latency(N);
  localparam int RETURN_DELAY = return_delay(N);
  localparam int TAIL = CENTRE_TAP;
  localparam int HEAD = CENTRE_TAP - 1;
  localparam int COPIES = N / TAP_GROUP;
  localparam int SPAN = 2 * (TAP_GROUP - 1) + TAPS;
  localparam int WINDOW_TO_OUTPUT = 5;
  localparam int ERROR_DELAY = 10;
  localparam int GRAD_DELAY = LATENCY + RETURN_DELAY + ERROR_DELAY + 1;
  localparam int COST_DELAY = 6;
  localparam int PAIR_SETTLE = LATENCY + RETURN_DELAY + COST_DELAY;
  localparam int PAIR_SETTLE_W = $clog2(PAIR_SETTLE + 2);

  typedef smp_t [SAMPLES-1:0] beat_t;
  typedef smp_t [TAIL-1:0] tail_t;
  typedef smp_t [HEAD-1:0] head_t;
  typedef smp_t [SPAN-1:0] span_t;

  typedef struct packed {
    side_t side;
    logic kept;
    logic [N-1:0] erase;
    eq_lane_meta_t [UPDATE_LANES-1:0] meta;
  } eq_pipe_t;

  function automatic eq_rule_e select_rule(format_e format, acq_e acq);
    unique case (format)
      FMT_PM_QPSK: return RULE_CMA;
      FMT_PS_QPSK: begin
        unique case (acq)
          ACQ_EQUALIZE, ACQ_CARRIER: return RULE_CMA;
          default: return RULE_PSCMA;
        endcase
      end
      FMT_PM_16QAM, FMT_SP_128QAM: begin
        unique case (acq)
          ACQ_EQUALIZE: return RULE_CMA;
          ACQ_CARRIER: return RULE_RDE;
          default: return RULE_DD;
        endcase
      end
      FMT_PPM_QPSK: begin
        unique case (acq)
          ACQ_CARRIER, ACQ_SEARCH, ACQ_UP: return RULE_POWER;
          default: return RULE_PAIR;
        endcase
      end
      default: return RULE_NONE;
    endcase
  endfunction

  // Pair phase of one lane after the commit and slip marks of its beat
  function automatic logic lane_pair_phase(logic start, mark_t commit, mark_t slip, lane_t lane);
    logic phase;
    logic committed;
    logic slipped;
    committed = commit.valid && (commit.lane <= lane);
    slipped = slip.valid && (slip.lane <= lane) && !(committed && (slip.lane < commit.lane));
    phase = committed ? commit.lane[0] : start;
    return phase ^ slipped;
  endfunction

  function automatic logic is_qam(format_e format);
    return (format == FMT_PM_16QAM) || (format == FMT_SP_128QAM);
  endfunction

  // Sample i of the beat, reaching into its neighbours
  function automatic smp_t beat_sample(beat_t current, tail_t previous, head_t following,
                                       int index);
    if (index < 0) begin
      return previous[index+TAIL];
    end else if (index >= SAMPLES) begin
      return following[index-SAMPLES];
    end
    return current[index];
  endfunction

  // Beat regressor: sample 2k + 4 - j of the beat
  function automatic regressor_t window(beat_t current, tail_t previous, head_t following,
                                        int lane);
    regressor_t regressor;
    for (int j = 0; j < TAPS; j++) begin
      regressor[j] = beat_sample(current, previous, following, 2 * lane + CENTRE_TAP - j);
    end
    return regressor;
  endfunction

  // Every sample that the lanes of one group read
  function automatic span_t group_span(beat_t current, tail_t previous, head_t following,
                                       int group);
    span_t span;
    for (int s = 0; s < SPAN; s++) begin
      span[s] = beat_sample(current, previous, following, 2 * TAP_GROUP * group - TAIL + s);
    end
    return span;
  endfunction

  // Regressor of lane m of a group, out of its span
  function automatic regressor_t span_window(span_t span, int member);
    regressor_t regressor;
    for (int j = 0; j < TAPS; j++) begin
      regressor[j] = span[2*member+TAIL+CENTRE_TAP-j];
    end
    return regressor;
  endfunction

  logic hold;
  logic hold_q;
  eq_start_e hold_start_q;

  // Generations of the two outputs
  mark_t commit_0;
  mark_t commit_1;
  eq_gen_t pend;
  eq_gen_t old_0;
  eq_gen_t new_0;
  eq_gen_t old_1;
  eq_gen_t new_1;
  mark_t bound_0;
  mark_t bound_1;

  assign commit_0 = pol_swap_i ? side_i.commit_y : side_i.commit_x;
  assign commit_1 = pol_swap_i ? side_i.commit_x : side_i.commit_y;
  assign pend = '{format: format_pend_i, cfg: cfg_pend_i};

  tdr_gen_track #(
      .cfg_t(eq_gen_t)
  ) u_gen_0 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .pend_i  (pend),
      .force_i (cfg_force_i),
      .commit_i(commit_0),
      .old_o   (old_0),
      .new_o   (new_0),
      .bound_o (bound_0)
  );

  tdr_gen_track #(
      .cfg_t(eq_gen_t)
  ) u_gen_1 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .pend_i  (pend),
      .force_i (cfg_force_i),
      .commit_i(commit_1),
      .old_o   (old_1),
      .new_o   (new_1),
      .bound_o (bound_1)
  );

  // Polarization delay, and the pair phase of transmitted x with the delay
  // parity that gives y's
  logic [DELAY_W-1:0] delay_q;
  logic delay_odd;
  logic pair_phase_q;
  logic pair_start;
  logic pair_toggle;
  logic [UPDATE_LANES-1:0] lane_phase;
  logic beat_phase;
  logic swap_odd_0;
  logic swap_odd_1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
    end else begin
      delay_q <= (link_i.pol_delay > DELAY_W'(MAX_POL_DELAY)) ? DELAY_W'(MAX_POL_DELAY)
          : link_i.pol_delay;
    end
  end

  assign delay_odd  = delay_q[0];

  assign pair_start = cfg_force_i ? 1'b0 : pair_phase_q;
  assign beat_phase = lane_pair_phase(pair_start, side_i.commit_x, side_i.slip, LANE_W'(N - 1));
  assign swap_odd_0 = pol_swap_i && delay_odd;
  assign swap_odd_1 = !pol_swap_i && delay_odd;

  always_comb begin
    for (int u = 0; u < UPDATE_LANES; u++) begin
      lane_phase[u] =
          lane_pair_phase(pair_start, side_i.commit_x, side_i.slip, LANE_W'(u * LANE_STRIDE));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_phase_q <= 1'b0;
    end else if (clear_i) begin
      pair_phase_q <= 1'b0;
    end else begin
      pair_phase_q <= beat_phase ^ pair_toggle;
    end
  end

  // Update lane rules
  eq_lane_meta_t [UPDATE_LANES-1:0] meta;
  eq_lane_meta_t [UPDATE_LANES-1:0] meta_out;
  logic beat_count;

  always_comb begin
    beat_count = side_i.valid && !side_i.commit_x.valid && !side_i.commit_y.valid
        && !side_i.slip.valid && !cfg_force_i && !clear_i
        && (side_i.acq != ACQ_RESET) && (side_i.acq != ACQ_TIMING);
    for (int u = 0; u < UPDATE_LANES; u++) begin
      logic lane_new_0;
      logic lane_new_1;
      eq_gen_t gen_0;
      eq_gen_t gen_1;
      lane_new_0 = bound_0.valid && (LANE_W'(u * LANE_STRIDE) >= bound_0.lane);
      lane_new_1 = bound_1.valid && (LANE_W'(u * LANE_STRIDE) >= bound_1.lane);
      gen_0 = lane_new_0 ? new_0 : old_0;
      gen_1 = lane_new_1 ? new_1 : old_1;
      meta[u].rule_x = select_rule(gen_0.format, side_i.acq);
      meta[u].rule_y = select_rule(gen_1.format, side_i.acq);
      meta[u].radius_x = is_qam(gen_0.format) ? RADIUS_W'(RADIUS_QAM) : gen_0.cfg.radius;
      meta[u].radius_y = is_qam(gen_1.format) ? RADIUS_W'(RADIUS_QAM) : gen_1.cfg.radius;
      meta[u].qam_x = is_qam(gen_0.format);
      meta[u].qam_y = is_qam(gen_1.format);
      meta[u].flag = side_i.valid && !erase_i[u*LANE_STRIDE];
      meta[u].first_x = !(lane_phase[u] ^ swap_odd_0);
      meta[u].first_y = !(lane_phase[u] ^ swap_odd_1);
      meta[u].lead = pol_swap_i;
      beat_count = beat_count && meta[u].flag && is_pair_rule(meta[u].rule_x) &&
          is_pair_rule(meta[u].rule_y);
    end
    for (int u = 0; u < UPDATE_LANES; u++) begin
      meta[u].count = beat_count;
    end
  end

  // Hold, registered to spare the fan-out into the taps and accumulators
  assign hold = clear_i || (side_i.acq == ACQ_RESET) || (side_i.acq == ACQ_TIMING);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b1;
      hold_start_q <= START_DIRECT;
    end else begin
      hold_q <= hold;
      hold_start_q <= start_i;
    end
  end

  // Input beats
  beat_t current_x_q;
  beat_t current_y_q;
  beat_t last_x_q;
  beat_t last_y_q;
  tail_t tail_x_q;
  tail_t tail_y_q;

  // The windows of the last lanes read the first samples of the following
  // beat, which the first lanes read a clock later from the other end of the
  // row. They get their own copy of those samples, kept apart from the equal
  // bits of the current beat, so that no flop is pulled between the two ends.
  (* keep *)head_t following_x_q;
  (* keep *)head_t following_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_x_q <= '0;
      current_y_q <= '0;
      following_x_q <= '0;
      following_y_q <= '0;
      last_x_q <= '0;
      last_y_q <= '0;
      tail_x_q <= '0;
      tail_y_q <= '0;
    end else if (clear_i) begin
      current_x_q <= '0;
      current_y_q <= '0;
      following_x_q <= '0;
      following_y_q <= '0;
      last_x_q <= '0;
      last_y_q <= '0;
      tail_x_q <= '0;
      tail_y_q <= '0;
    end else begin
      current_x_q <= x_i;
      current_y_q <= y_i;
      following_x_q <= x_i[HEAD-1:0];
      following_y_q <= y_i[HEAD-1:0];
      last_x_q <= current_x_q;
      last_y_q <= current_y_q;
      tail_x_q <= last_x_q[SAMPLES-1-:TAIL];
      tail_y_q <= last_y_q[SAMPLES-1-:TAIL];
    end
  end

  // Tap copies, one per group of lanes. The copies are equal, so an attribute
  // keeps them apart, because joined they would drive every lane from one flop.
  master_set_t master;
  (* keep *) tap_set_t [COPIES-1:0] copy_q;

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < COPIES; g++) begin
      copy_q[g] <= filter_taps(master);
    end
  end

  // Spans of the last beat, one per group of lanes. Each is loaded from the
  // beat registers in the same clock as last_x_q and feeds only its own four
  // lanes, so the lead pick and the update rows no longer load the lanes'
  // inputs. Spans overlap each other and the beat registers, so an attribute
  // keeps the equal flops apart.
  (* keep *)span_t [COPIES-1:0] span_x_q;
  (* keep *)span_t [COPIES-1:0] span_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_x_q <= '0;
      span_y_q <= '0;
    end else if (clear_i) begin
      span_x_q <= '0;
      span_y_q <= '0;
    end else begin
      for (int g = 0; g < COPIES; g++) begin
        span_x_q[g] <= group_span(current_x_q, last_x_q[SAMPLES-1-:TAIL], x_i[HEAD-1:0], g);
        span_y_q[g] <= group_span(current_y_q, last_y_q[SAMPLES-1-:TAIL], y_i[HEAD-1:0], g);
      end
    end
  end

  // Windows of every lane for the lead pick and the update rows
  regressor_t [N-1:0] regressor_x;
  regressor_t [N-1:0] regressor_y;

  for (genvar lane = 0; lane < N; lane++) begin : g_window
    assign regressor_x[lane] = window(last_x_q, tail_x_q, following_x_q, lane);
    assign regressor_y[lane] = window(last_y_q, tail_y_q, following_y_q, lane);
  end

  // Butterfly lanes, with a copy of each output for our own rows and lead
  // pick
  regressor_t [N-1:0] lane_regressor_x;
  regressor_t [N-1:0] lane_regressor_y;
  sym_t [N-1:0] x_local;
  sym_t [N-1:0] y_local;

  for (genvar lane = 0; lane < N; lane++) begin : g_lane
    assign lane_regressor_x[lane] = span_window(span_x_q[lane/TAP_GROUP], lane % TAP_GROUP);
    assign lane_regressor_y[lane] = span_window(span_y_q[lane/TAP_GROUP], lane % TAP_GROUP);

    tdr_eq_lane u_lane (
        .clk_i        (clk_i),
        .regressor_x_i(lane_regressor_x[lane]),
        .regressor_y_i(lane_regressor_y[lane]),
        .taps_i       (copy_q[lane/TAP_GROUP]),
        .x_o          (x_o[lane]),
        .y_o          (y_o[lane]),
        .x_local_o    (x_local[lane]),
        .y_local_o    (y_local[lane])
    );
  end

  // Sideband, erasures and lane rules. A clear marks every beat in this pipe
  // invalid and unerased but keeps its marks, so the units after us still
  // switch generation where we did.
  eq_pipe_t pipe_in;
  eq_pipe_t [LATENCY-1:0] pipe_d;
  eq_pipe_t [LATENCY-2:0] pipe_q;
  logic kept_q;
  eq_lane_meta_t [UPDATE_LANES-1:0] meta_q;
  logic kept_out;

  // The last stage holds the sideband and erasures as their complements. The
  // library's flops with a reset have an inverting output only, and at N = 64
  // the clock tree leaves an output too little time for an inverter behind
  // the flop, so the flop's own output drives the port.
  side_t side_n_q;
  logic [N-1:0] erase_n_q;

  assign pipe_in = '{side: side_i, kept: 1'b1, erase: erase_i, meta: meta};

  always_comb begin
    pipe_d[0] = pipe_in;
    for (int i = 1; i < LATENCY; i++) begin
      pipe_d[i] = pipe_q[i-1];
    end
    if (clear_i) begin
      for (int i = 0; i < LATENCY; i++) begin
        pipe_d[i].side.valid = 1'b0;
        pipe_d[i].kept = 1'b0;
        pipe_d[i].erase = '0;
        for (int u = 0; u < UPDATE_LANES; u++) begin
          pipe_d[i].meta[u].flag  = 1'b0;
          pipe_d[i].meta[u].count = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= '0;
      kept_q <= 1'b0;
      meta_q <= '0;
      side_n_q <= side_t'('1);
      erase_n_q <= '1;
    end else begin
      pipe_q <= pipe_d[LATENCY-2:0];
      kept_q <= pipe_d[LATENCY-1].kept;
      meta_q <= pipe_d[LATENCY-1].meta;
      side_n_q <= side_t'(~pipe_d[LATENCY-1].side);
      erase_n_q <= ~pipe_d[LATENCY-1].erase;
    end
  end

  assign side_o   = side_t'(~side_n_q);
  assign erase_o  = ~erase_n_q;
  assign meta_out = meta_q;
  assign kept_out = kept_q;

  // History rows
  regressor_t [UPDATE_LANES-1:0][1:0] update_regressor;
  regressor_t [UPDATE_LANES-1:0][1:0] update_regressor_out;
  eq_lane_row_t [UPDATE_LANES-1:0] row_in;
  eq_lane_row_t [UPDATE_LANES-1:0] row_in_q;
  eq_lane_row_t [UPDATE_LANES-1:0] row_out;

  always_comb begin
    for (int u = 0; u < UPDATE_LANES; u++) begin
      update_regressor[u][0] = regressor_x[u*LANE_STRIDE];
      update_regressor[u][1] = regressor_y[u*LANE_STRIDE];
    end
  end

  tdr_delay #(
      .WIDTH(UPDATE_LANES * 2 * $bits(regressor_t)),
      .DEPTH(WINDOW_TO_OUTPUT),
      .RESET(1'b0)
  ) u_regressor_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(update_regressor),
      .data_o(update_regressor_out)
  );

  // Last lane of the beat before, the first lane's earlier neighbour, zero
  // for a beat dropped by a clear
  sym_t last_x_out_q;
  sym_t last_y_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_x_out_q <= '0;
      last_y_out_q <= '0;
    end else begin
      last_x_out_q <= kept_out ? x_local[N-1] : '0;
      last_y_out_q <= kept_out ? y_local[N-1] : '0;
    end
  end

  // Leading output and its regressors D symbols back
  logic [UPDATE_LANES-1:0] lead_out;
  regressor_t [UPDATE_LANES-1:0] lead_regressor_x;
  regressor_t [UPDATE_LANES-1:0] lead_regressor_y;
  sym_t [UPDATE_LANES-1:0] lead_symbol;

  always_comb begin
    for (int u = 0; u < UPDATE_LANES; u++) begin
      lead_out[u] = meta_out[u].lead;
    end
  end

  tdr_eq_lead #(
      .SYM_PER_CLK(N)
  ) u_lead (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .delay_i      (delay_q),
      .window_x_i   (regressor_x),
      .window_y_i   (regressor_y),
      .x_i          (x_local),
      .y_i          (y_local),
      .kept_i       (kept_out),
      .lead_i       (lead_out),
      .regressor_x_o(lead_regressor_x),
      .regressor_y_o(lead_regressor_y),
      .out_o        (lead_symbol)
  );

  always_comb begin
    for (int u = 0; u < UPDATE_LANES; u++) begin
      row_in[u].regressor_x = update_regressor_out[u][0];
      row_in[u].regressor_y = update_regressor_out[u][1];
      row_in[u].out_x = x_local[u*LANE_STRIDE];
      row_in[u].out_y = y_local[u*LANE_STRIDE];
      row_in[u].next_x = x_local[u*LANE_STRIDE+1];
      row_in[u].next_y = y_local[u*LANE_STRIDE+1];
      if (u == 0) begin
        row_in[u].prev_x = last_x_out_q;
        row_in[u].prev_y = last_y_out_q;
      end else begin
        row_in[u].prev_x = x_local[u*LANE_STRIDE-1];
        row_in[u].prev_y = y_local[u*LANE_STRIDE-1];
      end
      row_in[u].lead_regressor_x = lead_regressor_x[u];
      row_in[u].lead_regressor_y = lead_regressor_y[u];
      row_in[u].lead_out = lead_symbol[u];
      row_in[u].meta = meta_out[u];
    end
  end

  // Rows are registered before the history and again at the start of each
  // error lane, which keeps the filter outputs and the lead picks off the
  // macro setup and the bank select off the error stages. The history holds
  // a row for the other RB - 2 clocks.
  always_ff @(posedge clk_i) begin
    row_in_q <= row_in;
  end

  tdr_eq_hist #(
      .WIDTH(UPDATE_LANES * $bits(eq_lane_row_t)),
      .DELAY(RETURN_DELAY - 2)
  ) u_hist (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .row_i  (row_in_q),
      .row_o  (row_out)
  );

  // Errors and gradients
  grad_set_t [UPDATE_LANES-1:0] lane_grad;
  logic [UPDATE_LANES-1:0][DISTANCE_W-1:0] lane_sample;
  logic [UPDATE_LANES-1:0] lane_sample_valid;
  logic [UPDATE_LANES-1:0][LANE_COST_W-1:0] lane_cost_followed;
  logic [UPDATE_LANES-1:0][LANE_COST_W-1:0] lane_cost_other;
  logic [UPDATE_LANES-1:0] lane_count;
  beat_grad_set_t beat_grad;
  logic [DISTANCE_W-1:0] sample_q;
  logic sample_valid_q;
  // Relative phase of the aligned pair, returned for PS-QPSK rows
  phase_t [UPDATE_LANES-1:0] psi;

  always_comb begin
    for (int u = 0; u < UPDATE_LANES; u++) begin
      psi[u] = phase_valid_i ? phase_y_i[u] - phase_x_i[u] : '0;
    end
  end

  for (genvar u = 0; u < UPDATE_LANES; u++) begin : g_update
    tdr_eq_error u_error (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .row_i          (row_out[u]),
        .phase_i        ({phase_y_i[u], phase_x_i[u]}),
        .swap_i         (pol_swap_i),
        .phase_valid_i  (phase_valid_i),
        .psi_i          (psi[u]),
        .grad_o         (lane_grad[u]),
        .sample_o       (lane_sample[u]),
        .sample_valid_o (lane_sample_valid[u]),
        .cost_followed_o(lane_cost_followed[u]),
        .cost_other_o   (lane_cost_other[u]),
        .count_o        (lane_count[u])
    );
  end

  // Pair phase costs summed over the lanes, compared, and counted in a run.
  // Rows of beats from before the last clear, reset or toggle are not counted,
  // because those written with the old phase would toggle it straight back.
  logic [PAIR_COST_W-1:0] cost_followed_q;
  logic [PAIR_COST_W-1:0] cost_other_q;
  logic cost_count_q;
  logic other_lower_q;
  logic other_higher_q;
  logic compare_count_q;
  logic [PAIR_SETTLE_W-1:0] pair_settle_q;
  logic [PAIR_RUN_W-1:0] pair_run_q;
  logic pair_counted;

  always_ff @(posedge clk_i) begin
    logic [PAIR_COST_W-1:0] sum_followed;
    logic [PAIR_COST_W-1:0] sum_other;
    sum_followed = '0;
    sum_other = '0;
    for (int u = 0; u < UPDATE_LANES; u++) begin
      sum_followed = sum_followed + PAIR_COST_W'(lane_cost_followed[u]);
      sum_other = sum_other + PAIR_COST_W'(lane_cost_other[u]);
    end
    cost_followed_q <= sum_followed;
    cost_other_q <= sum_other;
    other_lower_q <= cost_other_q < cost_followed_q;
    other_higher_q <= cost_other_q > cost_followed_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_count_q <= 1'b0;
      compare_count_q <= 1'b0;
      pair_settle_q <= PAIR_SETTLE_W'(PAIR_SETTLE + 1);
    end else begin
      cost_count_q <= lane_count[0];
      compare_count_q <= cost_count_q;
      if (clear_i || pair_toggle) begin
        pair_settle_q <= PAIR_SETTLE_W'(PAIR_SETTLE);
      end else if (pair_settle_q != '0) begin
        pair_settle_q <= pair_settle_q - 1'b1;
      end
    end
  end

  assign pair_counted = (pair_settle_q == '0) && compare_count_q;
  assign pair_toggle  = pair_counted && other_lower_q && (pair_run_q == PAIR_RUN_W'(PAIR_RUN - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_run_q <= '0;
    end else if (clear_i) begin
      pair_run_q <= '0;
    end else if (pair_counted) begin
      if (other_lower_q) begin
        pair_run_q <= pair_run_q + 1'b1;
      end else if (other_higher_q) begin
        pair_run_q <= '0;
      end
    end
  end

  // Beat gradient, registered in the adaptation
  always_comb begin
    for (int f = 0; f < FILTERS; f++) begin
      for (int j = 0; j < TAPS; j++) begin
        beat_grad[f][j].re = '0;
        beat_grad[f][j].im = '0;
        for (int u = 0; u < UPDATE_LANES; u++) begin
          beat_grad[f][j].re = beat_grad[f][j].re + BEAT_GRAD_W'(lane_grad[u][f][j].re);
          beat_grad[f][j].im = beat_grad[f][j].im + BEAT_GRAD_W'(lane_grad[u][f][j].im);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sample_q <= lane_sample[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_valid_q <= 1'b0;
    end else begin
      sample_valid_q <= lane_sample_valid[0];
    end
  end

  // Lanes other than 0 feed only the gradient
  /* verilator lint_off UNUSEDSIGNAL */
  logic sample_unused;
  assign sample_unused = ^{
    lane_sample[UPDATE_LANES-1:1],
    lane_sample_valid[UPDATE_LANES-1:1],
    lane_count[UPDATE_LANES-1:1],
    link_i.report_delay,
    link_i.flip_timeout
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Adaptation. The block setting also comes straight from both generations
  // of output 0 with the commit select, for the block end.
  logic block_pend;

  assign block_pend = cfg_force_i || commit_0.valid;

  tdr_eq_adapt #(
      .GRAD_DELAY(GRAD_DELAY)
  ) u_adapt (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .hold_i             (hold_q),
      .hold_start_i       (hold_start_q),
      .grad_i             (beat_grad),
      .sample_i           (sample_q),
      .sample_valid_i     (sample_valid_q),
      .block_log2_i       (new_0.cfg.block_log2),
      .block_log2_active_i(old_0.cfg.block_log2),
      .block_log2_pend_i  (cfg_pend_i.block_log2),
      .block_pend_i       (block_pend),
      .mu_shift_i         (new_0.cfg.mu_shift),
      .threshold_i        (new_0.cfg.converge_threshold),
      .snapshot_i         (snapshot_i),
      .master_o           (master),
      .taps_o             (taps_o),
      .converged_o        (stat_o.converged),
      .singular_o         (stat_o.singular),
      .snapshot_done_o    (stat_o.snapshot_done)
  );

  // The pair phase moves only at a commit, a slip, a force, a clear or a run
  `TDR_ASSERT(PairPhaseHeld_A, !$past(rst_ni) || $past
              (side_i.commit_x.valid || side_i.slip.valid || cfg_force_i || clear_i || pair_toggle)
              || (pair_phase_q == $past(pair_phase_q)), clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(PairPhaseKnown_A, pair_phase_q, clk_i, rst_ni)

  // The lanes' spans hold exactly the windows of the beat registers
  `TDR_ASSERT(SpanWindow_A, {lane_regressor_x, lane_regressor_y} == {regressor_x, regressor_y},
              clk_i, rst_ni)

  `TDR_ASSERT_KNOWN(SideKnown_A, side_o.valid, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(OutputKnown_A, side_o.valid ? {x_o, y_o, erase_o} : '0, clk_i, rst_ni)
  // The rows and the lead pick read the copies on bubbles too. The lanes
  // have no reset, so the case equality lets a copy match an output that is
  // still unknown in the first clocks after reset.
  `TDR_ASSERT(LocalCopy_A, {x_local, y_local} === {x_o, y_o}, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(PhaseKnown_A, phase_valid_i ? {phase_x_i, phase_y_i} : '0, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(StatKnown_A, stat_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Latency against a plain shift register, once it has filled. A beat in
  // flight at a clear must come out invalid and unerased.
  logic [LATENCY-1:0][$bits(side_t)+N-1:0] shadow_q;
  logic [LATENCY-1:0] dropped_q;
  int filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q  <= '0;
      dropped_q <= '0;
      filled_q  <= 0;
    end else begin
      shadow_q  <= {shadow_q[LATENCY-2:0], {side_i, erase_i}};
      dropped_q <= {dropped_q[LATENCY-2:0], 1'b0} | {LATENCY{clear_i}};
      if (filled_q != LATENCY) begin
        filled_q <= filled_q + 1;
      end
    end
  end

  side_t side_expected;
  logic [N-1:0] erase_expected;

  always_comb begin
    {side_expected, erase_expected} = shadow_q[LATENCY-1];
    if (dropped_q[LATENCY-1]) begin
      side_expected.valid = 1'b0;
      erase_expected = '0;
    end
  end

  `TDR_ASSERT(SideLatency_A,
              filled_q != LATENCY || {side_o, erase_o} == {side_expected, erase_expected}, clk_i,
              rst_ni)
  `TDR_ASSERT(ClearDropsRows_A, !dropped_q[LATENCY-1] || meta_out[0].flag == 1'b0, clk_i, rst_ni)
`endif

endmodule
