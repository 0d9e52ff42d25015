// Parallel feed-forward carrier phase estimator in two stages
//
// Prefix sums of the fourth powers are kept in RAM, so the window sum of any
// symbol is the difference of two reads, one ahead of it and one behind. Each
// lane takes the angle of its sum and divides by four (Viterbi-and-Viterbi).
// In the 16-QAM formats the fine stage turns the middle ring of the
// coarse-derotated symbols onto the other rings, rotates every term back into
// the input's frame and takes the quarter angle of a second window in place of
// the coarse estimate. The estimate is unwrapped against the lane before it
// with a prefix tree over the quadrant steps. The data wait in fixed delays
// for both look-aheads, and the total carrier phase of the equalizer's update
// lanes is returned for its decision-directed rules. In 128-SP-QAM and
// PS-QPSK a joint lock turns y by a quarter turn where odd parity dominates.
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
  localparam int LATENCY = cpe_latency(N);

  // Look-ahead in symbols and window field width
  localparam int LOOK = 128;
  localparam int LOOK_BEATS = LOOK / N;
  localparam int WINDOW_W = 9;

  // Stage offsets in clocks from the input
  // Fourth power, and the window's input register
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
  // Fine stage from the derotated symbols: its input register, fourth power,
  // border register, turn products and sums, back rotation, then the
  // window's input register and prefix tree
  localparam int FINE_GATE = 10 + ROTATE_LATENCY + PREFIX_LATENCY;
  localparam int FINE_CONFIG = FINE_GATE + LOOK_BEATS;
  localparam int FINE_ANGLE = FINE_CONFIG + 4 + ANGLE_LATENCY;
  localparam int AT_FINE_GATE = AT_DEROTATED + FINE_GATE;
  localparam int AT_FINE_CONFIG = AT_DEROTATED + FINE_CONFIG;
  localparam int AT_FINE_ANGLE = AT_DEROTATED + FINE_ANGLE;
  localparam int AT_FINAL = AT_FINE_ANGLE + 2;
  localparam int AT_STEP = AT_FINAL + 1;
  localparam int AT_PHASE = AT_STEP + 1;
  localparam int AT_TOTAL = AT_PHASE + 1;
  localparam int AT_ROTATED = AT_PHASE + ROTATE_LATENCY;
  localparam int JOINT_GATE = 1 + PREFIX_LATENCY;
  localparam int JOINT_AHEAD = (N + 14) / N;
  localparam int AT_TURN = AT_ROTATED + 3 + PREFIX_LATENCY + JOINT_AHEAD;
  localparam int AT_SELECT = AT_TOTAL + 1;

  // Phase return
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

  // Lane formats and flags
  sym_t [LANES-1:0] symbols;
  format_e [LANES-1:0] lane_format;
  logic [LANES-1:0] keep;
  logic [N-1:0] partition;
  logic [N-1:0] joint;
  logic [N-1:0] joint_grid;
  logic [N-1:0] pair_switched;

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

  // Window of the beat about to be read
  cpe_cfg_t cfg_old;
  cpe_cfg_t cfg_new;
  mark_t cfg_bound;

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

  // Coarse stage
  logic signed [LANES-1:0][COARSE_W-1:0] coarse_q;
  logic [LANES-1:0] coarse_valid_q;
  rotate_value_t [LANES-1:0] coarse_value_q;

  tdr_cpe_coarse #(
      .N(N),
      .WINDOW_W(WINDOW_W)
  ) u_coarse (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .data_i  (symbols),
      .format_i(lane_format),
      .keep_i  (keep),
      .gate_i  (fresh_q[AT_GATE-1]),
      .fresh_i (fresh_q[AT_ANGLE]),
      .window_i(cfg_new.window),
      .coarse_o(coarse_q),
      .valid_o (coarse_valid_q),
      .value_o (coarse_value_q)
  );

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

  tdr_rotate_core #(
      .LANES(LANES)
  ) u_coarse_rotate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (early_symbols),
      .value_i(coarse_value_q),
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

  // Coarse estimates wait for the fine estimate
  lane_coarse_t [N-1:0] coarse_in;
  lane_coarse_t [N-1:0] coarse_late;
  logic signed [LANES-1:0][COARSE_W-1:0] coarse_wait;
  logic [LANES-1:0] coarse_wait_valid;

  for (genvar lane = 0; lane < N; lane++) begin : g_coarse_in
    assign coarse_in[lane] = '{
            y_valid: coarse_valid_q[N+lane],
            y: coarse_q[N+lane],
            x_valid: coarse_valid_q[lane],
            x: coarse_q[lane]
        };
    assign coarse_wait[lane] = coarse_late[lane].x;
    assign coarse_wait[N+lane] = coarse_late[lane].y;
    assign coarse_wait_valid[lane] = coarse_late[lane].x_valid;
    assign coarse_wait_valid[N+lane] = coarse_late[lane].y_valid;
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

  // Combined estimate, fine where it is valid and coarse elsewhere. The gate
  // is taken a clock earlier than the coarse stage's, because the fine stage
  // registers it before the window does.
  phase_t [LANES-1:0] final_estimate;
  logic   [LANES-1:0] final_valid;

  tdr_cpe_fine #(
      .N(N),
      .WINDOW_W(WINDOW_W)
  ) u_fine (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .data_i        (derotated),
      .use_i         (partition_q[ROTATE_LATENCY-1]),
      .gate_i        (fresh_q[AT_FINE_GATE-2]),
      .window_i      (fine_cfg_new.window_fine),
      .early_coarse_i(coarse_q),
      .coarse_i      (coarse_wait),
      .coarse_valid_i(coarse_wait_valid),
      .estimate_o    (final_estimate),
      .valid_o       (final_valid)
  );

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
      .estimate_i      (final_estimate),
      .estimate_valid_i(final_valid),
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
  logic [ROTATE_LATENCY-1:0][N-1:0] format_pipe_q;

  phase_t [N-1:0] ramp_x_late;
  phase_t [N-1:0] ramp_y_late;

  for (genvar lane = 0; lane < N; lane++) begin : g_late
    assign late_symbols[lane]   = data_late[lane].x;
    assign late_symbols[N+lane] = data_late[lane].y;
    assign ramp_x_late[lane]    = data_late[lane].ramp_x;
    assign ramp_y_late[lane]    = data_late[lane].ramp_y;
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
      erase_pipe_q[0][lane]  <= data_late[lane].erase;
      joint_pipe_q[0][lane]  <= data_late[lane].joint;
      grid_pipe_q[0][lane]   <= data_late[lane].joint_grid;
      format_pipe_q[0][lane] <= data_late[lane].joint_grid || data_late[lane].pair_switched;
    end
    for (int stage = 1; stage < ROTATE_LATENCY; stage++) begin
      erase_pipe_q[stage]  <= erase_pipe_q[stage-1];
      joint_pipe_q[stage]  <= joint_pipe_q[stage-1];
      grid_pipe_q[stage]   <= grid_pipe_q[stage-1];
      format_pipe_q[stage] <= format_pipe_q[stage-1];
    end
  end

  // Joint lock
  logic [N-1:0] turn;
  logic [N-1:0] turn_change;
  logic delayed_q;
  logic pair_random;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delayed_q <= 1'b0;
    end else begin
      delayed_q <= link_i.pol_delay != '0;
    end
  end

  tdr_cpe_joint #(
      .N(N)
  ) u_joint (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .data_i  (rotated),
      .use_i   (joint_pipe_q[ROTATE_LATENCY-1]),
      .grid_i  (grid_pipe_q[ROTATE_LATENCY-1]),
      .format_i(format_pipe_q[ROTATE_LATENCY-1]),
      .gate_i  (fresh_q[AT_ROTATED+JOINT_GATE-1]),
      .fresh_i (fresh_q[AT_TURN]),
      .delayed_i(delayed_q),
      .turn_o  (turn),
      .change_o(turn_change),
      .random_o(pair_random)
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

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < N; lane++) begin
      x_q[lane] <= lock_late[lane].x;
      y_q[lane] <= turn[lane] ? quarter_turn(lock_late[lane].y) : lock_late[lane].y;
      erase_q[lane] <= lock_late[lane].erase;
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
  tdr_cpe_status #(
      .N          (N),
      .SLIP_STAGES(LATENCY - AT_PHASE - 1)
  ) u_status (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .slip_i       (slip_q),
      .turn_change_i(turn_change),
      .valid_i      (side_o.valid),
      .pair_random_i(pair_random),
      .stat_o       (stat_o)
  );

  // Phase return
  logic [N-1:0] pair_switched_late;
  logic return_valid_late;

  for (genvar lane = 0; lane < N; lane++) begin : g_return_in
    assign pair_switched_late[lane] = data_late[lane].pair_switched;
  end

  tdr_cpe_return #(
      .N    (N),
      .EXTRA(RETURN_EXTRA)
  ) u_return (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ramp_x_i       (ramp_x_late),
      .ramp_y_i       (ramp_y_late),
      .phase_i        (phase_q),
      .pair_switched_i(pair_switched_late),
      .valid_i        (side_total.valid),
      .pol_delay_i    (link_i.pol_delay),
      .phase_x_o      (phase_x_o),
      .phase_y_o      (phase_y_o),
      .valid_o        (return_valid_late)
  );

  assign phase_valid_o = return_valid_late && fresh_q[AT_RETURN];

  // Each tracker reads its own field for whole beats, so the old generation,
  // the bound lane and the other fields are not used.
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
