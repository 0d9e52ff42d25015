// Chromatic-dispersion equalizer: overlap-save in the sample domain
//
// Every clock each polarization forms a block of 4N samples from the
// previous beat and the current one, takes an FFT, multiplies every bin by
// its coefficient from the active table, takes the inverse FFT and keeps the
// last 2N samples as its output beat. The zero-dispersion table delays by N
// samples, so the unit's delay is the same for every table. A beat is valid
// once both beats of its block were.
module tdr_cdc
  import tdr_pkg::*;
  import tdr_cdc_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic                          clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          valid_i,
    input  smp_t      [2*SYM_PER_CLK-1:0] x_i,
    input  smp_t      [2*SYM_PER_CLK-1:0] y_i,
    input  cdc_req_t                      req_i,
    output cdc_coef_t                     coef_o,
    output logic                          valid_o,
    output smp_t      [2*SYM_PER_CLK-1:0] x_o,
    output smp_t      [2*SYM_PER_CLK-1:0] y_o,
    output cdc_stat_t                     stat_o
);

  `include "tdr_assert.svh"

  localparam int N = SYM_PER_CLK;
  localparam int SAMPLES = 2 * N;
  localparam int POINTS_LOG2 = cdc_points_log2(N);
  localparam int POINTS = 1 << POINTS_LOG2;
  localparam int POLS = 2;
  localparam int W = CDC_DATA_W;
  localparam int TRANSFORM_W = cdc_transform_w(POINTS_LOG2);
  localparam int STAGES = cdc_transform_stages(N);
  localparam int LATENCY = cdc_latency(N);
  localparam int OUTPUT_SHIFT = cdc_output_shift(POINTS_LOG2);
  localparam int ROUNDED_W = TRANSFORM_W + 1 - OUTPUT_SHIFT;
  localparam logic signed [TRANSFORM_W:0] OUTPUT_HALF = (TRANSFORM_W + 1)'(1 << (OUTPUT_SHIFT - 1));
  localparam logic signed [ROUNDED_W-1:0] SMP_MAX = ROUNDED_W'((1 << (SMP_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] SMP_MIN = -ROUNDED_W'(1 << (SMP_W - 1));

  if (SYM_PER_CLK < MIN_SYM_PER_CLK || SYM_PER_CLK > MAX_SYM_PER_CLK
      || (SYM_PER_CLK & (SYM_PER_CLK - 1)) != 0) begin : g_size_check
    $error("SYM_PER_CLK must be a power of two from %0d to %0d", MIN_SYM_PER_CLK, MAX_SYM_PER_CLK);
  end

  typedef struct packed {
    logic signed [W-1:0] re;
    logic signed [W-1:0] im;
  } value_t;

  typedef struct packed {
    logic signed [TRANSFORM_W-1:0] re;
    logic signed [TRANSFORM_W-1:0] im;
  } wide_t;

  typedef smp_t [POLS-1:0][SAMPLES-1:0] beat_t;

  // Coefficient tables. Each table product keeps its own copy of the active
  // table, loaded from active_next.
  cdc_coef_t [POINTS-1:0] active;
  cdc_coef_t [POINTS-1:0] active_next;
  logic swap_pending;
  logic swap_done;

  tdr_cdc_table #(
      .POINTS(POINTS)
  ) u_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (req_i),
      .active_o      (active),
      .active_next_o (active_next),
      .coef_o        (coef_o),
      .swap_pending_o(swap_pending),
      .swap_done_o   (swap_done)
  );

  // Input register and the previous beat
  beat_t current_q;
  beat_t previous_q;
  logic  valid_current_q;
  logic  valid_previous_q;

  always_ff @(posedge clk_i) begin
    current_q  <= {y_i, x_i};
    previous_q <= current_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_current_q  <= 1'b0;
      valid_previous_q <= 1'b0;
    end else begin
      valid_current_q  <= valid_i;
      valid_previous_q <= valid_current_q;
    end
  end

  // Valid mark of the whole block, up to the output register
  logic block_valid;
  logic output_valid;

  assign block_valid = valid_current_q && valid_previous_q;

  tdr_delay #(
      .WIDTH(1),
      .DEPTH(LATENCY - 2),
      .RESET(1'b1)
  ) u_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(block_valid),
      .data_o(output_valid)
  );

  // Per polarization: FFT, table product and inverse FFT
  logic [POLS-1:0] transform_saturated;
  logic [POLS-1:0] product_saturated;
  logic [POLS-1:0] inverse_saturated;
  logic [POLS-1:0][POINTS-1:0][2*TRANSFORM_W-1:0] inverse;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    logic [POINTS-1:0][2*W-1:0] block;
    logic [POINTS-1:0][2*TRANSFORM_W-1:0] spectrum;
    logic [POINTS-1:0][2*TRANSFORM_W-1:0] ordered;
    logic [POINTS-1:0][2*W-1:0] product;
    logic [POINTS-1:0][2*W-1:0] swapped;

    // Block with two fraction bits
    for (genvar p = 0; p < POINTS; p++) begin : g_block
      smp_t   sample;
      value_t value;

      assign sample   = (p < SAMPLES) ? previous_q[pol][p%SAMPLES] : current_q[pol][p%SAMPLES];
      assign value.re = W'(sample.re) <<< CDC_FRAC;
      assign value.im = W'(sample.im) <<< CDC_FRAC;
      assign block[p] = value;
    end

    tdr_cdc_fft #(
        .POINTS_LOG2(POINTS_LOG2)
    ) u_fft (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .data_i     (block),
        .data_o     (spectrum),
        .saturated_o(transform_saturated[pol])
    );

    // Bins in natural order
    for (genvar k = 0; k < POINTS; k++) begin : g_bin
      assign ordered[k] = spectrum[cdc_bitrev(k, POINTS_LOG2)];
    end

    tdr_cdc_product #(
        .POINTS(POINTS),
        .IN_W  (TRANSFORM_W)
    ) u_product (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .data_i       (ordered),
        .active_next_i(active_next),
        .data_o       (product),
        .saturated_o  (product_saturated[pol])
    );

    `TDR_ASSERT(a_product_table, u_product.active_q == active, clk_i, rst_ni)

    // Inverse by swapping re and im on both sides of a forward transform
    for (genvar k = 0; k < POINTS; k++) begin : g_swap
      value_t bin;
      value_t turned;

      assign bin = value_t'(product[k]);
      assign turned.re = bin.im;
      assign turned.im = bin.re;
      assign swapped[k] = turned;
    end

    tdr_cdc_fft #(
        .POINTS_LOG2(POINTS_LOG2)
    ) u_inverse (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .data_i     (swapped),
        .data_o     (inverse[pol]),
        .saturated_o(inverse_saturated[pol])
    );
  end

  // Saturation flags, aligned with the inverse transform's output. Each
  // product's flag is registered alone before the OR, so the wire from the
  // product ends on a register and not on the gate, and the transform's flag
  // waits one clock more to match.
  logic transform_flag;
  logic [POLS-1:0] product_saturated_q;
  logic product_flag;
  logic path_flag;

  tdr_delay #(
      .WIDTH(1),
      .DEPTH(3),
      .RESET(1'b0)
  ) u_transform_flag_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(|transform_saturated),
      .data_o(transform_flag)
  );

  always_ff @(posedge clk_i) begin
    product_saturated_q <= product_saturated;
  end

  tdr_delay #(
      .WIDTH(1),
      .DEPTH(STAGES - 1),
      .RESET(1'b0)
  ) u_product_flag_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(transform_flag || (|product_saturated_q)),
      .data_o(product_flag)
  );

  assign path_flag = product_flag || (|inverse_saturated);

  // The inverse transform's last stage, registered here for the output
  // samples only
  wide_t [POLS-1:0][SAMPLES-1:0] kept_q;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_kept
    for (genvar m = 0; m < SAMPLES; m++) begin : g_sample
      always_ff @(posedge clk_i) begin
        kept_q[pol][m] <= wide_t'(inverse[pol][cdc_bitrev(SAMPLES+m, POINTS_LOG2)]);
      end
    end
  end

  // Output samples, the last 2N of the inverse transform, swapped back
  beat_t rounded;
  logic [POLS-1:0][SAMPLES-1:0] clipped;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_output
    for (genvar m = 0; m < SAMPLES; m++) begin : g_sample
      wide_t value;
      logic signed [TRANSFORM_W:0] re_sum;
      logic signed [TRANSFORM_W:0] im_sum;
      logic signed [ROUNDED_W-1:0] re_shifted;
      logic signed [ROUNDED_W-1:0] im_shifted;

      assign value = kept_q[pol][m];
      assign re_sum = (TRANSFORM_W + 1)'(value.im) + OUTPUT_HALF;
      assign im_sum = (TRANSFORM_W + 1)'(value.re) + OUTPUT_HALF;
      assign re_shifted = ROUNDED_W'(re_sum >>> OUTPUT_SHIFT);
      assign im_shifted = ROUNDED_W'(im_sum >>> OUTPUT_SHIFT);

      always_comb begin
        rounded[pol][m].re = re_shifted[SMP_W-1:0];
        rounded[pol][m].im = im_shifted[SMP_W-1:0];
        clipped[pol][m] = 1'b0;
        if (re_shifted > SMP_MAX) begin
          rounded[pol][m].re = SMP_MAX[SMP_W-1:0];
          clipped[pol][m] = 1'b1;
        end else if (re_shifted < SMP_MIN) begin
          rounded[pol][m].re = SMP_MIN[SMP_W-1:0];
          clipped[pol][m] = 1'b1;
        end
        if (im_shifted > SMP_MAX) begin
          rounded[pol][m].im = SMP_MAX[SMP_W-1:0];
          clipped[pol][m] = 1'b1;
        end else if (im_shifted < SMP_MIN) begin
          rounded[pol][m].im = SMP_MIN[SMP_W-1:0];
          clipped[pol][m] = 1'b1;
        end
      end
    end
  end

  // Output register. It is reset and loads zero for an invalid beat, so
  // that the unknown contents of the unreset pipeline never leave the unit.
  beat_t out_q;
  logic  valid_q;
  logic  saturated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q       <= '0;
      valid_q     <= 1'b0;
      saturated_q <= 1'b0;
    end else begin
      out_q       <= output_valid ? rounded : '0;
      valid_q     <= output_valid;
      saturated_q <= output_valid && (path_flag || (|clipped));
    end
  end

  assign x_o = out_q[0];
  assign y_o = out_q[1];
  assign valid_o = valid_q;
  assign stat_o = '{swap_pending: swap_pending, swap_done: swap_done, saturated: saturated_q};

  // Assertions
  `TDR_ASSERT_KNOWN(a_valid_known, valid_o, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(a_stat_known, stat_o, clk_i, rst_ni)
  `TDR_ASSERT(a_invalid_zero, !valid_o |-> ((x_o == '0) && (y_o == '0)), clk_i, rst_ni)
  `TDR_ASSERT(a_saturated_valid, stat_o.saturated |-> valid_o, clk_i, rst_ni)
`ifndef SYNTHESIS
  // Input marks since reset, the older ones taken as invalid
  logic [LATENCY:0] history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[LATENCY-1:0], valid_i};
    end
  end

  `TDR_ASSERT(a_valid_mark, valid_o == (history_q[LATENCY-1] && history_q[LATENCY]), clk_i, rst_ni)
`endif

endmodule
