// Fine stage of cpe: second stage of the QPSK partitioning
//
// The fourth power of every coarse-derotated symbol is taken without a ring
// selection, and a middle-ring symbol is turned by exp(+/-j*4*atan(1/2)),
// with the sign from the imaginary part of its fourth power, onto the points
// of the other rings. Each turned power is rotated back by four times the
// coarse angle that its derotation applied, so that the window sums every
// term in the frame of the input. The quarter angle of a lane's window sum then replaces its coarse
// estimate wherever the sum is not zero.
module tdr_cpe_fine
  import tdr_pkg::*;
  import tdr_rotate_pkg::*;
#(
    parameter int N = 8,
    parameter int WINDOW_W = 9
) (
    input  logic                                    clk_i,
    // Assertions sample the reset in their disable condition, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                    clear_i,
    input  sym_t        [     2*N-1:0]              data_i,
    input  logic        [       N-1:0]              use_i,
    input  logic                                    gate_i,
    input  logic        [WINDOW_W-1:0]              window_i,
    input  logic signed [     2*N-1:0][PHASE_W-3:0] early_coarse_i,
    input  logic signed [     2*N-1:0][PHASE_W-3:0] coarse_i,
    input  logic        [     2*N-1:0]              coarse_valid_i,
    output phase_t      [     2*N-1:0]              estimate_o,
    output logic        [     2*N-1:0]              valid_o
);

  `include "tdr_assert.svh"

  localparam int LANES = 2 * N;
  localparam int COARSE_W = PHASE_W - 2;
  localparam int SUM_W = 21;
  localparam int COMPONENTS = 4;

  // A beat's angle reaches the angle register here 27 clocks after the
  // length register: the window reads the beat's edges four clocks after it
  // and has their angle 22 clocks after that read
  localparam int ON_DELAY = 27;

  // exp(j*4*atan(1/2)) = (-7 + 24j)/25 in units of 1/1024
  localparam int TURN_SHIFT = 10;
  localparam int TURN_COS = -287;
  localparam int TURN_SIN = 983;
  localparam int TURN_W = SYM_W + 11;

  // The coarse estimates come straight from the coarse stage, a rotator's
  // latency and its input register ahead of data_i, and the turned power is
  // ready 9 clocks after data_i. The table step of the back rotation waits
  // for the difference, less the input register, the table's index register
  // and the register of the values read.
  localparam int TURN_LATENCY = 9;
  localparam int STEP_STAGES = ROTATE_LATENCY + 1 + TURN_LATENCY - 3;

  // Copies of the stage-on flag, one per group of lanes
  localparam int GROUP = 8;
  localparam int GROUPS = (LANES + GROUP - 1) / GROUP;

  typedef struct packed {
    logic signed [TURN_W-1:0] cos_re;
    logic signed [TURN_W-1:0] cos_im;
    logic signed [TURN_W-1:0] sin_re;
    logic signed [TURN_W-1:0] sin_im;
    sym_t power4;
    logic middle;
    logic negative;
  } product_t;

  function automatic logic signed [SYM_W-1:0] saturate(logic signed [TURN_W-1:0] value);
    if (value > TURN_W'((1 << (SYM_W - 1)) - 1)) begin
      return SYM_W'((1 << (SYM_W - 1)) - 1);
    end else if (value < -TURN_W'(1 << (SYM_W - 1))) begin
      return SYM_W'(-(1 << (SYM_W - 1)));
    end
    return value[SYM_W-1:0];
  endfunction

  function automatic logic signed [SYM_W-1:0] round_turn(logic signed [TURN_W-1:0] value);
    return saturate((value + TURN_W'(1 << (TURN_SHIFT - 1))) >>> TURN_SHIFT);
  endfunction

  // Input registers
  sym_t [LANES-1:0] data_q;
  logic [LANES-1:0] use_q;
  logic gate_q;
  logic [WINDOW_W-1:0] window_q;
  logic signed [LANES-1:0][COARSE_W-1:0] early_coarse_q;
  logic signed [LANES-1:0][COARSE_W-1:0] coarse_q;
  logic [LANES-1:0] coarse_valid_q;

  always_ff @(posedge clk_i) begin
    data_q <= data_i;
    use_q <= {use_i, use_i};
    early_coarse_q <= early_coarse_i;
    coarse_q <= coarse_i;
    coarse_valid_q <= coarse_valid_i;
  end

  // The gate is cleared with the window's own, or a beat that was in flight
  // at a clear would still pass into the sums a clock later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q <= 1'b0;
    end else if (clear_i) begin
      gate_q <= 1'b0;
    end else begin
      gate_q <= gate_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
    end else begin
      window_q <= window_i;
    end
  end

  // Fourth power and middle-ring flag. PM-QPSK selects every symbol, so only
  // the lane mask zeroes a power.
  format_e [LANES-1:0] every_format;
  sym_t [LANES-1:0] power4;
  logic [LANES-1:0] middle;

  assign every_format = {LANES{FMT_PM_QPSK}};

  tdr_cpe_fourth #(
      .LANES          (LANES),
      .INPUT_REGISTER (1'b1),
      .OUTPUT_REGISTER(1'b1)
  ) u_fourth (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .data_i  (data_q),
      .format_i(every_format),
      .keep_i  (use_q),
      .power4_o(power4),
      .middle_o(middle)
  );

  // Middle-ring turn: constant products, then their sums
  sym_t [LANES-1:0] power4_q;
  logic [LANES-1:0] middle_q;
  product_t [LANES-1:0] product_q;
  sym_t [LANES-1:0] turned_q;

  always_ff @(posedge clk_i) begin
    power4_q <= power4;
    middle_q <= middle;
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      product_q[lane].cos_re   <= TURN_W'(TURN_COS) * TURN_W'(power4_q[lane].re);
      product_q[lane].cos_im   <= TURN_W'(TURN_COS) * TURN_W'(power4_q[lane].im);
      product_q[lane].sin_re   <= TURN_W'(TURN_SIN) * TURN_W'(power4_q[lane].re);
      product_q[lane].sin_im   <= TURN_W'(TURN_SIN) * TURN_W'(power4_q[lane].im);
      product_q[lane].power4   <= power4_q[lane];
      product_q[lane].middle   <= middle_q[lane];
      product_q[lane].negative <= power4_q[lane].im[SYM_W-1];
    end
  end

  // s = +1 turns by (C + jS), s = -1 by (C - jS)
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [TURN_W-1:0] sum_re;
      logic signed [TURN_W-1:0] sum_im;
      if (product_q[lane].negative) begin
        sum_re = product_q[lane].cos_re + product_q[lane].sin_im;
        sum_im = product_q[lane].cos_im - product_q[lane].sin_re;
      end else begin
        sum_re = product_q[lane].cos_re - product_q[lane].sin_im;
        sum_im = product_q[lane].cos_im + product_q[lane].sin_re;
      end
      if (product_q[lane].middle) begin
        turned_q[lane].re <= round_turn(sum_re);
        turned_q[lane].im <= round_turn(sum_im);
      end else begin
        turned_q[lane] <= product_q[lane].power4;
      end
    end
  end

  // Table step of the back rotation. The coarse derotation turned by e with
  // its low six bits cleared, because the table reads only the top ten bits
  // of a phase. We turn back by four times that same angle, a whole number of
  // table steps, so that no second truncation biases the sum.
  localparam int APPLIED_W = ROTATE_STEP_W - 2;
  logic [STEP_STAGES-1:0][LANES-1:0][ROTATE_STEP_W-1:0] step_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      step_q[0][lane] <= {APPLIED_W'(-early_coarse_q[lane][COARSE_W-1-:APPLIED_W]), 2'b00};
    end
    for (int stage = 1; stage < STEP_STAGES; stage++) begin
      step_q[stage] <= step_q[stage-1];
    end
  end

  // Fold of the step into the tables, which register the addresses, so the
  // fold ends on a flop right behind their border. The values read are
  // registered in the clock before the turned power reaches the rotator.
  rotate_index_t [LANES-1:0] fold;
  rotate_sign_t  [LANES-1:0] sign_q;
  rotate_value_t [LANES-1:0] back_d;
  rotate_value_t [LANES-1:0] back_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      sign_q[lane] <= '{
          cos_negate: fold[lane].cos_negate,
          sin_negate: fold[lane].sin_negate,
          cos_clip: fold[lane].cos_clip,
          sin_clip: fold[lane].sin_clip
      };
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_back
    assign fold[lane] = rotate_fold(step_q[STEP_STAGES-1][lane]);

    tdr_rotate_table #(
        .INPUT_REGISTER(1'b1)
    ) u_cos (
        .clk_i  (clk_i),
        .index_i(fold[lane].cos_index),
        .value_o(back_d[lane].cos_value)
    );

    tdr_rotate_table #(
        .INPUT_REGISTER(1'b1)
    ) u_sin (
        .clk_i  (clk_i),
        .index_i(fold[lane].sin_index),
        .value_o(back_d[lane].sin_value)
    );

    assign back_d[lane].cos_negate = sign_q[lane].cos_negate;
    assign back_d[lane].sin_negate = sign_q[lane].sin_negate;
    assign back_d[lane].cos_clip   = sign_q[lane].cos_clip;
    assign back_d[lane].sin_clip   = sign_q[lane].sin_clip;
  end

  always_ff @(posedge clk_i) begin
    back_q <= back_d;
  end

  // Back into the input's frame. The rotator registers both on the way in,
  // because the table values would otherwise pass two borders to its signs.
  sym_t [LANES-1:0] framed;

  tdr_rotate_core #(
      .LANES         (LANES),
      .INPUT_REGISTER(1'b1)
  ) u_back_rotate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (turned_q),
      .value_i(back_q),
      .data_o (framed)
  );

  // Window sums of the framed powers and their angles. The window registers
  // the rotator's output on the way in.
  logic signed [COMPONENTS-1:0][N-1:0][SYM_W-1:0] window_in;
  phase_t [LANES-1:0] angle;
  logic [LANES-1:0] nonzero;

  for (genvar lane = 0; lane < N; lane++) begin : g_window_in
    assign window_in[0][lane] = framed[lane].re;
    assign window_in[1][lane] = framed[lane].im;
    assign window_in[2][lane] = framed[N+lane].re;
    assign window_in[3][lane] = framed[N+lane].im;
  end

  tdr_cpe_window #(
      .N       (N),
      .WINDOW_W(WINDOW_W),
      .INPUT_W (SYM_W),
      .SUM_W   (SUM_W)
  ) u_window (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .data_i   (window_in),
      .gate_i   (gate_q),
      .window_i (window_q),
      .angle_o  (angle),
      .nonzero_o(nonzero)
  );

  // A window of 0 turns the stage off
  logic [ON_DELAY-2:0] on_q;
  logic [  GROUPS-1:0] on_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_q <= '0;
      on_group_q <= '0;
    end else begin
      on_q <= {on_q[ON_DELAY-3:0], window_q != '0};
      on_group_q <= {GROUPS{on_q[ON_DELAY-2]}};
    end
  end

  // Angle register, so the selection starts from a flop of this module
  phase_t [LANES-1:0] angle_q;
  logic   [LANES-1:0] nonzero_q;

  always_ff @(posedge clk_i) begin
    angle_q   <= angle;
    nonzero_q <= nonzero;
  end

  // Combined estimate: half a turn removes the pi of the QPSK fourth power,
  // and the coarse estimate stands in where the fine sum is zero or off
  phase_t [LANES-1:0] estimate_q;
  logic   [LANES-1:0] valid_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic fine_valid;
      logic signed [COARSE_W-1:0] fine;
      logic signed [COARSE_W-1:0] selected;
      fine_valid = on_group_q[lane/GROUP] && nonzero_q[lane];
      fine = {~angle_q[lane][PHASE_W-1], angle_q[lane][PHASE_W-2:2]};
      selected = fine_valid ? fine : coarse_q[lane];
      estimate_q[lane] <= phase_t'(selected);
      valid_q[lane] <= coarse_valid_q[lane] || fine_valid;
    end
  end

  assign estimate_o = estimate_q;
  assign valid_o = valid_q;

  // A masked lane, whose fourth power is zero, enters the window as zero.
  // The coarse estimates are unknown until the first beats have passed the
  // coarse stage, so the rotation is checked only with a known table read.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    `TDR_ASSERT(a_zero_stays, product_q[lane].power4 == '0 |=> turned_q[lane] == '0, clk_i, rst_ni)
    `TDR_ASSERT(a_zero_rotates,
                turned_q[lane] == '0 && !$isunknown(
                    back_q[lane]
                ) |-> ##(ROTATE_LATENCY+1) framed[lane] == '0,
                clk_i, rst_ni)
  end

endmodule
