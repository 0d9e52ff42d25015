// Coarse stage of cpe: Viterbi-and-Viterbi over a window across lanes and beats
//
// Each symbol's fourth power goes into the shared window machinery, and the
// angle of each lane's window sum, turned by half a turn and divided by four,
// is its coarse estimate. The cosine and sine of the coarse derotation are
// read from the table before the estimate is registered, so the rotator's
// first stage only applies their signs.
module tdr_cpe_coarse
  import tdr_pkg::*;
  import tdr_rotate_pkg::*;
#(
    parameter int N = 8,
    parameter int WINDOW_W = 9
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      clear_i,
    input  sym_t          [     2*N-1:0]              data_i,
    input  format_e       [     2*N-1:0]              format_i,
    input  logic          [     2*N-1:0]              keep_i,
    input  logic                                      gate_i,
    input  logic                                      fresh_i,
    input  logic          [WINDOW_W-1:0]              window_i,
    output logic signed   [     2*N-1:0][PHASE_W-3:0] coarse_o,
    output logic          [     2*N-1:0]              valid_o,
    output rotate_value_t [     2*N-1:0]              value_o
);

  `include "tdr_assert.svh"

  localparam int LANES = 2 * N;
  localparam int COARSE_W = PHASE_W - 2;
  localparam int SUM_W = 21;

  // Input register, so the squares start from a flop
  sym_t [LANES-1:0] data_q;
  format_e [LANES-1:0] format_q;
  logic [LANES-1:0] keep_q;
  sym_t [LANES-1:0] power4;
  logic [LANES-1:0] unused_middle;

  always_ff @(posedge clk_i) begin
    data_q   <= data_i;
    format_q <= format_i;
    keep_q   <= keep_i;
  end

  // The window registers the fourth powers on the way in
  tdr_cpe_fourth #(
      .LANES          (LANES),
      .OUTPUT_REGISTER(1'b0)
  ) u_fourth (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .data_i  (data_q),
      .format_i(format_q),
      .keep_i  (keep_q),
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
      .clear_i  (clear_i),
      .data_i   (window_in),
      .gate_i   (gate_i),
      .window_i (window_i),
      .angle_o  (angle),
      .nonzero_o(nonzero)
  );

  // Table step of the fold and a quarter wave in table entries
  localparam int FOLD_STEP_W = 10;
  localparam int FOLD_QUARTER = 1 << (ROTATE_INDEX_W - 1);

  // Coarse estimate: half a turn removes the pi of the QPSK fourth power
  logic signed [LANES-1:0][COARSE_W-1:0] coarse_d;
  logic [LANES-1:0] valid_d;
  rotate_index_t [LANES-1:0] index_d;
  rotate_value_t [LANES-1:0] value_d;
  logic signed [LANES-1:0][COARSE_W-1:0] coarse_q;
  logic [LANES-1:0] valid_q;
  rotate_value_t [LANES-1:0] value_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_coarse
    logic signed [ PHASE_W-1:0] centred;
    logic signed [COARSE_W-1:0] quarter;

    assign centred = $signed(angle[lane] + phase_t'(1 << (PHASE_W - 1)));
    assign quarter = COARSE_W'(centred >>> 2);
    assign valid_d[lane] = nonzero[lane] && fresh_i;
    assign coarse_d[lane] = valid_d[lane] ? quarter : '0;

    // Quadrant fold and table read of the estimate, as tdr_rotate_index and
    // tdr_rotate_read do them. They are written out here so that the path from
    // the window's angle to the value register crosses no border but the
    // table's.
    logic [FOLD_STEP_W-1:0] step;
    logic [1:0] quadrant;
    logic [ROTATE_INDEX_W-1:0] near_index;
    logic [ROTATE_INDEX_W-1:0] far_index;

    assign step = FOLD_STEP_W'(phase_t'($signed(coarse_d[lane])) >> (PHASE_W - FOLD_STEP_W));
    assign quadrant = step[FOLD_STEP_W-1-:2];
    assign near_index = {1'b0, step[ROTATE_INDEX_W-2:0]};
    assign far_index = ROTATE_INDEX_W'(FOLD_QUARTER) - near_index;

    assign index_d[lane].cos_index = quadrant[0] ? near_index : far_index;
    assign index_d[lane].sin_index = quadrant[0] ? far_index : near_index;
    assign index_d[lane].cos_negate = quadrant[1] ^ quadrant[0];
    assign index_d[lane].sin_negate = quadrant[1];
    assign index_d[lane].cos_clip = !index_d[lane].cos_negate &&
        index_d[lane].cos_index >= ROTATE_INDEX_W'(FOLD_QUARTER - 1);
    assign index_d[lane].sin_clip = !index_d[lane].sin_negate &&
        index_d[lane].sin_index >= ROTATE_INDEX_W'(FOLD_QUARTER - 1);

    tdr_rotate_table u_cos (
        .index_i(index_d[lane].cos_index),
        .value_o(value_d[lane].cos_value)
    );

    tdr_rotate_table u_sin (
        .index_i(index_d[lane].sin_index),
        .value_o(value_d[lane].sin_value)
    );

    assign value_d[lane].cos_negate = index_d[lane].cos_negate;
    assign value_d[lane].sin_negate = index_d[lane].sin_negate;
    assign value_d[lane].cos_clip   = index_d[lane].cos_clip;
    assign value_d[lane].sin_clip   = index_d[lane].sin_clip;
  end

  always_ff @(posedge clk_i) begin
    coarse_q <= coarse_d;
    valid_q  <= valid_d;
    value_q  <= value_d;
  end

  assign coarse_o = coarse_q;
  assign valid_o  = valid_q;
  assign value_o  = value_q;

  // An invalid estimate derotates by 0
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    `TDR_ASSERT(a_invalid_zero, $isunknown(valid_q[lane]) || valid_q[lane] || coarse_q[lane] == '0,
                clk_i, rst_ni)
  end

endmodule
