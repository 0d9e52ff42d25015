// Parallel feed-forward carrier phase estimator in two stages
//
// Prefix sums of the fourth powers are kept in RAM, so the window sum of any
// symbol is the difference of two reads, one ahead of it and one behind. Each
// lane takes the angle of its sum and divides by four (Viterbi-and-Viterbi).
// In the 16-QAM formats the fine stage corrects that coarse estimate from
// decisions on the coarse-derotated symbols, and the sum is unwrapped against
// the lane before it with a prefix tree over the quadrant steps. The data wait
// in fixed delays for both look-aheads, and the total carrier phase of the
// equalizer's update lanes is returned for its decision-directed rules. In
// 128-SP-QAM and PS-QPSK a joint lock turns y by a quarter turn where odd
// parity dominates.
module tdr_cpe
  import tdr_pkg::*;
  import tdr_rotate_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,
    input sym_t [SYM_PER_CLK-1:0] x_i,
    input sym_t [SYM_PER_CLK-1:0] y_i,
    input logic [SYM_PER_CLK-1:0] erase_i,
    input side_t side_i,
    input phase_t [SYM_PER_CLK-1:0] ramp_x_i,
    input phase_t [SYM_PER_CLK-1:0] ramp_y_i,
    input format_e format_pend_i,
    input cpe_cfg_t cfg_pend_i,
    input logic cfg_force_i,
    input link_cfg_t link_i,
    output sym_t [SYM_PER_CLK-1:0] x_o,
    output sym_t [SYM_PER_CLK-1:0] y_o,
    output logic [SYM_PER_CLK-1:0] erase_o,
    output side_t side_o,
    output phase_t [eq_update_lanes(SYM_PER_CLK)-1:0] phase_x_o,
    output phase_t [eq_update_lanes(SYM_PER_CLK)-1:0] phase_y_o,
    output logic phase_valid_o,
    output cpe_stat_t stat_o
);

  `include "tdr_assert.svh"

  localparam int N = SYM_PER_CLK;
  localparam int LANES = 2 * N;
  localparam int LANE_LOG2 = $clog2(N);
  localparam int UPDATE_LANES = eq_update_lanes(N);
  localparam int LATENCY = cpe_latency(N);

  // Look-ahead and window limits in symbols
  localparam int LOOK = 128;
  localparam int LOOK_BEATS = LOOK / N;
  localparam int MAX_WINDOW = 256;
  localparam int WINDOW_W = 9;

  // Widths
  localparam int PREFIX_IN_W = SYM_W + LANE_LOG2;
  localparam int SUM_W = 21;
  localparam int COMPONENTS = 4;
  localparam int LANE_SUM_W = COMPONENTS * SUM_W;
  localparam int BEAT_SUM_W = N * LANE_SUM_W;

  // Stage offsets in clocks from the input
  localparam int FOURTH_LATENCY = 4;
  localparam int PREFIX_LATENCY = (LANE_LOG2 + 1) / 2;
  localparam int AT_GATE = 1 + FOURTH_LATENCY + PREFIX_LATENCY;
  localparam int AT_WRITE = AT_GATE + 1;
  localparam int AT_SHIFT = AT_WRITE + LOOK_BEATS + 2;
  localparam int AT_CONFIG = AT_SHIFT - 2;
  localparam int ANGLE_LATENCY = 16;
  localparam int AT_ANGLE = AT_SHIFT + 1 + ANGLE_LATENCY;
  localparam int AT_COARSE = AT_ANGLE + 1;
  localparam int AT_DEROTATED = AT_COARSE + ROTATE_LATENCY;
  localparam int FINE_GATE = 3 + PREFIX_LATENCY;
  localparam int FINE_CONFIG = FINE_GATE + 1 + LOOK_BEATS;
  localparam int FINE_ANGLE = FINE_CONFIG + 3 + ANGLE_LATENCY;
  localparam int AT_FINE_GATE = AT_DEROTATED + FINE_GATE;
  localparam int AT_FINE_CONFIG = AT_DEROTATED + FINE_CONFIG;
  localparam int AT_FINE_ANGLE = AT_DEROTATED + FINE_ANGLE;
  localparam int AT_FINAL = AT_FINE_ANGLE + 1;
  localparam int AT_STEP = AT_FINAL + 1;
  localparam int AT_PHASE = AT_STEP + 1;
  localparam int AT_TOTAL = AT_PHASE + 1;
  localparam int AT_ROTATED = AT_PHASE + ROTATE_LATENCY;
  localparam int JOINT_GATE = 1 + PREFIX_LATENCY;
  localparam int JOINT_AHEAD = (N + 14) / N;
  localparam int AT_TURN = AT_ROTATED + 3 + PREFIX_LATENCY + JOINT_AHEAD;
  localparam int AT_SELECT = AT_TOTAL + 1;

  // Read delays of the two window edges
  localparam int LEAD_MAX = LOOK_BEATS + 1;
  localparam int TRAIL_MAX = LOOK_BEATS + 2 + (MAX_WINDOW / 2 + 1) / N;
  localparam int LEAD_W = $clog2(LEAD_MAX + 1);
  localparam int TRAIL_W = $clog2(TRAIL_MAX + 1);

  // Phase return
  localparam int Y_BEATS = MAX_POL_DELAY / N + 1;
  localparam int RETURN_EXTRA = return_delay(N) - pal_latency(N) - foe_latency(N) - AT_SELECT;
  localparam int AT_RETURN = AT_SELECT + RETURN_EXTRA;
  localparam int FRESH_TOP = (AT_RETURN > LATENCY) ? AT_RETURN : LATENCY;
  localparam int SIDE_REST_W = $bits(side_t) - 1;

  if (AT_TURN + 1 != LATENCY) begin : g_bad_latency
    $error("cpe_latency does not match the pipeline");
  end
  if (RETURN_EXTRA < 1) begin : g_bad_return
    $error("return_delay is too short for cpe");
  end

  typedef struct packed {
    logic signed [SUM_W-1:0] y_im;
    logic signed [SUM_W-1:0] y_re;
    logic signed [SUM_W-1:0] x_im;
    logic signed [SUM_W-1:0] x_re;
  } lane_sum_t;

  typedef struct packed {
    logic   joint;
    logic   joint_grid;
    logic   pair_switched;
    logic   erase;
    phase_t ramp_y;
    phase_t ramp_x;
    sym_t   y;
    sym_t   x;
  } lane_data_t;

  typedef struct packed {
    logic       partition;
    lane_data_t data;
  } lane_early_t;

  localparam int COARSE_W = PHASE_W - 2;

  typedef struct packed {
    logic y_valid;
    logic signed [COARSE_W-1:0] y;
    logic x_valid;
    logic signed [COARSE_W-1:0] x;
  } lane_coarse_t;

  // Generation of the format at the input. The tracker resets to a zero
  // literal, which an enum type does not take.
  typedef logic [$bits(format_e)-1:0] format_bits_t;
  format_bits_t format_old;
  format_bits_t format_new;
  mark_t format_bound;

  tdr_gen_track #(
      .cfg_t(format_bits_t)
  ) u_format_track (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .pend_i  (format_pend_i),
      .force_i (cfg_force_i),
      .commit_i(side_i.commit_x),
      .old_o   (format_old),
      .new_o   (format_new),
      .bound_o (format_bound)
  );

  // Sideband taps
  side_t side_config;
  side_t side_fine_config;
  side_t side_step;
  side_t side_total;
  side_t side_late;

  tdr_delay #(
      .WIDTH($bits(side_t)),
      .DEPTH(AT_CONFIG)
  ) u_side_config (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(side_i),
      .data_o(side_config)
  );

  tdr_delay #(
      .WIDTH($bits(side_t)),
      .DEPTH(AT_FINE_CONFIG - AT_CONFIG)
  ) u_side_fine_config (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(side_config),
      .data_o(side_fine_config)
  );

  tdr_delay #(
      .WIDTH($bits(side_t)),
      .DEPTH(AT_STEP - AT_FINE_CONFIG)
  ) u_side_step (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(side_fine_config),
      .data_o(side_step)
  );

  tdr_delay #(
      .WIDTH($bits(side_t)),
      .DEPTH(AT_TOTAL - AT_STEP)
  ) u_side_total (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(side_step),
      .data_o(side_total)
  );

  tdr_delay #(
      .WIDTH($bits(side_t)),
      .DEPTH(LATENCY - AT_TOTAL)
  ) u_side_out (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(side_total),
      .data_o(side_late)
  );

  // Fresh flags: a clear makes every beat in flight stale, and stale beats
  // leave invalid. They reach as far as the phase return.
  logic [FRESH_TOP:1] fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (clear_i) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= {fresh_q[FRESH_TOP-1:1], 1'b1};
    end
  end

  // Fourth powers
  sym_t [LANES-1:0] symbols;
  format_e [LANES-1:0] lane_format;
  logic [LANES-1:0] keep;
  logic [N-1:0] partition;
  logic [N-1:0] joint;
  logic [N-1:0] joint_grid;
  logic [N-1:0] pair_switched;
  sym_t [LANES-1:0] power4;

  for (genvar lane = 0; lane < N; lane++) begin : g_input
    logic use_new;
    assign use_new = format_bound.valid && lane >= int'(format_bound.lane);
    assign lane_format[lane] = format_e'(use_new ? format_new : format_old);
    assign lane_format[N+lane] = lane_format[lane];
    assign symbols[lane] = x_i[lane];
    assign symbols[N+lane] = y_i[lane];
    assign keep[lane] = side_i.valid && !erase_i[lane];
    assign keep[N+lane] = keep[lane];
    assign partition[lane] = keep[lane] &&
        (lane_format[lane] == FMT_PM_16QAM || lane_format[lane] == FMT_SP_128QAM);
    assign joint[lane] = keep[lane] &&
        (lane_format[lane] == FMT_SP_128QAM || lane_format[lane] == FMT_PS_QPSK);
    assign joint_grid[lane] = lane_format[lane] == FMT_SP_128QAM;
    assign pair_switched[lane] = lane_format[lane] == FMT_PS_QPSK;
  end

  // Input register, so the squares start from a flop
  sym_t [LANES-1:0] symbols_q;
  format_e [LANES-1:0] lane_format_q;
  logic [LANES-1:0] keep_q;

  always_ff @(posedge clk_i) begin
    symbols_q <= symbols;
    lane_format_q <= lane_format;
    keep_q <= keep;
  end

  tdr_cpe_fourth #(
      .LANES(LANES)
  ) u_fourth (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .data_i  (symbols_q),
      .format_i(lane_format_q),
      .keep_i  (keep_q),
      .power4_o(power4)
  );

  // Prefix sums within the beat, one tree per component
  logic signed [COMPONENTS-1:0][N-1:0][PREFIX_IN_W-1:0] prefix_in;
  logic signed [COMPONENTS-1:0][N-1:0][PREFIX_IN_W-1:0] prefix;

  for (genvar lane = 0; lane < N; lane++) begin : g_prefix_in
    assign prefix_in[0][lane] = PREFIX_IN_W'(power4[lane].re);
    assign prefix_in[1][lane] = PREFIX_IN_W'(power4[lane].im);
    assign prefix_in[2][lane] = PREFIX_IN_W'(power4[N+lane].re);
    assign prefix_in[3][lane] = PREFIX_IN_W'(power4[N+lane].im);
  end

  for (genvar component = 0; component < COMPONENTS; component++) begin : g_prefix
    tdr_cpe_prefix #(
        .LANES(N),
        .WIDTH(PREFIX_IN_W)
    ) u_prefix (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .data_i(prefix_in[component]),
        .sum_o (prefix[component])
    );
  end

  // Running prefix sums modulo 2^21, stale beats add nothing
  logic signed [COMPONENTS-1:0][SUM_W-1:0] base_q;
  lane_sum_t [N-1:0] running_d;
  lane_sum_t [N-1:0] running_q;
  logic gate;

  assign gate = fresh_q[AT_GATE];

  for (genvar lane = 0; lane < N; lane++) begin : g_running
    logic signed [COMPONENTS-1:0][SUM_W-1:0] part;
    for (genvar component = 0; component < COMPONENTS; component++) begin : g_component
      assign part[component] = gate ? SUM_W'($signed(prefix[component][lane])) : '0;
    end
    assign running_d[lane].x_re = base_q[0] + part[0];
    assign running_d[lane].x_im = base_q[1] + part[1];
    assign running_d[lane].y_re = base_q[2] + part[2];
    assign running_d[lane].y_im = base_q[3] + part[3];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      running_q <= '0;
    end else if (clear_i) begin
      base_q <= '0;
      running_q <= '0;
    end else begin
      base_q <= {
        running_d[N-1].y_im, running_d[N-1].y_re, running_d[N-1].x_im, running_d[N-1].x_re
      };
      running_q <= running_d;
    end
  end

  // Window configuration of the beat about to be read
  cpe_cfg_t cfg_old;
  cpe_cfg_t cfg_new;
  mark_t cfg_bound;
  logic [WINDOW_W-1:0] window;
  logic [WINDOW_W-1:0] half;
  logic [WINDOW_W-1:0] ahead;
  logic [WINDOW_W-1:0] behind;
  logic [LEAD_W-1:0] lead_delay_q;
  logic [TRAIL_W-1:0] trail_delay_q;
  logic [LANE_LOG2:0] ahead_lane_q;
  logic [LANE_LOG2:0] behind_lane_q;
  logic [LANE_LOG2:0] ahead_shift_q;
  logic [LANE_LOG2:0] behind_shift_q;

  tdr_gen_track #(
      .cfg_t(cpe_cfg_t)
  ) u_cfg_track (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .pend_i  (cfg_pend_i),
      .force_i (cfg_force_i),
      .commit_i(side_config.commit_x),
      .old_o   (cfg_old),
      .new_o   (cfg_new),
      .bound_o (cfg_bound)
  );

  // W symbols cover n - H to n + A, and the trailing read is at n - H - 1
  assign window = (cfg_new.window == '0) ? WINDOW_W'(1) :
      (cfg_new.window > WINDOW_W'(MAX_WINDOW)) ? WINDOW_W'(MAX_WINDOW) : cfg_new.window;
  assign half = window >> 1;
  assign ahead = window - half - 1'b1;
  assign behind = half + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_delay_q   <= LEAD_W'(LEAD_MAX);
      trail_delay_q  <= TRAIL_W'(LOOK_BEATS + 2);
      ahead_lane_q   <= '0;
      behind_lane_q  <= '0;
      ahead_shift_q  <= '0;
      behind_shift_q <= '0;
    end else begin
      lead_delay_q   <= LEAD_W'(LEAD_MAX - 32'(ahead >> LANE_LOG2));
      trail_delay_q  <= TRAIL_W'(LOOK_BEATS + 2 + 32'(behind >> LANE_LOG2));
      ahead_lane_q   <= (LANE_LOG2 + 1)'(ahead & WINDOW_W'(N - 1));
      behind_lane_q  <= (LANE_LOG2 + 1)'(behind & WINDOW_W'(N - 1));
      ahead_shift_q  <= ahead_lane_q;
      behind_shift_q <= (LANE_LOG2 + 1)'(N) - behind_lane_q;
    end
  end

  // Window edges
  logic [BEAT_SUM_W-1:0] lead_newer;
  logic [BEAT_SUM_W-1:0] lead_older;
  logic [BEAT_SUM_W-1:0] trail_newer;
  logic [BEAT_SUM_W-1:0] trail_older;

  tdr_cpe_history #(
      .WIDTH(BEAT_SUM_W),
      .MAX_DELAY(LEAD_MAX)
  ) u_lead (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .data_i (running_q),
      .delay_i(lead_delay_q),
      .newer_o(lead_newer),
      .older_o(lead_older)
  );

  tdr_cpe_history #(
      .WIDTH(BEAT_SUM_W),
      .MAX_DELAY(TRAIL_MAX)
  ) u_trail (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .data_i (running_q),
      .delay_i(trail_delay_q),
      .newer_o(trail_newer),
      .older_o(trail_older)
  );

  // Line the edges up with the output lanes
  lane_sum_t [2*N-1:0] lead_pair;
  lane_sum_t [2*N-1:0] trail_pair;
  lane_sum_t [  N-1:0] lead_q;
  lane_sum_t [  N-1:0] trail_q;

  assign lead_pair  = {lead_newer, lead_older};
  assign trail_pair = {trail_newer, trail_older};

  // Lane shifters written as selects of constant lanes, so no read can leave
  // the pair
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < N; lane++) begin
      for (int shift = 0; shift < N; shift++) begin
        if (ahead_shift_q == (LANE_LOG2 + 1)'(shift)) begin
          lead_q[lane] <= lead_pair[lane+shift];
        end
        if (behind_shift_q == (LANE_LOG2 + 1)'(shift + 1)) begin
          trail_q[lane] <= trail_pair[lane+shift+1];
        end
      end
    end
  end

  // Window sums and their angles
  phase_t [LANES-1:0] angle;
  logic [LANES-1:0] nonzero;
  logic [ANGLE_LATENCY-1:0][LANES-1:0] nonzero_q;

  for (genvar lane = 0; lane < N; lane++) begin : g_angle
    logic signed [SUM_W-1:0] x_re;
    logic signed [SUM_W-1:0] x_im;
    logic signed [SUM_W-1:0] y_re;
    logic signed [SUM_W-1:0] y_im;

    assign x_re = lead_q[lane].x_re - trail_q[lane].x_re;
    assign x_im = lead_q[lane].x_im - trail_q[lane].x_im;
    assign y_re = lead_q[lane].y_re - trail_q[lane].y_re;
    assign y_im = lead_q[lane].y_im - trail_q[lane].y_im;
    assign nonzero[lane] = x_re != '0 || x_im != '0;
    assign nonzero[N+lane] = y_re != '0 || y_im != '0;

    tdr_cpe_angle #(
        .WIDTH(SUM_W)
    ) u_x (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (x_re),
        .im_i   (x_im),
        .angle_o(angle[lane])
    );

    tdr_cpe_angle #(
        .WIDTH(SUM_W)
    ) u_y (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (y_re),
        .im_i   (y_im),
        .angle_o(angle[N+lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonzero_q <= '0;
    end else begin
      nonzero_q <= {nonzero_q[ANGLE_LATENCY-2:0], nonzero};
    end
  end

  // Coarse estimate: half a turn removes the pi of the QPSK fourth power
  logic signed [LANES-1:0][COARSE_W-1:0] coarse_d;
  logic [LANES-1:0] coarse_valid_d;
  logic signed [LANES-1:0][COARSE_W-1:0] coarse_q;
  logic [LANES-1:0] coarse_valid_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_coarse
    logic signed [ PHASE_W-1:0] centred;
    logic signed [COARSE_W-1:0] quarter;

    assign centred = $signed(angle[lane] + phase_t'(1 << (PHASE_W - 1)));
    assign quarter = COARSE_W'(centred >>> 2);
    assign coarse_valid_d[lane] = nonzero_q[ANGLE_LATENCY-1][lane] && fresh_q[AT_ANGLE];
    assign coarse_d[lane] = coarse_valid_d[lane] ? quarter : '0;
  end

  // The table addresses of the coarse derotation are folded here, a clock
  // ahead of the table, so the table stage starts from a register
  rotate_index_t [LANES-1:0] coarse_index_d;
  rotate_index_t [LANES-1:0] coarse_index_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_coarse_index
    tdr_rotate_index u_index (
        .phase_i(phase_t'($signed(coarse_d[lane]))),
        .index_o(coarse_index_d[lane])
    );
  end

  always_ff @(posedge clk_i) begin
    coarse_q <= coarse_d;
    coarse_valid_q <= coarse_valid_d;
    coarse_index_q <= coarse_index_d;
  end

  // Look-ahead delay of the coarse stage
  lane_early_t [N-1:0] early_in;
  lane_early_t [N-1:0] early_late;

  for (genvar lane = 0; lane < N; lane++) begin : g_early_in
    assign early_in[lane] = '{
            partition: partition[lane],
            data: '{
                joint: joint[lane],
                joint_grid: joint_grid[lane],
                pair_switched: pair_switched[lane],
                erase: erase_i[lane],
                ramp_y: ramp_y_i[lane],
                ramp_x: ramp_x_i[lane],
                y: y_i[lane],
                x: x_i[lane]
            }
        };
  end

  tdr_cpe_delay #(
      .WIDTH($bits(early_in)),
      .DELAY(AT_COARSE)
  ) u_early_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(early_in),
      .data_o(early_late)
  );

  // Coarse derotation for the fine stage
  sym_t [LANES-1:0] early_symbols;
  sym_t [LANES-1:0] derotated;
  logic [ROTATE_LATENCY-1:0][N-1:0] partition_q;

  for (genvar lane = 0; lane < N; lane++) begin : g_early
    assign early_symbols[lane]   = early_late[lane].data.x;
    assign early_symbols[N+lane] = early_late[lane].data.y;
  end

  tdr_rotate_indexed #(
      .LANES(LANES)
  ) u_coarse_rotate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (early_symbols),
      .index_i(coarse_index_q),
      .data_o (derotated)
  );

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < N; lane++) begin
      partition_q[0][lane] <= early_late[lane].partition;
    end
    for (int stage = 1; stage < ROTATE_LATENCY; stage++) begin
      partition_q[stage] <= partition_q[stage-1];
    end
  end

  // Fine stage
  cpe_cfg_t fine_cfg_old;
  cpe_cfg_t fine_cfg_new;
  mark_t fine_cfg_bound;
  phase_t [LANES-1:0] fine_angle;
  logic [LANES-1:0] fine_valid;

  tdr_gen_track #(
      .cfg_t(cpe_cfg_t)
  ) u_fine_cfg_track (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .pend_i  (cfg_pend_i),
      .force_i (cfg_force_i),
      .commit_i(side_fine_config.commit_x),
      .old_o   (fine_cfg_old),
      .new_o   (fine_cfg_new),
      .bound_o (fine_cfg_bound)
  );

  tdr_cpe_fine #(
      .N(N),
      .WINDOW_W(WINDOW_W)
  ) u_fine (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .data_i  (derotated),
      .use_i   (partition_q[ROTATE_LATENCY-1]),
      .gate_i  (fresh_q[AT_FINE_GATE]),
      .window_i(fine_cfg_new.window_fine),
      .angle_o (fine_angle),
      .valid_o (fine_valid)
  );

  // Coarse estimates wait for the fine correction
  lane_coarse_t [N-1:0] coarse_in;
  lane_coarse_t [N-1:0] coarse_late;

  for (genvar lane = 0; lane < N; lane++) begin : g_coarse_in
    assign coarse_in[lane] = '{
            y_valid: coarse_valid_q[N+lane],
            y: coarse_q[N+lane],
            x_valid: coarse_valid_q[lane],
            x: coarse_q[lane]
        };
  end

  tdr_cpe_delay #(
      .WIDTH($bits(coarse_in)),
      .DELAY(AT_FINE_ANGLE - AT_COARSE)
  ) u_coarse_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(coarse_in),
      .data_o(coarse_late)
  );

  // Coarse plus correction, brought back to -pi/4 to pi/4
  phase_t [LANES-1:0] final_q;
  logic   [LANES-1:0] final_valid_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [COARSE_W-1:0] estimate;
      logic estimate_valid;
      logic [COARSE_W-1:0] sum;
      if (lane < N) begin
        estimate = coarse_late[lane].x;
        estimate_valid = coarse_late[lane].x_valid;
      end else begin
        estimate = coarse_late[lane-N].y;
        estimate_valid = coarse_late[lane-N].y_valid;
      end
      sum = estimate + (fine_valid[lane] ? fine_angle[lane][COARSE_W-1:0] : '0);
      final_q[lane] <= phase_t'($signed(sum));
      final_valid_q[lane] <= estimate_valid || fine_valid[lane];
    end
  end

  // Unwrap
  cpe_cfg_t step_cfg_old;
  cpe_cfg_t step_cfg_new;
  mark_t step_cfg_bound;
  phase_t [LANES-1:0] phase_q;
  logic [LANES-1:0] slip_q;

  tdr_gen_track #(
      .cfg_t(cpe_cfg_t)
  ) u_step_track (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .pend_i  (cfg_pend_i),
      .force_i (cfg_force_i),
      .commit_i(side_step.commit_x),
      .old_o   (step_cfg_old),
      .new_o   (step_cfg_new),
      .bound_o (step_cfg_bound)
  );

  tdr_cpe_unwrap #(
      .N(N)
  ) u_unwrap (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .estimate_i      (final_q),
      .estimate_valid_i(final_valid_q),
      .fresh_estimate_i(fresh_q[AT_FINAL]),
      .fresh_step_i    (fresh_q[AT_STEP]),
      .valid_step_i    (side_step.valid),
      .threshold_i     (step_cfg_new.slip_threshold),
      .phase_o         (phase_q),
      .slip_o          (slip_q)
  );

  // Look-ahead delay of the fine stage
  lane_data_t [N-1:0] data_mid;
  lane_data_t [N-1:0] data_late;

  for (genvar lane = 0; lane < N; lane++) begin : g_data_mid
    assign data_mid[lane] = early_late[lane].data;
  end

  tdr_cpe_delay #(
      .WIDTH($bits(data_mid)),
      .DELAY(AT_PHASE - AT_COARSE)
  ) u_data_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(data_mid),
      .data_o(data_late)
  );

  // Final derotation
  sym_t [LANES-1:0] late_symbols;
  sym_t [LANES-1:0] rotated;
  logic [ROTATE_LATENCY-1:0][N-1:0] erase_pipe_q;
  logic [ROTATE_LATENCY-1:0][N-1:0] joint_pipe_q;
  logic [ROTATE_LATENCY-1:0][N-1:0] grid_pipe_q;

  for (genvar lane = 0; lane < N; lane++) begin : g_late
    assign late_symbols[lane]   = data_late[lane].x;
    assign late_symbols[N+lane] = data_late[lane].y;
  end

  tdr_rotate #(
      .LANES(LANES)
  ) u_rotate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (late_symbols),
      .phase_i(phase_q),
      .data_o (rotated)
  );

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < N; lane++) begin
      erase_pipe_q[0][lane] <= data_late[lane].erase;
      joint_pipe_q[0][lane] <= data_late[lane].joint;
      grid_pipe_q[0][lane]  <= data_late[lane].joint_grid;
    end
    for (int stage = 1; stage < ROTATE_LATENCY; stage++) begin
      erase_pipe_q[stage] <= erase_pipe_q[stage-1];
      joint_pipe_q[stage] <= joint_pipe_q[stage-1];
      grid_pipe_q[stage]  <= grid_pipe_q[stage-1];
    end
  end

  // Joint lock
  logic [N-1:0] turn;
  logic [N-1:0] turn_change;

  tdr_cpe_joint #(
      .N(N)
  ) u_joint (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .data_i  (rotated),
      .use_i   (joint_pipe_q[ROTATE_LATENCY-1]),
      .grid_i  (grid_pipe_q[ROTATE_LATENCY-1]),
      .gate_i  (fresh_q[AT_ROTATED+JOINT_GATE]),
      .fresh_i (fresh_q[AT_TURN]),
      .turn_o  (turn),
      .change_o(turn_change)
  );

  // Symbols and total phases wait for the lock
  typedef struct packed {
    logic erase;
    sym_t y;
    sym_t x;
  } lane_lock_t;

  lane_lock_t [N-1:0] lock_in;
  lane_lock_t [N-1:0] lock_late;

  for (genvar lane = 0; lane < N; lane++) begin : g_lock_in
    assign lock_in[lane] = '{
            erase: erase_pipe_q[ROTATE_LATENCY-1][lane],
            y: rotated[N+lane],
            x: rotated[lane]
        };
  end

  tdr_cpe_delay #(
      .WIDTH($bits(lock_in)),
      .DELAY(AT_TURN - AT_ROTATED)
  ) u_lock_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(lock_in),
      .data_o(lock_late)
  );

  // A quarter turn of y: j * (re + j im) = -im + j re
  function automatic sym_t quarter_turn(sym_t value);
    sym_t turned;
    turned.re = (value.im == -SYM_W'(1 << (SYM_W - 1))) ? SYM_W'((1 << (SYM_W - 1)) - 1) :
        -value.im;
    turned.im = value.re;
    return turned;
  endfunction

  sym_t [N-1:0] x_q;
  sym_t [N-1:0] y_q;
  logic [N-1:0] erase_q;
  logic turn_slip_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < N; lane++) begin
      x_q[lane] <= lock_late[lane].x;
      y_q[lane] <= turn[lane] ? quarter_turn(lock_late[lane].y) : lock_late[lane].y;
      erase_q[lane] <= lock_late[lane].erase;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_slip_q <= 1'b0;
    end else begin
      turn_slip_q <= |turn_change;
    end
  end

  assign x_o = x_q;
  assign y_o = y_q;

  always_comb begin
    side_o = side_late;
    side_o.valid = side_late.valid && fresh_q[LATENCY];
    erase_o = fresh_q[LATENCY] ? erase_q : '0;
  end

  // Slip pulses and lock
  localparam int LOCK_BEATS = 256;
  localparam int LOCK_W = $clog2(LOCK_BEATS + 1);
  localparam int SLIP_STAGES = LATENCY - AT_PHASE;
  logic [SLIP_STAGES-1:0][1:0] slip_pipe_q;
  logic [1:0] slip_out;
  logic carrier_slip;
  logic [LOCK_W-1:0] lock_count_q;

  // A change of the joint lock counts as a slip of y but leaves the lock
  // alone. On a wrong polarization assignment the pairs are 2D apart and the
  // joint lock changes every few symbols, and the lock must still rise so
  // that the search can time out and flip the assignment.
  assign slip_out = slip_pipe_q[SLIP_STAGES-1] | {turn_slip_q, 1'b0};
  assign carrier_slip = |slip_pipe_q[SLIP_STAGES-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slip_pipe_q  <= '0;
      lock_count_q <= '0;
    end else begin
      slip_pipe_q[0] <= {|slip_q[LANES-1:N], |slip_q[N-1:0]};
      for (int stage = 1; stage < SLIP_STAGES; stage++) begin
        slip_pipe_q[stage] <= slip_pipe_q[stage-1];
      end
      if (clear_i) begin
        lock_count_q <= '0;
      end else if (side_o.valid) begin
        if (carrier_slip) begin
          lock_count_q <= '0;
        end else if (lock_count_q != LOCK_W'(LOCK_BEATS)) begin
          lock_count_q <= lock_count_q + 1'b1;
        end
      end
    end
  end

  assign stat_o = '{
          locked: lock_count_q == LOCK_W'(LOCK_BEATS),
          slip_x: side_o.valid && slip_out[0],
          slip_y: side_o.valid && slip_out[1]
      };

  // Total phase per lane, before the joint lock
  phase_t [N-1:0] total_x_q;
  phase_t [N-1:0] total_y_q;
  logic   [N-1:0] pair_switched_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < N; lane++) begin
      total_x_q[lane] <= data_late[lane].ramp_x + phase_q[lane];
      total_y_q[lane] <= data_late[lane].ramp_y + phase_q[N+lane];
      pair_switched_q[lane] <= data_late[lane].pair_switched;
    end
  end

  // Recent beats, newest at the top, for the lookup D symbols back. In
  // PS-QPSK x is looked up there too, so that both phases of the aligned
  // pair come back together.
  phase_t [Y_BEATS*N-1:0] x_recent_q;
  phase_t [Y_BEATS*N-1:0] y_recent_q;
  phase_t [(Y_BEATS+1)*N-1:0] x_window;
  phase_t [(Y_BEATS+1)*N-1:0] y_window;
  logic [DELAY_W-1:0] pol_delay_q;

  if (Y_BEATS > 1) begin : g_y_shift
    always_ff @(posedge clk_i) begin
      x_recent_q <= {total_x_q, x_recent_q[Y_BEATS*N-1:N]};
      y_recent_q <= {total_y_q, y_recent_q[Y_BEATS*N-1:N]};
    end
  end else begin : g_y_single
    always_ff @(posedge clk_i) begin
      x_recent_q <= total_x_q;
      y_recent_q <= total_y_q;
    end
  end

  assign x_window = {total_x_q, x_recent_q};
  assign y_window = {total_y_q, y_recent_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pol_delay_q <= '0;
    end else begin
      pol_delay_q <= (link_i.pol_delay > DELAY_W'(MAX_POL_DELAY)) ? DELAY_W'(MAX_POL_DELAY) :
          link_i.pol_delay;
    end
  end

  // Update lanes
  phase_t [UPDATE_LANES-1:0] return_x_q;
  phase_t [UPDATE_LANES-1:0] return_y_q;

  always_ff @(posedge clk_i) begin
    for (int update = 0; update < UPDATE_LANES; update++) begin
      for (int delay = 0; delay <= MAX_POL_DELAY; delay++) begin
        if (pol_delay_q == DELAY_W'(delay)) begin
          return_x_q[update] <= pair_switched_q[update*N/UPDATE_LANES] ?
              x_window[Y_BEATS*N+update*N/UPDATE_LANES-delay] :
              total_x_q[update*N/UPDATE_LANES];
          return_y_q[update] <= y_window[Y_BEATS*N+update*N/UPDATE_LANES-delay];
        end
      end
    end
  end

  logic return_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q <= 1'b0;
    end else begin
      return_valid_q <= side_total.valid;
    end
  end

  logic return_valid_late;

  tdr_delay #(
      .WIDTH(2 * UPDATE_LANES * PHASE_W + 1),
      .DEPTH(RETURN_EXTRA)
  ) u_return_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({return_valid_q, return_x_q, return_y_q}),
      .data_o({return_valid_late, phase_x_o, phase_y_o})
  );

  assign phase_valid_o = return_valid_late && fresh_q[AT_RETURN];

  // Each tracker reads its own field for whole beats, so the old generation,
  // the bound lane and the other fields are not used
  logic unused_inputs;
  assign unused_inputs = ^{
    cfg_old,
    cfg_bound,
    fine_cfg_old,
    fine_cfg_bound,
    step_cfg_old,
    step_cfg_bound,
    cfg_new.slip_threshold,
    cfg_new.window_fine,
    fine_cfg_new.window,
    fine_cfg_new.slip_threshold,
    step_cfg_new.window,
    step_cfg_new.window_fine,
    link_i.report_delay,
    link_i.flip_timeout,
    side_config,
    side_fine_config,
    side_step,
    side_total
  };

  // The latency check waits until the pipeline holds only beats seen after reset
  localparam int SETTLE_W = $clog2(LATENCY + 1);
  logic [SETTLE_W-1:0] settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (settle_q != SETTLE_W'(LATENCY)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // Sideband apart from the valid bit
  logic settled;
  logic [SIDE_REST_W-1:0] side_rest_in;
  logic [SIDE_REST_W-1:0] side_rest_out;

  assign settled = settle_q == SETTLE_W'(LATENCY);
  assign side_rest_in = side_i[SIDE_REST_W-1:0];
  assign side_rest_out = side_o[SIDE_REST_W-1:0];

  // A deep $past is fine here, because assertions are only simulated
  /* verilator lint_off TICKCOUNT */
  `TDR_ASSERT(a_side_latency, settled |-> side_rest_out == $past(side_rest_in, LATENCY), clk_i,
              rst_ni)
  `TDR_ASSERT(a_valid_latency, settled && side_o.valid |-> $past(side_i.valid, LATENCY), clk_i,
              rst_ni)
  for (genvar age = 1; age <= FRESH_TOP; age++) begin : g_clear_drop
    if (age <= LATENCY) begin : g_side
      `TDR_ASSERT(a_clear_drop, $past(clear_i, age) |-> !side_o.valid && erase_o == '0, clk_i,
                  rst_ni)
    end
    if (age <= AT_RETURN) begin : g_return
      `TDR_ASSERT(a_clear_return, $past(clear_i, age) |-> !phase_valid_o, clk_i, rst_ni)
    end
  end
  /* verilator lint_on TICKCOUNT */
  `TDR_ASSERT(a_known_output, side_o.valid |-> !$isunknown({x_o, y_o, erase_o}), clk_i, rst_ni)
  `TDR_ASSERT(a_known_status, !$isunknown({stat_o, phase_valid_o}), clk_i, rst_ni)

endmodule
