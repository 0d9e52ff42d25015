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
// lanes is returned for its decision-directed rules, and the slope of that
// phase goes back to foe as the carrier frequency for its ramp. In 128-SP-QAM
// and PS-QPSK a joint lock turns y by a quarter turn where odd parity
// dominates, and the turn leaves with each lane.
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
    output logic [SYM_PER_CLK-1:0] turn_o,
    output logic signed [FREQ_W-1:0] freq_o,
    output logic freq_valid_o,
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

  // Copies of the lane flags, one per group of lanes
  localparam int GROUP = 8;
  localparam int GROUPS = (N + GROUP - 1) / GROUP;

  // Clocks through the window, from its data input: the gate comes with the
  // last prefix register, the length four clocks before the edges are read,
  // and the angle 22 clocks after that read
  localparam int PREFIX_LATENCY = (LANE_LOG2 + 1) / 2;
  localparam int WINDOW_READ = 3 + PREFIX_LATENCY + LOOK_BEATS;
  localparam int WINDOW_CONFIG = WINDOW_READ - 4;
  localparam int WINDOW_LATENCY = WINDOW_READ + 22;

  // Stage offsets in clocks from the input. Lane formats and data are
  // registered here first, and the fourth power registers both its ends.
  localparam int AT_ENTRY = 1;
  localparam int FOURTH_LATENCY = 5;
  localparam int AT_WINDOW = AT_ENTRY + FOURTH_LATENCY;
  localparam int AT_GATE = AT_WINDOW + PREFIX_LATENCY;
  localparam int AT_CONFIG = AT_WINDOW + WINDOW_CONFIG;
  localparam int AT_ANGLE = AT_WINDOW + WINDOW_LATENCY;
  localparam int AT_COARSE = AT_ANGLE + 3;
  localparam int DEROTATE_LATENCY = ROTATE_LATENCY + 1;
  localparam int AT_DEROTATED = AT_COARSE + DEROTATE_LATENCY;
  // Fine stage from the derotated symbols: its input register, fourth power,
  // border register, turn products and sums, back rotation with its input
  // register, then the window. The stage registers the window length and the
  // gate before the window does.
  localparam int FINE_WINDOW = 10 + ROTATE_LATENCY;
  localparam int FINE_GATE = FINE_WINDOW + 1 + PREFIX_LATENCY;
  localparam int FINE_CONFIG = FINE_WINDOW + WINDOW_CONFIG - 1;
  localparam int FINE_ANGLE = FINE_WINDOW + WINDOW_LATENCY;
  localparam int AT_FINE_GATE = AT_DEROTATED + FINE_GATE;
  localparam int AT_FINE_CONFIG = AT_DEROTATED + FINE_CONFIG;
  localparam int AT_FINE_ANGLE = AT_DEROTATED + FINE_ANGLE;
  localparam int AT_FINAL = AT_FINE_ANGLE + 2;
  // The unwrap registers its inputs, so the step flags come a clock after the
  // estimate and the threshold a clock after them
  localparam int AT_STEP = AT_FINAL + 1;
  localparam int AT_UNWRAP = AT_STEP + 1;
  localparam int AT_PHASE = AT_UNWRAP + 1;
  localparam int AT_ROTATED = AT_PHASE + ROTATE_LATENCY + ROTATE_TABLE_STAGES;
  // Joint lock from the rotated symbols: its input register, parity, prefix
  // tree, running counts and look-ahead to the turn. The turn change and the
  // erase mask leave a clock after it, and the symbols three clocks after it.
  localparam int JOINT_AHEAD = (N + 14) / N;
  localparam int JOINT_TURN = 3 + PREFIX_LATENCY + JOINT_AHEAD;
  localparam int AT_TURN = AT_ROTATED + JOINT_TURN;
  localparam int AT_SELECT = AT_PHASE + 3;

  // Phase return
  localparam int RETURN_EXTRA = return_delay(N) - pal_latency(N) - foe_latency(N) - AT_SELECT;
  localparam int AT_RETURN = AT_SELECT + RETURN_EXTRA;
  localparam int FRESH_TOP = (AT_RETURN > LATENCY) ? AT_RETURN : LATENCY;
  localparam int SIDE_REST_W = $bits(side_t) - 1;

  if (AT_TURN + 3 != LATENCY) begin : g_bad_latency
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

  // Sideband pipeline, tapped where the stages read it
  localparam int SIDE_TOP = FRESH_TOP - 1;
  side_t [SIDE_TOP:1] side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= '0;
    end else begin
      side_q <= {side_q[SIDE_TOP-1:1], side_i};
    end
  end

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

  // Input registers, with the lane formats resolved
  sym_t [LANES-1:0] symbols_q;
  phase_t [N-1:0] ramp_x_q;
  phase_t [N-1:0] ramp_y_q;
  logic [N-1:0] erase_q;
  logic [GROUPS-1:0] valid_q;
  format_e [N-1:0] lane_format_q;

  always_ff @(posedge clk_i) begin
    symbols_q <= {y_i, x_i};
    ramp_x_q  <= ramp_x_i;
    ramp_y_q  <= ramp_y_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_q <= '0;
      valid_q <= '0;
      lane_format_q <= {N{FMT_PM_QPSK}};
    end else begin
      erase_q <= erase_i;
      valid_q <= {GROUPS{side_i.valid}};
      for (int lane = 0; lane < N; lane++) begin
        lane_format_q[lane] <= format_e'((format_bound.valid && lane >= int'(format_bound.lane)) ?
            format_new : format_old);
      end
    end
  end

  // Lane flags
  format_e [LANES-1:0] lane_format;
  logic [LANES-1:0] keep;
  logic [N-1:0] partition;
  logic [N-1:0] joint;
  logic [N-1:0] joint_grid;
  logic [N-1:0] pair_switched;

  for (genvar lane = 0; lane < N; lane++) begin : g_input
    assign lane_format[lane] = lane_format_q[lane];
    assign lane_format[N+lane] = lane_format_q[lane];
    assign keep[lane] = valid_q[lane/GROUP] && !erase_q[lane];
    assign keep[N+lane] = keep[lane];
    assign partition[lane] = keep[lane] &&
        (lane_format_q[lane] == FMT_PM_16QAM || lane_format_q[lane] == FMT_SP_128QAM);
    assign joint[lane] = keep[lane] &&
        (lane_format_q[lane] == FMT_SP_128QAM || lane_format_q[lane] == FMT_PS_QPSK);
    assign joint_grid[lane] = lane_format_q[lane] == FMT_SP_128QAM;
    assign pair_switched[lane] = lane_format_q[lane] == FMT_PS_QPSK;
  end

  // Window of the beat whose length the coarse window takes now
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
      .commit_i(side_q[AT_CONFIG].commit_x),
      .old_o   (cfg_old),
      .new_o   (cfg_new),
      .bound_o (cfg_bound)
  );

  // Coarse stage
  logic signed [LANES-1:0][COARSE_W-1:0] coarse_q;
  logic signed [LANES-1:0][COARSE_W-1:0] coarse_copy;
  logic [LANES-1:0] coarse_valid_q;
  rotate_value_t [LANES-1:0] coarse_value_q;

  tdr_cpe_coarse #(
      .N(N),
      .WINDOW_W(WINDOW_W)
  ) u_coarse (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .data_i  (symbols_q),
      .format_i(lane_format),
      .keep_i  (keep),
      .gate_i  (fresh_q[AT_GATE]),
      .fresh_i (fresh_q[AT_ANGLE]),
      .window_i(cfg_new.window),
      .coarse_o(coarse_q),
      .coarse_copy_o(coarse_copy),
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
                erase: erase_q[lane],
                ramp_y: ramp_y_q[lane],
                ramp_x: ramp_x_q[lane],
                y: symbols_q[N+lane],
                x: symbols_q[lane]
            }
        };
  end

  tdr_cpe_delay #(
      .WIDTH ($bits(early_in)),
      .DELAY (AT_COARSE - AT_ENTRY),
      .GROUPS(GROUPS)
  ) u_early_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(early_in),
      .data_o(early_late)
  );

  // Coarse derotation for the fine stage, registered on the way in
  sym_t [LANES-1:0] early_symbols;
  sym_t [LANES-1:0] derotated;
  logic [DEROTATE_LATENCY-1:0][N-1:0] partition_q;

  for (genvar lane = 0; lane < N; lane++) begin : g_early
    assign early_symbols[lane]   = early_late[lane].data.x;
    assign early_symbols[N+lane] = early_late[lane].data.y;
  end

  tdr_rotate_core #(
      .LANES         (LANES),
      .INPUT_REGISTER(1'b1)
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
    for (int stage = 1; stage < DEROTATE_LATENCY; stage++) begin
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
      .commit_i(side_q[AT_FINE_CONFIG].commit_x),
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
      .WIDTH ($bits(coarse_in)),
      .DELAY (AT_FINE_ANGLE - AT_COARSE),
      .GROUPS(GROUPS)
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
      .use_i         (partition_q[DEROTATE_LATENCY-1]),
      .gate_i        (fresh_q[AT_FINE_GATE-2]),
      .window_i      (fine_cfg_new.window_fine),
      .early_coarse_i(coarse_copy),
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
  phase_t [LANES-1:0] phase_copy;
  logic [LANES-1:0] slip_q;

  tdr_gen_track #(
      .cfg_t(cpe_cfg_t)
  ) u_step_track (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .pend_i  (cfg_pend_i),
      .force_i (cfg_force_i),
      .commit_i(side_q[AT_UNWRAP].commit_x),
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
      .valid_step_i    (side_q[AT_STEP].valid),
      .threshold_i     (step_cfg_new.slip_threshold),
      .phase_o         (phase_q),
      .phase_copy_o    (phase_copy),
      .slip_o          (slip_q)
  );

  // Look-ahead delay of the fine stage
  lane_data_t [N-1:0] data_mid;
  lane_data_t [N-1:0] data_late;

  for (genvar lane = 0; lane < N; lane++) begin : g_data_mid
    assign data_mid[lane] = early_late[lane].data;
  end

  tdr_cpe_delay #(
      .WIDTH ($bits(data_mid)),
      .DELAY (AT_PHASE - AT_COARSE),
      .GROUPS(GROUPS)
  ) u_data_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(data_mid),
      .data_o(data_late)
  );

  // Final derotation, with the table registered so that the fold and the
  // table each sit between two registers
  localparam int ROTATE_STAGES = ROTATE_LATENCY + ROTATE_TABLE_STAGES;
  sym_t [LANES-1:0] late_symbols;
  sym_t [LANES-1:0] rotated;
  logic [ROTATE_STAGES-1:0][N-1:0] erase_pipe_q;
  logic [ROTATE_STAGES-1:0][N-1:0] joint_pipe_q;
  logic [ROTATE_STAGES-1:0][N-1:0] grid_pipe_q;
  logic [ROTATE_STAGES-1:0][N-1:0] format_pipe_q;

  phase_t [N-1:0] ramp_x_late;
  phase_t [N-1:0] ramp_y_late;
  logic [N-1:0] pair_switched_late;

  for (genvar lane = 0; lane < N; lane++) begin : g_late
    assign late_symbols[lane]       = data_late[lane].x;
    assign late_symbols[N+lane]     = data_late[lane].y;
    assign ramp_x_late[lane]        = data_late[lane].ramp_x;
    assign ramp_y_late[lane]        = data_late[lane].ramp_y;
    assign pair_switched_late[lane] = data_late[lane].pair_switched;
  end

  tdr_rotate #(
      .LANES          (LANES),
      .TABLE_REGISTERS(1'b1)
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
    for (int stage = 1; stage < ROTATE_STAGES; stage++) begin
      erase_pipe_q[stage]  <= erase_pipe_q[stage-1];
      joint_pipe_q[stage]  <= joint_pipe_q[stage-1];
      grid_pipe_q[stage]   <= grid_pipe_q[stage-1];
      format_pipe_q[stage] <= format_pipe_q[stage-1];
    end
  end

  // Joint lock, which holds the symbols and turns y on the way out
  logic [N-1:0] erase_late;
  logic turn_change;
  logic pair_random;

  tdr_cpe_joint #(
      .N(N)
  ) u_joint (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .data_i     (rotated),
      .use_i      (joint_pipe_q[ROTATE_STAGES-1]),
      .grid_i     (grid_pipe_q[ROTATE_STAGES-1]),
      .format_i   (format_pipe_q[ROTATE_STAGES-1]),
      .gate_i     (fresh_q[AT_ROTATED+PREFIX_LATENCY]),
      .fresh_i    (fresh_q[AT_TURN-1]),
      .pol_delay_i(link_i.pol_delay),
      .erase_i    (erase_pipe_q[ROTATE_STAGES-1]),
      .x_o        (x_o),
      .y_o        (y_o),
      .turn_o     (turn_o),
      .erase_o    (erase_late),
      .change_o   (turn_change),
      .random_o   (pair_random)
  );

  // Unwrap slips, lined up with the clock before their beat leaves
  logic [1:0] unwrap_slip;

  tdr_cpe_status #(
      .N          (N),
      .SLIP_STAGES(LATENCY - 2 - (AT_PHASE + 1))
  ) u_status (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .slip_i(slip_q),
      .slip_o(unwrap_slip)
  );

  // Phase return
  tdr_cpe_return #(
      .N    (N),
      .EXTRA(RETURN_EXTRA)
  ) u_return (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ramp_x_i       (ramp_x_late),
      .ramp_y_i       (ramp_y_late),
      .phase_i        (phase_copy),
      .pair_switched_i(pair_switched_late),
      .pol_delay_i    (link_i.pol_delay),
      .phase_x_o      (phase_x_o),
      .phase_y_o      (phase_y_o)
  );

  // Frequency return from the total phase of lane 0 of x. The tracker reads
  // its own copy of the lock register below, because locked_q also drives the
  // ports. The attribute stops synthesis from joining the two equal registers.
  logic locked_q;
  (* keep *)logic track_locked_q;

  tdr_cpe_track #(
      .N(N)
  ) u_track (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .phase_i      (phase_copy[0]),
      .ramp_first_i (ramp_x_late[0]),
      .ramp_second_i(ramp_x_late[1]),
      .valid_i      (side_q[AT_PHASE].valid && fresh_q[AT_PHASE]),
      .locked_i     (track_locked_q),
      .freq_o       (freq_o)
  );

  assign freq_valid_o = locked_q;

  // Outputs. A clear in the clock before still drops the beat that leaves,
  // so its register copies and the flags of the joint lock and the status are
  // taken into registers here first, and the valid bits, the erase mask and
  // the status are formed from them and the clear as they leave.
  logic [N-1:0] erase_exit_q;
  logic [1:0] unwrap_slip_q;
  logic turn_change_q;
  logic pair_random_q;
  logic [1:0] clear_late_q;
  logic delayed_q;
  logic leave_valid;
  side_t side_o_q;
  logic [N-1:0] erase_o_q;
  logic phase_valid_q;
  logic slip_x_q;
  logic slip_y_q;
  logic carrier_slip_q;
  logic random_q;
  side_t side_leave;

  assign leave_valid = side_q[LATENCY-1].valid && fresh_q[LATENCY-1] && !clear_i;

  always_comb begin
    side_leave = side_q[LATENCY-1];
    side_leave.valid = leave_valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_exit_q <= '0;
      unwrap_slip_q <= '0;
      turn_change_q <= 1'b0;
      pair_random_q <= 1'b0;
      clear_late_q <= '0;
      delayed_q <= 1'b0;
      side_o_q <= '0;
      erase_o_q <= '0;
      phase_valid_q <= 1'b0;
      slip_x_q <= 1'b0;
      slip_y_q <= 1'b0;
      carrier_slip_q <= 1'b0;
      random_q <= 1'b0;
    end else begin
      erase_exit_q <= erase_late;
      unwrap_slip_q <= unwrap_slip;
      turn_change_q <= turn_change;
      pair_random_q <= pair_random;
      clear_late_q <= {clear_late_q[0], clear_i};
      delayed_q <= link_i.pol_delay != '0;
      side_o_q <= side_leave;
      erase_o_q <= (fresh_q[LATENCY-1] && !clear_i) ? erase_exit_q : '0;
      phase_valid_q <= side_q[AT_RETURN-1].valid && fresh_q[AT_RETURN-1] && !clear_i;
      slip_x_q <= leave_valid && unwrap_slip_q[0];
      slip_y_q <= leave_valid && (unwrap_slip_q[1] || turn_change_q);
      carrier_slip_q <= leave_valid && (|unwrap_slip_q);
      // The joint lock clears its flag a clock after a clear, and the cleared
      // flag reaches this register two clocks later. A clear in those three
      // clocks, or a D of 0, holds the output low.
      random_q <= pair_random_q && !clear_i && !(|clear_late_q) && delayed_q;
    end
  end

  assign side_o = side_o_q;
  assign erase_o = erase_o_q;
  assign phase_valid_o = phase_valid_q;

  // Lock: valid beats in a row without an unwrap slip. A change of the joint
  // lock counts as a slip of y but leaves the lock alone: on a wrong
  // polarization assignment the pairs are 2D apart and the joint lock changes
  // every few symbols, and the lock must still rise so that the search can
  // time out and flip the assignment.
  localparam int LOCK_BEATS = 256;
  localparam int LOCK_W = $clog2(LOCK_BEATS + 1);
  logic [LOCK_W-1:0] lock_count_q;
  logic [LOCK_W-1:0] lock_count_d;

  always_comb begin
    lock_count_d = lock_count_q;
    if (clear_i) begin
      lock_count_d = '0;
    end else if (side_o_q.valid) begin
      if (carrier_slip_q) begin
        lock_count_d = '0;
      end else if (lock_count_q != LOCK_W'(LOCK_BEATS)) begin
        lock_count_d = lock_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_count_q <= '0;
      locked_q <= 1'b0;
      track_locked_q <= 1'b0;
    end else begin
      lock_count_q <= lock_count_d;
      locked_q <= lock_count_d == LOCK_W'(LOCK_BEATS);
      track_locked_q <= lock_count_d == LOCK_W'(LOCK_BEATS);
    end
  end

  assign stat_o = '{
          locked: locked_q,
          slip_x: slip_x_q,
          slip_y: slip_y_q,
          pair_random: random_q
      };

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
    link_i.flip_timeout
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
  `TDR_ASSERT_NEVER(a_track_locked_copy, track_locked_q != locked_q, clk_i, rst_ni)

endmodule
