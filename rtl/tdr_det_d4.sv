// Z4 and D4 decision of one 4D symbol
//
// Each component is rounded to its nearest level (a sign in the QPSK formats,
// +/-b or +/-3b around THRESHOLD = 2b in the 16-QAM formats) and keeps its
// distance to the decision boundary as a margin, along with the level it
// would take if rounded the wrong way. In the even-parity formats an odd
// rounded point then moves its least certain component (the lowest index on a
// tie) to that second level. We register after the rounding and after the
// pairwise margin compare, which are det's first two stages.
module tdr_det_d4
  import tdr_pkg::*;
#(
    parameter int WIDTH = SYM_W,
    parameter int THRESHOLD = 229,
    localparam int COMPONENTS = 4,
    localparam int MAGNITUDE_W = WIDTH + 1,
    localparam int MARGIN_W = WIDTH + 2
) (
    input  logic                                   clk_i,
    input  logic [COMPONENTS-1:0][      WIDTH-1:0] value_i,
    input  logic                                   qam_i,
    input  logic                                   even_i,
    output logic [COMPONENTS-1:0][MAGNITUDE_W-1:0] magnitude_o,
    output logic [COMPONENTS-1:0]                  rounded_sign_o,
    output logic [COMPONENTS-1:0]                  sign_o,
    output logic [COMPONENTS-1:0]                  outer_o,
    output logic [  MARGIN_W-1:0]                  margin_o
);

  `include "tdr_assert.svh"

  typedef logic [MAGNITUDE_W-1:0] magnitude_t;
  typedef logic [MARGIN_W-1:0] margin_t;

  function automatic magnitude_t magnitude(logic signed [WIDTH-1:0] value);
    logic signed [WIDTH:0] wide;
    wide = {value[WIDTH-1], value};
    return (wide < 0) ? magnitude_t'(-wide) : magnitude_t'(wide);
  endfunction

  function automatic margin_t smaller(margin_t a, margin_t b);
    return (a < b) ? a : b;
  endfunction

  // Component rounding
  logic    [COMPONENTS-1:0] sign_d;
  logic    [COMPONENTS-1:0] outer_d;
  logic    [COMPONENTS-1:0] flip_sign_d;
  logic    [COMPONENTS-1:0] flip_outer_d;
  margin_t [COMPONENTS-1:0] margin_d;

  always_comb begin
    for (int c = 0; c < COMPONENTS; c++) begin
      magnitude_t a;
      a = magnitude(value_i[c]);
      magnitude_o[c] = a;
      sign_d[c] = value_i[c][WIDTH-1];
      if (!qam_i) begin
        outer_d[c] = 1'b0;
        margin_d[c] = margin_t'(a);
        flip_sign_d[c] = !value_i[c][WIDTH-1];
        flip_outer_d[c] = 1'b0;
      end else if (a >= magnitude_t'(THRESHOLD)) begin
        outer_d[c] = 1'b1;
        margin_d[c] = margin_t'(a - magnitude_t'(THRESHOLD));
        flip_sign_d[c] = value_i[c][WIDTH-1];
        flip_outer_d[c] = 1'b0;
      end else if (a < magnitude_t'(THRESHOLD) - a) begin
        outer_d[c] = 1'b0;
        margin_d[c] = margin_t'(a);
        flip_sign_d[c] = !value_i[c][WIDTH-1];
        flip_outer_d[c] = 1'b0;
      end else begin
        outer_d[c] = 1'b0;
        margin_d[c] = margin_t'(magnitude_t'(THRESHOLD) - a);
        flip_sign_d[c] = value_i[c][WIDTH-1];
        flip_outer_d[c] = 1'b1;
      end
    end
  end

  // Stage 1 registers
  logic    [COMPONENTS-1:0] sign_q;
  logic    [COMPONENTS-1:0] outer_q;
  logic    [COMPONENTS-1:0] flip_sign_q;
  logic    [COMPONENTS-1:0] flip_outer_q;
  margin_t [COMPONENTS-1:0] margin_q;

  always_ff @(posedge clk_i) begin
    sign_q       <= sign_d;
    outer_q      <= outer_d;
    flip_sign_q  <= flip_sign_d;
    flip_outer_q <= flip_outer_d;
    margin_q     <= margin_d;
  end

  assign rounded_sign_o = sign_q;

  // First level of the weakest-component search, the lower index wins a tie
  logic    low_pair;
  logic    high_pair;
  margin_t low_win;
  margin_t low_lose;
  margin_t high_win;
  margin_t high_lose;
  logic    odd;

  always_comb begin
    low_pair  = margin_q[1] < margin_q[0];
    high_pair = margin_q[3] < margin_q[2];
    low_win   = low_pair ? margin_q[1] : margin_q[0];
    low_lose  = low_pair ? margin_q[0] : margin_q[1];
    high_win  = high_pair ? margin_q[3] : margin_q[2];
    high_lose = high_pair ? margin_q[2] : margin_q[3];
    odd       = ^(sign_q ^ outer_q);
  end

  // Stage 2 registers
  logic                     low_pair_q;
  logic                     high_pair_q;
  margin_t                  low_win_q;
  margin_t                  low_lose_q;
  margin_t                  high_win_q;
  margin_t                  high_lose_q;
  logic                     odd_q;
  logic    [COMPONENTS-1:0] sign_late_q;
  logic    [COMPONENTS-1:0] outer_late_q;
  logic    [COMPONENTS-1:0] flip_sign_late_q;
  logic    [COMPONENTS-1:0] flip_outer_late_q;

  always_ff @(posedge clk_i) begin
    low_pair_q        <= low_pair;
    high_pair_q       <= high_pair;
    low_win_q         <= low_win;
    low_lose_q        <= low_lose;
    high_win_q        <= high_win;
    high_lose_q       <= high_lose;
    odd_q             <= odd;
    sign_late_q       <= sign_q;
    outer_late_q      <= outer_q;
    flip_sign_late_q  <= flip_sign_q;
    flip_outer_late_q <= flip_outer_q;
  end

  // Parity correction and symbol margin
  logic    [1:0] weakest;
  margin_t       first_margin;
  margin_t       second_margin;

  always_comb begin
    if (high_win_q < low_win_q) begin
      weakest = {1'b1, high_pair_q};
      first_margin = high_win_q;
      second_margin = smaller(low_win_q, high_lose_q);
    end else begin
      weakest = {1'b0, low_pair_q};
      first_margin = low_win_q;
      second_margin = smaller(high_win_q, low_lose_q);
    end

    sign_o  = sign_late_q;
    outer_o = outer_late_q;
    if (even_i && odd_q) begin
      sign_o[weakest]  = flip_sign_late_q[weakest];
      outer_o[weakest] = flip_outer_late_q[weakest];
    end

    if (!even_i) begin
      margin_o = first_margin;
    end else if (odd_q) begin
      margin_o = second_margin - first_margin;
    end else begin
      margin_o = first_margin + second_margin;
    end
  end

  // Assertions
  // The stages hold no reset, so a check waits for known operands and starts
  // two clocks after the first edge, when a random start state has left both
  // stages.
  `TDR_ASSERT(a_even_parity, 1'b1 ##2 ($isunknown({even_i, sign_o, outer_o})
                             || !even_i || !(^(sign_o ^ outer_o))), clk_i, 1'b1)
  `TDR_ASSERT(a_margin_order, 1'b1 ##2 ($isunknown({first_margin, second_margin})
                              || (second_margin >= first_margin)), clk_i, 1'b1)

endmodule
