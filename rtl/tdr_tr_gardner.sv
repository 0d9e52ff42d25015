// Gardner timing error summed over every symbol lane and both polarizations
module tdr_tr_gardner
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8,
    parameter int PARTS = 4,
    parameter int ERROR_W = 24
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,
    input logic [PARTS-1:0][2*SYM_PER_CLK-1:0][SMP_W-1:0] block_i,
    input logic mask_first_i,
    output logic signed [ERROR_W-1:0] error_o
);

  `include "tdr_assert.svh"

  localparam int N = SYM_PER_CLK;
  localparam int SAMPLES = 2 * N;
  localparam int PAIRS = PARTS / 2;
  localparam int TERMS = PAIRS * N;
  localparam int DIFF_W = SMP_W + 1;
  localparam int PRODUCT_W = DIFF_W + SMP_W;
  localparam int TERM_W = PRODUCT_W + 1;
  localparam int SUM_W = TERM_W + $clog2(TERMS);

  typedef logic signed [SMP_W-1:0] sample_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [TERM_W-1:0] term_t;

  sample_t [PARTS-1:0][SAMPLES-1:0] block;
  assign block = block_i;

  // Differences and midpoints, the previous beat's last samples for lane 0
  sample_t [PARTS-1:0][1:0] tail_q;
  diff_t [PARTS-1:0][N-1:0] diff_q;
  sample_t [PARTS-1:0][N-1:0] mid_q;
  term_t [TERMS-1:0] product;
  logic signed [SUM_W-1:0] sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      diff_q <= '0;
      mid_q  <= '0;
    end else if (clear_i) begin
      tail_q <= '0;
      diff_q <= '0;
      mid_q  <= '0;
    end else begin
      for (int c = 0; c < PARTS; c++) begin
        tail_q[c] <= block[c][SAMPLES-1-:2];
        diff_q[c][0] <= DIFF_W'(block[c][0]) - DIFF_W'(tail_q[c][0]);
        mid_q[c][0] <= tail_q[c][1];
        for (int k = 1; k < N; k++) begin
          diff_q[c][k] <= DIFF_W'(block[c][2*k]) - DIFF_W'(block[c][2*k-2]);
          mid_q[c][k]  <= block[c][2*k-1];
        end
      end
    end
  end

  // Lane 0 spans a slip, so it is left out of that beat's sum. The re and im
  // products of a polarization are summed here, which halves the tree's
  // inputs and gives its first stage a single adder level. The tree
  // registers them.
  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      for (int k = 0; k < N; k++) begin
        if (k == 0 && mask_first_i) begin
          product[p*N+k] = '0;
        end else begin
          product[p*N+k] = TERM_W'(diff_q[2*p][k]) * TERM_W'(mid_q[2*p][k])
              + TERM_W'(diff_q[2*p+1][k]) * TERM_W'(mid_q[2*p+1][k]);
        end
      end
    end
  end

  tdr_sum_tree #(
      .COUNT(TERMS),
      .IN_W(TERM_W),
      .FIRST_LEVELS(1)
  ) u_sum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .data_i (product),
      .sum_o  (sum)
  );

  assign error_o = ERROR_W'(sum >>> $clog2(N));

  `TDR_ASSERT_KNOWN(error_known, error_o, clk_i, rst_ni)

endmodule
