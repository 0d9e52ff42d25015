// Second stage of the QPSK partitioning: decision-directed phase correction
//
// Each coarse-derotated symbol is decided on the 16-QAM grid and multiplied by
// its conjugate decision. The products go through the same window as the
// coarse stage, and the angle of each lane's window sum is the correction to
// its coarse estimate.
module tdr_cpe_fine
  import tdr_pkg::*;
#(
    parameter int N = 8,
    parameter int WINDOW_W = 9
) (
    input  logic                  clk_i,
    // Assertions sample the reset in their disable condition, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  clear_i,
    input  sym_t   [     2*N-1:0] data_i,
    input  logic   [       N-1:0] use_i,
    input  logic                  gate_i,
    input  logic   [WINDOW_W-1:0] window_i,
    output phase_t [     2*N-1:0] angle_o,
    output logic   [     2*N-1:0] valid_o
);

  `include "tdr_assert.svh"

  localparam int LANES = 2 * N;

  // Decision threshold between the inner and outer levels (2b)
  localparam int OUTER = 229;

  // Widths
  localparam int MAGNITUDE_W = SYM_W;
  localparam int PARTIAL_W = SYM_W + 2;
  localparam int PRODUCT_W = SYM_W + 3;
  localparam int SUM_W = 23;
  localparam int COMPONENTS = 4;
  localparam int ANGLE_LATENCY = 16;
  localparam int ON_DELAY = ANGLE_LATENCY + 3;

  typedef struct packed {
    logic [MAGNITUDE_W-1:0] re;
    logic [MAGNITUDE_W-1:0] im;
    logic outer_re;
    logic outer_im;
    logic negate;
  } decided_t;

  typedef struct packed {
    logic [PARTIAL_W-1:0] re_by_re;
    logic [PARTIAL_W-1:0] im_by_im;
    logic [PARTIAL_W-1:0] im_by_re;
    logic [PARTIAL_W-1:0] re_by_im;
    logic negate;
  } partial_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] re;
    logic signed [PRODUCT_W-1:0] im;
  } product_t;

  function automatic logic [MAGNITUDE_W-1:0] magnitude(logic signed [SYM_W-1:0] value);
    return value[SYM_W-1] ? MAGNITUDE_W'(-value) : MAGNITUDE_W'(value);
  endfunction

  // The outer level is three times the inner one, 3a = a + 2a
  function automatic logic [PARTIAL_W-1:0] scale(logic [MAGNITUDE_W-1:0] value, logic outer);
    return outer ? PARTIAL_W'(value) + (PARTIAL_W'(value) << 1) : PARTIAL_W'(value);
  endfunction

  // Input register, so the decisions start from a flop of this module
  sym_t [LANES-1:0] data_q;
  logic [1:0][N-1:0] use_q;

  always_ff @(posedge clk_i) begin
    data_q <= data_i;
    use_q  <= {use_q[0], use_i};
  end

  // Decision: sign from the component, level from its magnitude. A component
  // of -2048 has magnitude 2048, which needs the top bit unsigned.
  decided_t [LANES-1:0] decided;
  partial_t [LANES-1:0] partial_q;
  product_t [LANES-1:0] product;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      decided[lane].re = magnitude(data_q[lane].re);
      decided[lane].im = magnitude(data_q[lane].im);
      decided[lane].outer_re = data_q[lane].re >= SYM_W'(OUTER) ||
          data_q[lane].re <= -SYM_W'(OUTER);
      decided[lane].outer_im = data_q[lane].im >= SYM_W'(OUTER) ||
          data_q[lane].im <= -SYM_W'(OUTER);
      decided[lane].negate = data_q[lane].re[SYM_W-1] ^ data_q[lane].im[SYM_W-1];
    end
  end

  // Partial products by the decided levels
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      partial_q[lane].re_by_re <= scale(decided[lane].re, decided[lane].outer_re);
      partial_q[lane].im_by_im <= scale(decided[lane].im, decided[lane].outer_im);
      partial_q[lane].im_by_re <= scale(decided[lane].im, decided[lane].outer_re);
      partial_q[lane].re_by_im <= scale(decided[lane].re, decided[lane].outer_im);
      partial_q[lane].negate   <= decided[lane].negate;
    end
  end

  // z * conj(d), zero for lanes outside the partitioned formats. The window
  // registers it on the way in.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [PRODUCT_W-1:0] difference;
      difference = PRODUCT_W'(partial_q[lane].im_by_re) - PRODUCT_W'(partial_q[lane].re_by_im);
      if (use_q[1][lane%N]) begin
        product[lane].re = PRODUCT_W'(partial_q[lane].re_by_re) +
            PRODUCT_W'(partial_q[lane].im_by_im);
        product[lane].im = partial_q[lane].negate ? -difference : difference;
      end else begin
        product[lane] = '0;
      end
    end
  end

  // Window sums of the products and their angles
  logic signed [COMPONENTS-1:0][N-1:0][PRODUCT_W-1:0] window_in;
  logic [LANES-1:0] nonzero;
  logic [ON_DELAY-1:0] on_q;

  for (genvar lane = 0; lane < N; lane++) begin : g_window_in
    assign window_in[0][lane] = product[lane].re;
    assign window_in[1][lane] = product[lane].im;
    assign window_in[2][lane] = product[N+lane].re;
    assign window_in[3][lane] = product[N+lane].im;
  end

  tdr_cpe_window #(
      .N       (N),
      .WINDOW_W(WINDOW_W),
      .INPUT_W (PRODUCT_W),
      .SUM_W   (SUM_W)
  ) u_window (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .data_i   (window_in),
      .gate_i   (gate_i),
      .window_i (window_i),
      .angle_o  (angle_o),
      .nonzero_o(nonzero)
  );

  // A window of 0 turns the stage off
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_q <= '0;
    end else begin
      on_q <= {on_q[ON_DELAY-2:0], window_i != '0};
    end
  end

  assign valid_o = on_q[ON_DELAY-1] ? nonzero : '0;

  // The real part of z*conj(d) is never negative
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    `TDR_ASSERT(a_real_positive, $isunknown(product[lane]) || product[lane].re >= 0, clk_i, rst_ni)
  end

endmodule
