// Feed-forward frequency offset estimator and per-lane phase ramps
//
// We average s^4 * conj(s_prev^4) over a block of beats, take its angle with a
// CORDIC and divide by four. Once locked, the estimate moves a quarter of
// the way towards the alias nearest to it, which keeps the block noise out of
// the ramp. Each beat is derotated by a ramp that advances by exactly the
// estimate per symbol, or by cpe's measured frequency once both units are
// locked, and the estimate also feeds a slow LO integrator.
module tdr_foe
  import tdr_pkg::*;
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
    input format_e format_pend_i,
    input foe_cfg_t cfg_pend_i,
    input logic cfg_force_i,
    input link_cfg_t link_i,
    input logic signed [FREQ_W-1:0] cpe_freq_i,
    input logic cpe_freq_valid_i,
    output sym_t [SYM_PER_CLK-1:0] x_o,
    output sym_t [SYM_PER_CLK-1:0] y_o,
    output logic [SYM_PER_CLK-1:0] erase_o,
    output side_t side_o,
    output phase_t [SYM_PER_CLK-1:0] ramp_x_o,
    output phase_t [SYM_PER_CLK-1:0] ramp_y_o,
    output logic signed [LO_W-1:0] lo_offset_o,
    output foe_stat_t stat_o
);

  `include "tdr_assert.svh"

  localparam int N = SYM_PER_CLK;
  localparam int LANES = 2 * N;
  localparam int LANE_LOG2 = $clog2(N);
  localparam int LATENCY = foe_latency(N);
  localparam int FOURTH_LATENCY = 4;
  localparam int PAIR_W = 16;
  localparam int PRODUCT_W = 2 * SYM_W;
  localparam int PAIR_SUM_W = PRODUCT_W + 1;
  localparam int PAIR_SHIFT = 8;
  localparam int BEAT_SUM_W = PAIR_W + $clog2(LANES);
  localparam int TREE_LATENCY = ($clog2(LANES) + 1) / 2;
  localparam int MAX_BLOCK_LOG2 = 15;
  localparam int ACC_W = BEAT_SUM_W + MAX_BLOCK_LOG2;
  localparam int ANGLE_LATENCY = 16;
  localparam int TO_PAIR = 1 + FOURTH_LATENCY;
  localparam int TO_SUM = TO_PAIR + 2 + TREE_LATENCY;
  localparam logic signed [FREQ_W-1:0] FREQ_LIMIT = 10240;
  localparam logic signed [FREQ_W-1:0] LOCK_STEP = 256;
  localparam int TRACK_SHIFT = 4;
  localparam phase_t TRACK_ROUND = phase_t'(1 << (TRACK_SHIFT - 1));
  localparam int LOCK_BLOCKS = 4;
  localparam int LOCK_W = $clog2(LOCK_BLOCKS + 1);
  localparam int BLOCK_COUNT_W = MAX_BLOCK_LOG2;
  localparam int SIDE_REST_W = $bits(side_t) - 1;

  typedef struct packed {
    logic signed [PAIR_W-1:0] re;
    logic signed [PAIR_W-1:0] im;
  } pair_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] re_re;
    logic signed [PRODUCT_W-1:0] im_im;
    logic signed [PRODUCT_W-1:0] im_re;
    logic signed [PRODUCT_W-1:0] re_im;
  } cross_t;

  // Block-end token: travels with its beat down to the accumulator
  typedef struct packed {
    logic live;
    logic last;
    logic held;
    logic [3:0] block_log2;
    logic lo_enable;
    logic [3:0] lo_shift;
  } token_t;

  function automatic logic signed [PAIR_W-1:0] round_pair(logic signed [PAIR_SUM_W-1:0] value);
    logic signed [PAIR_SUM_W-1:0] shifted;
    shifted = (value + PAIR_SUM_W'(1 << (PAIR_SHIFT - 1))) >>> PAIR_SHIFT;
    if (shifted > PAIR_SUM_W'((1 << (PAIR_W - 1)) - 1)) begin
      return PAIR_W'((1 << (PAIR_W - 1)) - 1);
    end else if (shifted < -PAIR_SUM_W'(1 << (PAIR_W - 1))) begin
      return PAIR_W'(-(1 << (PAIR_W - 1)));
    end
    return shifted[PAIR_W-1:0];
  endfunction

  // Generation of format and configuration
  // The tracker resets to a zero literal, which an enum type does not take
  typedef logic [$bits(format_e)-1:0] format_bits_t;
  format_bits_t format_old;
  format_bits_t format_new;
  foe_cfg_t cfg_old;
  foe_cfg_t cfg_new;
  mark_t format_bound;
  mark_t cfg_bound;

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

  tdr_gen_track #(
      .cfg_t(foe_cfg_t)
  ) u_cfg_track (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .pend_i  (cfg_pend_i),
      .force_i (cfg_force_i),
      .commit_i(side_i.commit_x),
      .old_o   (cfg_old),
      .new_o   (cfg_new),
      .bound_o (cfg_bound)
  );

  // Lane format, the same for both polarizations
  format_e [LANES-1:0] lane_format;
  sym_t [LANES-1:0] symbols;
  logic [LANES-1:0] keep;
  logic live;

  assign live = side_i.valid && !clear_i;

  for (genvar lane = 0; lane < N; lane++) begin : g_lane_format
    logic use_new;
    assign use_new = format_bound.valid && lane >= int'(format_bound.lane);
    assign lane_format[lane] = format_e'(use_new ? format_new : format_old);
    assign lane_format[N+lane] = lane_format[lane];
    assign symbols[lane] = x_i[lane];
    assign symbols[N+lane] = y_i[lane];
    assign keep[lane] = !erase_i[lane];
    assign keep[N+lane] = !erase_i[lane];
  end

  // Block boundaries, counted in live beats at the input
  logic [BLOCK_COUNT_W-1:0] block_count_q;
  logic [3:0] block_log2_q;
  logic [3:0] block_log2;
  logic block_last;
  token_t token_in;

  assign block_log2 = (block_count_q == '0) ? cfg_new.block_log2 : block_log2_q;
  assign block_last = block_count_q == BLOCK_COUNT_W'((32'd1 << block_log2) - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_count_q <= '0;
      block_log2_q  <= '0;
    end else if (clear_i) begin
      block_count_q <= '0;
      block_log2_q  <= '0;
    end else if (side_i.valid) begin
      block_log2_q  <= block_log2;
      block_count_q <= block_last ? '0 : block_count_q + 1'b1;
    end
  end

  assign token_in = '{
          live: live,
          last: block_last,
          held: (side_i.acq == ACQ_RESET) || (side_i.acq == ACQ_TIMING),
          block_log2: block_log2,
          lo_enable: cfg_new.lo_enable,
          lo_shift: cfg_new.lo_shift
      };

  // Token pipeline, cleared so that beats in flight at a clear drop out
  token_t [TO_SUM-1:0] token_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
    end else if (clear_i) begin
      token_q <= '0;
    end else begin
      token_q[0] <= token_in;
      for (int stage = 1; stage < TO_SUM; stage++) begin
        token_q[stage] <= token_q[stage-1];
      end
    end
  end

  // Fourth powers, from the input register that the rotator also uses
  format_e [LANES-1:0] lane_format_q;
  logic [LANES-1:0] keep_q;
  sym_t [LANES-1:0] symbols_q;
  sym_t [LANES-1:0] power4;
  logic [LANES-1:0] unused_middle;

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
      .power4_o(power4),
      .middle_o(unused_middle)
  );

  // Pairs with the previous symbol of the same polarization
  sym_t [LANES-1:0] current;
  sym_t [LANES-1:0] previous;
  sym_t [1:0] last_q;
  cross_t [LANES-1:0] cross_d;
  cross_t [LANES-1:0] cross_q;
  pair_t [LANES-1:0] pair_d;
  logic pair_live;

  assign pair_live = token_q[TO_PAIR-1].live;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_pair
    localparam int FIRST = (lane < N) ? 0 : N;
    assign current[lane] = power4[lane];
    if (lane == FIRST) begin : g_first
      assign previous[lane] = last_q[lane/N];
    end else begin : g_next
      assign previous[lane] = current[lane-1];
    end

    assign cross_d[lane].re_re = current[lane].re * previous[lane].re;
    assign cross_d[lane].im_im = current[lane].im * previous[lane].im;
    assign cross_d[lane].im_re = current[lane].im * previous[lane].re;
    assign cross_d[lane].re_im = current[lane].re * previous[lane].im;

    assign pair_d[lane].re = round_pair(
        PAIR_SUM_W'(cross_q[lane].re_re) + PAIR_SUM_W'(cross_q[lane].im_im)
    );
    assign pair_d[lane].im = round_pair(
        PAIR_SUM_W'(cross_q[lane].im_re) - PAIR_SUM_W'(cross_q[lane].re_im)
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (clear_i) begin
      last_q <= '0;
    end else if (pair_live) begin
      last_q[0] <= current[N-1];
      last_q[1] <= current[LANES-1];
    end
  end

  // Beats that are not live give zero products. The zero is applied to the
  // products rather than to the fourth powers, to keep the multiplexer off the
  // wide fanout of power4.
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      cross_q[lane] <= pair_live ? cross_d[lane] : '0;
    end
  end

  // Beat sum
  logic signed [LANES-1:0][PAIR_W-1:0] pair_re;
  logic signed [LANES-1:0][PAIR_W-1:0] pair_im;
  logic signed [BEAT_SUM_W-1:0] beat_re;
  logic signed [BEAT_SUM_W-1:0] beat_im;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_split
    assign pair_re[lane] = pair_d[lane].re;
    assign pair_im[lane] = pair_d[lane].im;
  end

  tdr_foe_sum #(
      .LANES(LANES),
      .WIDTH(PAIR_W),
      .SUM_W(BEAT_SUM_W)
  ) u_sum_re (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(pair_re),
      .sum_o (beat_re)
  );

  tdr_foe_sum #(
      .LANES(LANES),
      .WIDTH(PAIR_W),
      .SUM_W(BEAT_SUM_W)
  ) u_sum_im (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(pair_im),
      .sum_o (beat_im)
  );

  // Block accumulator and average
  token_t sum_token;
  logic signed [ACC_W-1:0] acc_re_q;
  logic signed [ACC_W-1:0] acc_im_q;
  logic signed [ACC_W-1:0] total_re;
  logic signed [ACC_W-1:0] total_im;
  logic signed [BEAT_SUM_W-1:0] mean_re_q;
  logic signed [BEAT_SUM_W-1:0] mean_im_q;
  logic mean_valid_q;
  logic acc_held_q;
  logic mean_held_q;
  logic mean_lo_enable_q;
  logic [3:0] mean_lo_shift_q;

  assign sum_token = token_q[TO_SUM-1];
  assign total_re  = acc_re_q + ACC_W'(beat_re);
  assign total_im  = acc_im_q + ACC_W'(beat_im);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
      mean_re_q <= '0;
      mean_im_q <= '0;
      mean_valid_q <= 1'b0;
      acc_held_q <= 1'b0;
      mean_held_q <= 1'b0;
      mean_lo_enable_q <= 1'b0;
      mean_lo_shift_q <= '0;
    end else if (clear_i) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
      mean_re_q <= '0;
      mean_im_q <= '0;
      mean_valid_q <= 1'b0;
      acc_held_q <= 1'b0;
      mean_held_q <= 1'b0;
      mean_lo_enable_q <= 1'b0;
      mean_lo_shift_q <= '0;
    end else begin
      mean_valid_q <= 1'b0;
      if (sum_token.live) begin
        if (sum_token.last) begin
          acc_re_q <= '0;
          acc_im_q <= '0;
          acc_held_q <= 1'b0;
          mean_re_q <= BEAT_SUM_W'(total_re >>> sum_token.block_log2);
          mean_im_q <= BEAT_SUM_W'(total_im >>> sum_token.block_log2);
          mean_valid_q <= 1'b1;
          mean_held_q <= acc_held_q || sum_token.held;
          mean_lo_enable_q <= sum_token.lo_enable;
          mean_lo_shift_q <= sum_token.lo_shift;
        end else begin
          acc_re_q   <= total_re;
          acc_im_q   <= total_im;
          acc_held_q <= acc_held_q || sum_token.held;
        end
      end
    end
  end

  // Angle of the mean
  phase_t angle;
  logic [ANGLE_LATENCY-1:0] angle_valid_q;
  logic [ANGLE_LATENCY-1:0] angle_held_q;
  logic [ANGLE_LATENCY-1:0] angle_lo_enable_q;
  logic [ANGLE_LATENCY-1:0][3:0] angle_lo_shift_q;

  tdr_cpe_angle #(
      .WIDTH(BEAT_SUM_W)
  ) u_angle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (mean_re_q),
      .im_i   (mean_im_q),
      .angle_o(angle)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      angle_valid_q <= '0;
      angle_held_q <= '0;
      angle_lo_enable_q <= '0;
      angle_lo_shift_q <= '0;
    end else if (clear_i) begin
      angle_valid_q <= '0;
      angle_held_q <= '0;
      angle_lo_enable_q <= '0;
      angle_lo_shift_q <= '0;
    end else begin
      angle_valid_q <= {
        angle_valid_q[ANGLE_LATENCY-2:0], mean_valid_q && (mean_re_q != '0 || mean_im_q != '0)
      };
      angle_held_q <= {angle_held_q[ANGLE_LATENCY-2:0], mean_valid_q && mean_held_q};
      angle_lo_enable_q <= {angle_lo_enable_q[ANGLE_LATENCY-2:0], mean_lo_enable_q};
      angle_lo_shift_q <= {angle_lo_shift_q[ANGLE_LATENCY-2:0], mean_lo_shift_q};
    end
  end

  // Estimate update. Unlocked, the estimate is the plain quarter angle. Locked,
  // it steps towards the alias nearest to it, so it follows an offset past
  // Rs/8. The rounding offset is added to the angle outside the loop, and the
  // clamp bounds are formed beside the distance, so the loop through the
  // estimate holds two adds when blocks are one beat long.
  logic signed [FREQ_W-1:0] estimate_q;
  logic signed [FREQ_W-1:0] estimate_next;
  logic signed [FREQ_W-1:0] tracked;
  logic signed [FREQ_W-1:0] plain;
  phase_t rounded_angle;
  logic signed [FREQ_W-1:0] distance;
  logic signed [FREQ_W-1:0] quarter;
  logic signed [FREQ_W-1:0] room_up;
  logic signed [FREQ_W-1:0] room_down;
  logic [LOCK_W-1:0] lock_count_q;
  logic locked;
  logic update;

  assign update = angle_valid_q[ANGLE_LATENCY-1];
  assign locked = lock_count_q == LOCK_W'(LOCK_BLOCKS);
  assign plain = $signed(angle) >>> 2;
  assign rounded_angle = angle + TRACK_ROUND;
  assign distance = $signed(rounded_angle - phase_t'(estimate_q <<< 2));
  assign quarter = distance >>> TRACK_SHIFT;
  assign room_up = FREQ_LIMIT - estimate_q;
  assign room_down = -FREQ_LIMIT - estimate_q;
  assign tracked = (quarter > room_up) ? FREQ_LIMIT :
      (quarter < room_down) ? -FREQ_LIMIT : estimate_q + quarter;
  assign estimate_next = locked ? tracked : plain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_q <= '0;
    end else if (clear_i) begin
      estimate_q <= '0;
    end else if (update) begin
      estimate_q <= estimate_next;
    end
  end

  // Lock count and LO word, one clock behind the estimate
  logic signed [FREQ_W-1:0] last_estimate_q;
  logic updated_q;
  logic updated_held_q;
  logic updated_lo_enable_q;
  logic [3:0] updated_lo_shift_q;
  logic signed [FREQ_W-1:0] step;
  logic small_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_estimate_q <= '0;
      updated_q <= 1'b0;
      updated_held_q <= 1'b0;
      updated_lo_enable_q <= 1'b0;
      updated_lo_shift_q <= '0;
    end else if (clear_i) begin
      last_estimate_q <= '0;
      updated_q <= 1'b0;
      updated_held_q <= 1'b0;
      updated_lo_enable_q <= 1'b0;
      updated_lo_shift_q <= '0;
    end else begin
      last_estimate_q <= estimate_q;
      updated_q <= update;
      updated_held_q <= angle_held_q[ANGLE_LATENCY-1];
      updated_lo_enable_q <= angle_lo_enable_q[ANGLE_LATENCY-1];
      updated_lo_shift_q <= angle_lo_shift_q[ANGLE_LATENCY-1];
    end
  end

  assign step = estimate_q - last_estimate_q;
  assign small_step = step <= LOCK_STEP && step >= -LOCK_STEP;

  // A block with beats from before acquisition restarts the lock count.
  // During a loss of signal the collapsed equalizer output can leave a
  // steady rounding tone, and a lock on it must not outlive the outage.
  // The held flag marks every block end, dropped or not, because the residue
  // around the end of an outage can average to zero and would otherwise leave
  // the old lock standing.
  logic [LOCK_W-1:0] lock_count_d;

  always_comb begin
    lock_count_d = lock_count_q;
    if (clear_i || updated_held_q) begin
      lock_count_d = '0;
    end else if (updated_q) begin
      if (!small_step) begin
        lock_count_d = '0;
      end else if (lock_count_q != LOCK_W'(LOCK_BLOCKS)) begin
        lock_count_d = lock_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_count_q <= '0;
    end else begin
      lock_count_q <= lock_count_d;
    end
  end

  // The slew limit acts per clock, so it comes from the active generation
  // rather than from the beat that ended the block
  tdr_foe_lo u_lo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .update_i   (updated_q),
      .enable_i   (updated_lo_enable_q),
      .shift_i    (updated_lo_shift_q),
      .estimate_i (estimate_q),
      .slew_i     (cfg_old.lo_slew),
      .lo_offset_o(lo_offset_o)
  );

  // Status registers. The port has its own copy of the estimate and of the
  // lock, loaded with the same values, so that it stays off their load inside
  // the unit. The estimate's copy equals it, so an attribute keeps it apart.
  (* keep *) logic signed [FREQ_W-1:0] stat_freq_q;
  logic stat_locked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_freq_q   <= '0;
      stat_locked_q <= 1'b0;
    end else begin
      if (clear_i) begin
        stat_freq_q <= '0;
      end else if (update) begin
        stat_freq_q <= estimate_next;
      end
      stat_locked_q <= lock_count_d == LOCK_W'(LOCK_BLOCKS);
    end
  end

  assign stat_o = '{locked: stat_locked_q, freq: stat_freq_q};

  // Ramp frequency, lane offsets and base. Once both units are locked the ramp
  // takes cpe's frequency, which is far quieter than a block estimate.
  logic signed [FREQ_W-1:0] ramp_frequency;
  phase_t frequency_q;
  phase_t [N-1:0] lane_offset_q;
  phase_t delay_offset_q;
  phase_t base_q;

  assign ramp_frequency = (cpe_freq_valid_i && locked) ? cpe_freq_i : estimate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frequency_q <= '0;
      lane_offset_q <= '0;
      delay_offset_q <= '0;
      base_q <= '0;
    end else if (clear_i) begin
      frequency_q <= '0;
      lane_offset_q <= '0;
      delay_offset_q <= '0;
      base_q <= '0;
    end else begin
      frequency_q <= phase_t'(ramp_frequency);
      for (int lane = 0; lane < N; lane++) begin
        lane_offset_q[lane] <= phase_t'(ramp_frequency * FREQ_W'(lane));
      end
      delay_offset_q <= phase_t'(ramp_frequency * $signed({1'b0, link_i.pol_delay}));
      if (side_i.valid) begin
        base_q <= base_q + (frequency_q << LANE_LOG2);
      end
    end
  end

  // Ramps and rotation
  phase_t [LANES-1:0] ramp_d;
  phase_t [LANES-1:0] ramp_q;
  sym_t   [LANES-1:0] rotated;
  phase_t [LANES-1:0] ramp_out;

  for (genvar lane = 0; lane < N; lane++) begin : g_ramp
    assign ramp_d[lane]   = base_q + lane_offset_q[lane];
    assign ramp_d[N+lane] = base_q + lane_offset_q[lane] + delay_offset_q;
  end

  always_ff @(posedge clk_i) begin
    ramp_q <= ramp_d;
  end

  tdr_rotate #(
      .LANES(LANES)
  ) u_rotate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (symbols_q),
      .phase_i(ramp_q),
      .data_o (rotated)
  );

  // Ramps wait for the rotator
  phase_t [ROTATE_LATENCY-1:0][LANES-1:0] ramp_pipe_q;

  always_ff @(posedge clk_i) begin
    ramp_pipe_q[0] <= ramp_q;
    for (int stage = 1; stage < ROTATE_LATENCY; stage++) begin
      ramp_pipe_q[stage] <= ramp_pipe_q[stage-1];
    end
  end

  assign ramp_out = ramp_pipe_q[ROTATE_LATENCY-1];

  // Sideband, with the beats in flight at a clear dropped. The last stage
  // applies the drop, so the outputs leave from flops.
  side_t side_early;
  logic [N-1:0] erase_early;
  logic [LATENCY-1:0] fresh_q;
  logic fresh_next;
  side_t side_q;
  logic [N-1:0] erase_q;

  tdr_delay #(
      .WIDTH($bits(side_t) + N),
      .DEPTH(LATENCY - 1)
  ) u_side_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({side_i, erase_i}),
      .data_o({side_early, erase_early})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (clear_i) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= {fresh_q[LATENCY-2:0], 1'b1};
    end
  end

  assign fresh_next = !clear_i && fresh_q[LATENCY-2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q  <= '0;
      erase_q <= '0;
    end else begin
      side_q <= side_early;
      side_q.valid <= side_early.valid && fresh_next;
      erase_q <= fresh_next ? erase_early : '0;
    end
  end

  assign side_o  = side_q;
  assign erase_o = erase_q;

  for (genvar lane = 0; lane < N; lane++) begin : g_out
    assign x_o[lane] = rotated[lane];
    assign y_o[lane] = rotated[N+lane];
    assign ramp_x_o[lane] = ramp_out[lane];
    assign ramp_y_o[lane] = ramp_out[N+lane];
  end

  // The configuration is read whole-beat, so the lane of its bound is unused
  logic unused_cfg;
  assign unused_cfg = ^{
          cfg_old.block_log2,
          cfg_old.lo_enable,
          cfg_old.lo_shift,
          cfg_new.lo_slew,
          cfg_bound,
          link_i.report_delay,
          link_i.flip_timeout
      };

  // Invariants
  `TDR_ASSERT(a_ramp_follows_estimate, $past(!clear_i && !(cpe_freq_valid_i && locked))
                                       |-> frequency_q == phase_t'($past(estimate_q)), clk_i,
              rst_ni)
  `TDR_ASSERT(a_estimate_range, estimate_q <= FREQ_LIMIT && estimate_q >= -FREQ_LIMIT, clk_i,
              rst_ni)
  `TDR_ASSERT(a_side_latency, side_o[SIDE_REST_W-1:0] == $past(side_i[SIDE_REST_W-1:0], LATENCY),
              clk_i, rst_ni)
  `TDR_ASSERT(a_valid_latency, side_o.valid |-> $past(side_i.valid, LATENCY), clk_i, rst_ni)
  for (genvar age = 1; age <= LATENCY; age++) begin : g_clear_drop
    `TDR_ASSERT(a_clear_drop, $past(clear_i, age) |-> !side_o.valid && erase_o == '0, clk_i, rst_ni)
  end
  `TDR_ASSERT(a_fresh_drop, !fresh_q[LATENCY-1] |-> !side_o.valid && erase_o == '0, clk_i, rst_ni)
  `TDR_ASSERT(a_known_output, side_o.valid |-> !$isunknown({x_o, y_o, ramp_x_o, ramp_y_o}), clk_i,
              rst_ni)
  `TDR_ASSERT(a_known_status, !$isunknown({stat_o, lo_offset_o}), clk_i, rst_ni)
  `TDR_ASSERT(a_held_unlock, updated_held_q |=> !locked, clk_i, rst_ni)
  `TDR_ASSERT(a_status_copy, stat_o.locked == locked && stat_o.freq == estimate_q, clk_i, rst_ni)

endmodule
