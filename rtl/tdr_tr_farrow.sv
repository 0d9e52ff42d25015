// Cubic Farrow interpolator of timing recovery, one phase per beat
//
// The block is read at j + tau for output sample j, where tau is the Farrow
// phase within one and a half samples either side of mid-window. Taps reach
// three samples into the blocks on either side, so the block is held for one
// beat until the next one has arrived.
module tdr_tr_farrow
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8,
    parameter int PARTS = 4,
    parameter int TAU_W = 20
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,
    input logic zero_i,
    input logic [PARTS-1:0][2*SYM_PER_CLK-1:0][SMP_W-1:0] block_i,
    input logic signed [TAU_W-1:0] tau_i,
    output logic [PARTS-1:0][2*SYM_PER_CLK-1:0][SMP_W-1:0] block_o,
    output logic [PARTS-1:0][2*SYM_PER_CLK-1:0][SMP_W-1:0] round_o
);

  `include "tdr_assert.svh"

  localparam int SAMPLES = 2 * SYM_PER_CLK;
  localparam int REACH = 3;
  localparam int SHIFT_W = 2;
  localparam int WINDOW = REACH + SAMPLES + REACH;
  localparam int FARROW_TAPS = 4;
  localparam int FRAC_BITS = 7;
  localparam int TAU_FRAC = 18;
  localparam int WEIGHT_W = 16;
  localparam int PRODUCT_W = SMP_W + WEIGHT_W;
  localparam int PAIR_W = PRODUCT_W + 1;
  localparam int SUM_W = PAIR_W + 1;
  localparam int Q14_HALF = 8192;
  localparam int Q14_SHIFT = 14;
  localparam int GROUP = 8;
  localparam int GROUPS = SAMPLES / GROUP;
  localparam int COPIES = PARTS * GROUPS;

  typedef logic signed [SMP_W-1:0] sample_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PAIR_W-1:0] pair_t;

  sample_t [PARTS-1:0][SAMPLES-1:0] block;
  assign block = block_i;

  function automatic sample_t sat_sample(logic signed [SUM_W-1:0] value);
    if (value > SUM_W'((1 << (SMP_W - 1)) - 1)) begin
      return sample_t'((1 << (SMP_W - 1)) - 1);
    end else if (value < -SUM_W'(1 << (SMP_W - 1))) begin
      return sample_t'(-(1 << (SMP_W - 1)));
    end
    return sample_t'(value);
  endfunction

  // Stage 2: hold the block, keep the tail of the previous one
  sample_t [PARTS-1:0][SAMPLES-1:0] hold_q;
  sample_t [PARTS-1:0][  REACH-1:0] tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      tail_q <= '0;
    end else if (clear_i) begin
      hold_q <= '0;
      tail_q <= '0;
    end else begin
      hold_q <= block;
      for (int c = 0; c < PARTS; c++) begin
        tail_q[c] <= hold_q[c][SAMPLES-1-:REACH];
      end
    end
  end

  // Stage 3: taps and weights
  logic [SHIFT_W-1:0] shift;
  weight_t [FARROW_TAPS-1:0] weight;
  weight_t [COPIES-1:0][FARROW_TAPS-1:0] weight_q;
  sample_t [PARTS-1:0][WINDOW-1:0] window;
  sample_t [PARTS-1:0][SAMPLES-1:0][FARROW_TAPS-1:0] tap_d;
  sample_t [PARTS-1:0][SAMPLES-1:0][FARROW_TAPS-1:0] tap_q;

  // Whole-sample part of the phase, tau >>> 18 offset by two
  assign shift = {~tau_i[TAU_W-1], tau_i[TAU_FRAC]};

  tdr_fe_lagrange #(
      .FRAC_BITS(FRAC_BITS),
      .REGISTER_OUTPUT(1'b0)
  ) u_weight (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .frac_i  (tau_i[TAU_FRAC-1-:FRAC_BITS]),
      .weight_o(weight)
  );

  // Weights registered beside the multipliers, one copy per group of them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= '0;
    end else if (clear_i) begin
      weight_q <= '0;
    end else begin
      weight_q <= {COPIES{weight}};
    end
  end

  always_comb begin
    for (int c = 0; c < PARTS; c++) begin
      window[c] = {block[c][REACH-1:0], hold_q[c], tail_q[c]};
      for (int j = 0; j < SAMPLES; j++) begin
        for (int i = 0; i < FARROW_TAPS; i++) begin
          tap_d[c][j][i] = window[c][j+i+int'(shift)];
        end
      end
    end
  end

  // Stages 4 to 6: products, pair sums, rounding
  product_t [PARTS-1:0][SAMPLES-1:0][FARROW_TAPS-1:0] product_q;
  pair_t [PARTS-1:0][SAMPLES-1:0][1:0] pair_q;
  sample_t [PARTS-1:0][SAMPLES-1:0] out_d;
  sample_t [PARTS-1:0][SAMPLES-1:0] out_q;

  always_comb begin
    for (int c = 0; c < PARTS; c++) begin
      for (int j = 0; j < SAMPLES; j++) begin
        out_d[c][j] = sat_sample(
            (SUM_W'(pair_q[c][j][0]) + SUM_W'(pair_q[c][j][1]) + SUM_W'(Q14_HALF)) >>> Q14_SHIFT);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < PARTS; c++) begin
        for (int j = 0; j < SAMPLES; j++) begin
          tap_q[c][j] <= '0;
          product_q[c][j] <= '0;
          pair_q[c][j] <= '0;
        end
      end
      out_q <= '0;
    end else if (clear_i) begin
      for (int c = 0; c < PARTS; c++) begin
        for (int j = 0; j < SAMPLES; j++) begin
          tap_q[c][j] <= '0;
          product_q[c][j] <= '0;
          pair_q[c][j] <= '0;
        end
      end
      out_q <= '0;
    end else begin
      tap_q <= tap_d;
      for (int c = 0; c < PARTS; c++) begin
        for (int j = 0; j < SAMPLES; j++) begin
          for (int i = 0; i < FARROW_TAPS; i++) begin
            product_q[c][j][i] <= PRODUCT_W'(tap_q[c][j][i]) * PRODUCT_W'(weight_q[c*GROUPS+j/GROUP][i]);
          end
          pair_q[c][j][0] <= PAIR_W'(product_q[c][j][0]) + PAIR_W'(product_q[c][j][1]);
          pair_q[c][j][1] <= PAIR_W'(product_q[c][j][2]) + PAIR_W'(product_q[c][j][3]);
        end
      end
      out_q <= zero_i ? '0 : out_d;
    end
  end

  // The rounded samples also leave unregistered, for tr's port copy of out_q
  assign block_o = out_q;
  assign round_o = out_d;

  if (TAU_W != TAU_FRAC + SHIFT_W) begin : g_bad_tau
    $error("tdr_tr_farrow: the phase must have exactly two whole-sample bits");
  end

  `TDR_ASSERT_KNOWN(block_known, block_o, clk_i, rst_ni)

endmodule
