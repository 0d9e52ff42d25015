// Coarse stage of cpe: Viterbi-and-Viterbi over a window across lanes and beats
//
// Each symbol's fourth power goes into the shared window machinery, and the
// angle of each lane's window sum, turned by half a turn and divided by four,
// is its coarse estimate. The estimate is folded into the table addresses of
// its cosine and sine, which the tables register, and the values read are
// registered again, so the rotator's first stage only applies their signs.
// The fourth power and the window register their own inputs, and the window's
// outputs are registered here before any logic.
module tdr_cpe_coarse
  import tdr_pkg::*;
  import tdr_rotate_pkg::*;
#(
    parameter int N = 8,
    parameter int WINDOW_W = 9
) (
    input  logic                                      clk_i,
    // Assertions sample the reset in their disable condition, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                      clear_i,
    input  sym_t          [     2*N-1:0]              data_i,
    input  format_e       [     2*N-1:0]              format_i,
    input  logic          [     2*N-1:0]              keep_i,
    input  logic                                      gate_i,
    input  logic                                      fresh_i,
    input  logic          [WINDOW_W-1:0]              window_i,
    output logic signed   [     2*N-1:0][PHASE_W-3:0] coarse_o,
    output logic signed   [     2*N-1:0][PHASE_W-3:0] coarse_copy_o,
    output logic          [     2*N-1:0]              valid_o,
    output rotate_value_t [     2*N-1:0]              value_o
);

  `include "tdr_assert.svh"

  localparam int LANES = 2 * N;
  localparam int COARSE_W = PHASE_W - 2;
  localparam int SUM_W = 21;

  // Copies of the freshness, one per group of lanes
  localparam int GROUP = 8;
  localparam int GROUPS = (LANES + GROUP - 1) / GROUP;

  // The clear is registered here and again in the window and its histories,
  // which takes their reset of the sums past the beats that were in flight
  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_i;
    end
  end

  // Fourth powers, registered at both ends
  sym_t [LANES-1:0] power4;
  logic [LANES-1:0] unused_middle;

  tdr_cpe_fourth #(
      .LANES          (LANES),
      .INPUT_REGISTER (1'b1),
      .OUTPUT_REGISTER(1'b1)
  ) u_fourth (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .data_i  (data_i),
      .format_i(format_i),
      .keep_i  (keep_i),
      .power4_o(power4),
      .middle_o(unused_middle)
  );

  // Window sums of the fourth powers and their angles
  logic signed [3:0][N-1:0][SYM_W-1:0] window_in;
  phase_t [LANES-1:0] angle;
  logic [LANES-1:0] nonzero;

  for (genvar lane = 0; lane < N; lane++) begin : g_window_in
    assign window_in[0][lane] = power4[lane].re;
    assign window_in[1][lane] = power4[lane].im;
    assign window_in[2][lane] = power4[N+lane].re;
    assign window_in[3][lane] = power4[N+lane].im;
  end

  tdr_cpe_window #(
      .N       (N),
      .WINDOW_W(WINDOW_W),
      .INPUT_W (SYM_W),
      .SUM_W   (SUM_W)
  ) u_window (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_q),
      .data_i   (window_in),
      .gate_i   (gate_i),
      .window_i (window_i),
      .angle_o  (angle),
      .nonzero_o(nonzero)
  );

  // Angles and the freshness of their beat. fresh_i comes with the angle and
  // misses a clear in that clock, which the registered clear makes up for.
  phase_t [ LANES-1:0] angle_q;
  logic   [ LANES-1:0] nonzero_q;
  logic   [GROUPS-1:0] fresh_q;

  always_ff @(posedge clk_i) begin
    angle_q <= angle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonzero_q <= '0;
      fresh_q   <= '0;
    end else begin
      nonzero_q <= nonzero;
      fresh_q   <= {GROUPS{fresh_i}};
    end
  end

  // Coarse estimate: half a turn removes the pi of the QPSK fourth power.
  // The estimate is folded here and the tables register the addresses, so
  // that the fold ends on a flop right behind their border.
  logic signed [LANES-1:0][COARSE_W-1:0] coarse_d;
  logic [LANES-1:0] valid_d;
  rotate_index_t [LANES-1:0] index_d;
  logic signed [LANES-1:0][COARSE_W-1:0] coarse_q;
  logic [LANES-1:0] valid_q;
  rotate_sign_t [LANES-1:0] sign_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_coarse
    logic signed [ PHASE_W-1:0] centred;
    logic signed [COARSE_W-1:0] quarter;

    assign centred = $signed(angle_q[lane] + phase_t'(1 << (PHASE_W - 1)));
    assign quarter = COARSE_W'(centred >>> 2);
    assign valid_d[lane] = nonzero_q[lane] && fresh_q[lane/GROUP] && !clear_q;
    assign coarse_d[lane] = valid_d[lane] ? quarter : '0;
    assign index_d[lane] = rotate_fold(
        ROTATE_STEP_W'(phase_t'($signed(coarse_d[lane])) >> (PHASE_W - ROTATE_STEP_W))
    );
  end

  always_ff @(posedge clk_i) begin
    coarse_q <= coarse_d;
    for (int lane = 0; lane < LANES; lane++) begin
      sign_q[lane] <= '{
          cos_negate: index_d[lane].cos_negate,
          sin_negate: index_d[lane].sin_negate,
          cos_clip: index_d[lane].cos_clip,
          sin_clip: index_d[lane].sin_clip
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // Table read, and the estimate waits beside it
  rotate_value_t [LANES-1:0] value_d;
  rotate_value_t [LANES-1:0] value_q;
  logic signed [LANES-1:0][COARSE_W-1:0] coarse_late_q;
  logic signed [LANES-1:0][COARSE_W-1:0] coarse_copy_q;
  logic [LANES-1:0] valid_late_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_table
    tdr_rotate_table #(
        .INPUT_REGISTER(1'b1)
    ) u_cos (
        .clk_i  (clk_i),
        .index_i(index_d[lane].cos_index),
        .value_o(value_d[lane].cos_value)
    );

    tdr_rotate_table #(
        .INPUT_REGISTER(1'b1)
    ) u_sin (
        .clk_i  (clk_i),
        .index_i(index_d[lane].sin_index),
        .value_o(value_d[lane].sin_value)
    );

    assign value_d[lane].cos_negate = sign_q[lane].cos_negate;
    assign value_d[lane].sin_negate = sign_q[lane].sin_negate;
    assign value_d[lane].cos_clip   = sign_q[lane].cos_clip;
    assign value_d[lane].sin_clip   = sign_q[lane].sin_clip;
  end

  always_ff @(posedge clk_i) begin
    value_q <= value_d;
    coarse_late_q <= coarse_q;
    coarse_copy_q <= coarse_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_late_q <= '0;
    end else begin
      valid_late_q <= valid_q;
    end
  end

  assign coarse_o = coarse_late_q;
  assign coarse_copy_o = coarse_copy_q;
  assign valid_o = valid_late_q;
  assign value_o = value_q;

  // An invalid estimate derotates by 0
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    `TDR_ASSERT(a_invalid_zero, $isunknown(valid_late_q[lane]
                ) || valid_late_q[lane] || coarse_late_q[lane] == '0, clk_i, rst_ni)
  end

endmodule
