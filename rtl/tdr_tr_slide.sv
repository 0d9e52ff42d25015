// Slide detector of timing recovery
//
// We run the square-law timing estimate on tr's own output, where its angle
// is the sampling error modulo one symbol, and average it over about 512
// symbols. A loop that cannot follow lets that angle turn through half a
// symbol, so the averaged vector passes from one side of sector 2 to the
// other, and that passage is a symbol lost or repeated without a wrap.
// Near 8 dB the averages sometimes fade into their own noise, so only a
// vector that stands out of that noise may set a side.
module tdr_tr_slide
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8,
    parameter int PARTS = 4
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,
    input logic acquire_i,
    input logic held_i,
    input logic locked_i,
    input logic lost_i,
    input logic [PARTS-1:0][2*SYM_PER_CLK-1:0][SMP_W-1:0] block_i,
    output logic slide_o,
    output logic drop_o,
    output logic slide_next_o,
    output logic drop_next_o,
    output logic armed_o
);

  `include "tdr_assert.svh"

  localparam int N = SYM_PER_CLK;
  localparam int SAMPLES = 2 * N;
  localparam int LOG2_N = $clog2(N);
  localparam int PRODUCT_W = 2 * SMP_W;
  localparam int TERM_W = PRODUCT_W + 2;
  localparam int TREE_W = TERM_W + $clog2(SAMPLES);
  localparam int VECTOR_W = 24;
  localparam int AVG_SHIFT = (9 > LOG2_N) ? 9 - LOG2_N : 0;
  localparam int SETTLE_W = AVG_SHIFT + 2;
  localparam logic [SETTLE_W-1:0] SETTLE_END = '1;
  localparam int SPREAD_W = VECTOR_W + 2;
  localparam int SPREAD_SHIFT = AVG_SHIFT + 2;
  localparam int SCALED_W = SPREAD_W + 5;
  // CONFIDENCE / 64 of the spread is about the noise of the averages, which
  // is spread / sqrt(2^(AVG_SHIFT + 2))
  localparam int CONFIDENCE = (N <= 4) ? 3 : (N == 8) ? 4 : (N == 16) ? 6 : (N == 32) ? 8 : 11;

  typedef enum logic [1:0] {
    SECTOR_ON_TIME = 2'd0,
    SECTOR_LATE    = 2'd1,
    SECTOR_HALF    = 2'd2,
    SECTOR_EARLY   = 2'd3
  } sector_e;

  typedef logic signed [SMP_W-1:0] sample_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [VECTOR_W-1:0] vector_t;

  sample_t [PARTS-1:0][SAMPLES-1:0] block;
  assign block = block_i;

  // Last sample of the previous beat
  sample_t [PARTS-1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (clear_i) begin
      last_q <= '0;
    end else begin
      for (int c = 0; c < PARTS; c++) begin
        last_q[c] <= block[c][SAMPLES-1];
      end
    end
  end

  // Powers and neighbour products. Sample 0 pairs with the previous beat's
  // last sample, because a sum that leaves that pair out biases the vector
  // by about one sample's power per beat.
  product_t [PARTS-1:0][SAMPLES-1:0] power_q;
  product_t [PARTS-1:0][SAMPLES-1:0] cross_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < PARTS; c++) begin
        power_q[c] <= '0;
        cross_q[c] <= '0;
      end
    end else if (clear_i) begin
      for (int c = 0; c < PARTS; c++) begin
        power_q[c] <= '0;
        cross_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < PARTS; c++) begin
        for (int j = 0; j < SAMPLES; j++) begin
          power_q[c][j] <= block[c][j] * block[c][j];
          if (j == 0) begin
            cross_q[c][j] <= block[c][j] * last_q[c];
          end else begin
            cross_q[c][j] <= block[c][j] * block[c][j-1];
          end
        end
      end
    end
  end

  // Per-sample sums over both polarizations, re and im. Odd samples count
  // negative, and the inverted products plus one each make the negated sum
  // without a second carry chain. The adder trees register them.
  term_t [SAMPLES-1:0] power_term;
  term_t [SAMPLES-1:0] cross_term;

  function automatic term_t signed_sum(product_t [PARTS-1:0][SAMPLES-1:0] product, int j);
    term_t sum;
    sum = '0;
    for (int c = 0; c < PARTS; c++) begin
      if (j % 2 == 1) begin
        sum = sum + TERM_W'($signed(~product[c][j]));
      end else begin
        sum = sum + TERM_W'($signed(product[c][j]));
      end
    end
    if (j % 2 == 1) begin
      sum = sum + TERM_W'(PARTS);
    end
    return sum;
  endfunction

  always_comb begin
    for (int j = 0; j < SAMPLES; j++) begin
      power_term[j] = signed_sum(power_q, j);
      cross_term[j] = signed_sum(cross_q, j);
    end
  end

  // Sums over the beat, readable five clocks later beside the Gardner mean
  logic signed [TREE_W-1:0] power_sum;
  logic signed [TREE_W-1:0] cross_sum;

  tdr_sum_tree #(
      .COUNT(SAMPLES),
      .IN_W(TERM_W),
      .FIRST_LEVELS(1)
  ) u_power_sum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .data_i (power_term),
      .sum_o  (power_sum)
  );

  tdr_sum_tree #(
      .COUNT(SAMPLES),
      .IN_W(TERM_W),
      .FIRST_LEVELS(1)
  ) u_cross_sum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .data_i (cross_term),
      .sum_o  (cross_sum)
  );

  // Averages over about 512 symbols, zero while the loop is held. The step
  // average + ((vector - average) >>> AVG_SHIFT) is summed as
  // (vector + (2^AVG_SHIFT - 1) average) >>> AVG_SHIFT, one sum with one
  // carry chain rather than a difference and a sum in series.
  localparam int AVERAGE_SUM_W = VECTOR_W + AVG_SHIFT + 1;

  vector_t vector_re;
  vector_t vector_im;
  vector_t average_re_q;
  vector_t average_im_q;
  logic signed [AVERAGE_SUM_W-1:0] average_re_sum;
  logic signed [AVERAGE_SUM_W-1:0] average_im_sum;

  assign vector_re = VECTOR_W'(power_sum >>> LOG2_N);
  assign vector_im = VECTOR_W'(cross_sum >>> LOG2_N);
  assign average_re_sum = AVERAGE_SUM_W'(vector_re) + (AVERAGE_SUM_W'(average_re_q) <<< AVG_SHIFT)
      - AVERAGE_SUM_W'(average_re_q);
  assign average_im_sum = AVERAGE_SUM_W'(vector_im) + (AVERAGE_SUM_W'(average_im_q) <<< AVG_SHIFT)
      - AVERAGE_SUM_W'(average_im_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_re_q <= '0;
      average_im_q <= '0;
    end else if (clear_i || held_i) begin
      average_re_q <= '0;
      average_im_q <= '0;
    end else begin
      average_re_q <= VECTOR_W'(average_re_sum >>> AVG_SHIFT);
      average_im_q <= VECTOR_W'(average_im_sum >>> AVG_SHIFT);
    end
  end

  // Sector of the averaged vector
  logic signed [VECTOR_W:0] re_wide;
  logic signed [VECTOR_W:0] re_magnitude;
  logic signed [VECTOR_W:0] im_magnitude;
  sector_e sector;

  assign re_wide = (VECTOR_W + 1)'(average_re_q);
  assign re_magnitude = average_re_q[VECTOR_W-1] ? -re_wide : re_wide;
  assign im_magnitude = average_im_q[VECTOR_W-1] ? -(VECTOR_W + 1)'(average_im_q)
      : (VECTOR_W + 1)'(average_im_q);

  always_comb begin
    if (re_wide > im_magnitude) begin
      sector = SECTOR_ON_TIME;
    end else if (-re_wide > im_magnitude) begin
      sector = SECTOR_HALF;
    end else if (!average_im_q[VECTOR_W-1]) begin
      sector = SECTOR_LATE;
    end else begin
      sector = SECTOR_EARLY;
    end
  end

  // Spread of the steps between the vectors of consecutive beats, which
  // carry their noise but hardly any of the turning of a slide. The change
  // of each vector is registered first, because the sum trees' last adder,
  // the change and the step would not fit one clock at N = 64. The step
  // |re| + |im| is then summed for each pair of signs straight from the
  // registers, and the signs only pick one.
  localparam int SPREAD_SUM_W = SPREAD_W + SPREAD_SHIFT;

  function automatic logic [SPREAD_W-1:0] absolute(logic signed [SPREAD_W-1:0] value);
    return value[SPREAD_W-1] ? -value : value;
  endfunction

  vector_t before_re_q;
  vector_t before_im_q;
  logic signed [SPREAD_W-1:0] change_re_q;
  logic signed [SPREAD_W-1:0] change_im_q;
  logic [SPREAD_W-1:0] change_re_inverse;
  logic [SPREAD_W-1:0] change_im_inverse;
  logic [3:0][SPREAD_W-1:0] step_choice;
  logic [SPREAD_W-1:0] step_d;
  logic [SPREAD_W-1:0] step_q;
  logic [SPREAD_W-1:0] spread_q;
  logic [SPREAD_SUM_W-1:0] spread_sum;

  assign change_re_inverse = ~change_re_q;
  assign change_im_inverse = ~change_im_q;
  assign step_choice[0] = change_re_q + change_im_q;
  assign step_choice[1] = change_re_inverse + change_im_q + SPREAD_W'(1);
  assign step_choice[2] = change_re_q + change_im_inverse + SPREAD_W'(1);
  assign step_choice[3] = change_re_inverse + change_im_inverse + SPREAD_W'(2);
  assign step_d = step_choice[{change_im_q[SPREAD_W-1], change_re_q[SPREAD_W-1]}];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      before_re_q <= '0;
      before_im_q <= '0;
      change_re_q <= '0;
      change_im_q <= '0;
      step_q <= '0;
    end else if (clear_i) begin
      before_re_q <= '0;
      before_im_q <= '0;
      change_re_q <= '0;
      change_im_q <= '0;
      step_q <= '0;
    end else begin
      before_re_q <= vector_re;
      before_im_q <= vector_im;
      change_re_q <= SPREAD_W'(vector_re) - SPREAD_W'(before_re_q);
      change_im_q <= SPREAD_W'(vector_im) - SPREAD_W'(before_im_q);
      step_q <= step_d;
    end
  end

  // spread + ((step - spread) >>> SPREAD_SHIFT) as one sum, as for the
  // averages
  assign spread_sum = SPREAD_SUM_W'(step_q) + (SPREAD_SUM_W'(spread_q) << SPREAD_SHIFT)
      - SPREAD_SUM_W'(spread_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spread_q <= '0;
    end else if (clear_i || held_i) begin
      spread_q <= '0;
    end else begin
      spread_q <= SPREAD_W'(spread_sum >> SPREAD_SHIFT);
    end
  end

  // Confident vector, always so while the track is lost
  logic [SPREAD_W-1:0] magnitude;
  logic [SCALED_W-1:0] magnitude_scaled;
  logic [SCALED_W-1:0] spread_scaled;
  logic confident;

  assign magnitude = SPREAD_W'(re_magnitude) + SPREAD_W'(im_magnitude);
  assign magnitude_scaled = SCALED_W'(magnitude) << 6;
  assign spread_scaled = SCALED_W'(spread_q) * SCALED_W'(CONFIDENCE);
  assign confident = lost_i || (magnitude_scaled >= spread_scaled);

  // Time since the averages restarted
  logic [SETTLE_W-1:0] settle_q;
  logic settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (clear_i || held_i) begin
      settle_q <= '0;
    end else if (settle_q != SETTLE_END) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = (settle_q == SETTLE_END);

  // Passage through sector 2 from one side to the other
  sector_e previous_q;
  logic side_valid_q;
  logic side_early_q;
  logic armed_q;
  logic on_time_q;
  logic test;
  logic forget;
  logic slide_d;
  logic drop_d;
  logic slide_q;
  logic drop_q;

  // The averages start from zero, whose sector is 1, so the side is taken
  // only once the settled vector has been on time since the last acquire.
  // Otherwise a pull-in from half a symbol off would pass for a slide.
  assign test = armed_q && on_time_q && !held_i && !acquire_i
      && (sector == SECTOR_LATE || sector == SECTOR_EARLY);
  assign slide_d = test && (previous_q == SECTOR_HALF) && side_valid_q
      && (side_early_q != (sector == SECTOR_EARLY));
  assign drop_d = slide_d && (sector == SECTOR_EARLY);

  // A confident vector back on time drops the side of an old excursion
  assign forget = armed_q && on_time_q && !held_i && !acquire_i && confident
      && (sector == SECTOR_ON_TIME);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_q <= SECTOR_ON_TIME;
      side_valid_q <= 1'b0;
      side_early_q <= 1'b0;
      armed_q <= 1'b0;
      on_time_q <= 1'b0;
      slide_q <= 1'b0;
      drop_q <= 1'b0;
    end else if (clear_i) begin
      previous_q <= SECTOR_ON_TIME;
      side_valid_q <= 1'b0;
      side_early_q <= 1'b0;
      armed_q <= 1'b0;
      on_time_q <= 1'b0;
      slide_q <= 1'b0;
      drop_q <= 1'b0;
    end else begin
      previous_q <= sector;
      armed_q <= !acquire_i && (armed_q || locked_i);
      on_time_q <= !acquire_i && (on_time_q
          || (armed_q && !held_i && settled && (sector == SECTOR_ON_TIME)));
      slide_q <= slide_d;
      drop_q <= drop_d;
      if (acquire_i) begin
        side_valid_q <= 1'b0;
        side_early_q <= 1'b0;
      end else if (test && (confident || slide_d)) begin
        side_valid_q <= 1'b1;
        side_early_q <= (sector == SECTOR_EARLY);
      end else if (test && (side_early_q != (sector == SECTOR_EARLY))) begin
        side_valid_q <= 1'b0;
        side_early_q <= 1'b0;
      end else if (forget) begin
        side_valid_q <= 1'b0;
        side_early_q <= 1'b0;
      end
    end
  end

  // The next values let tr register its slip marks right at its ports
  assign slide_o = slide_q;
  assign drop_o = drop_q;
  assign slide_next_o = slide_d;
  assign drop_next_o = drop_d;
  assign armed_o = armed_q;

  if (TREE_W - LOG2_N > VECTOR_W) begin : g_bad_width
    $error("tdr_tr_slide: the beat sums do not fit the vector width");
  end

  `TDR_ASSERT(slide_needs_arming, slide_q |-> $past(armed_q && on_time_q), clk_i, rst_ni)
  `TDR_ASSERT(slides_apart, slide_q |=> !slide_q, clk_i, rst_ni)
  `TDR_ASSERT(side_from_confident, $rose(side_valid_q) |-> $past(confident), clk_i, rst_ni)
  `TDR_ASSERT(spread_zero_after_hold, $past(held_i) |-> spread_q == '0, clk_i, rst_ni)
  `TDR_ASSERT(step_magnitudes, step_d == absolute(change_re_q) + absolute(change_im_q), clk_i,
              rst_ni)
  `TDR_ASSERT(on_time_after_settling, $rose(on_time_q) |-> $past(settled), clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(slide_known, {slide_o, drop_o}, clk_i, rst_ni)

  // tr forms its slip marks a clock ahead from the next values. A clear zeroes
  // the flags whatever the next values were, so that cycle is left out.
  `TDR_ASSERT(slide_from_next, !$past(clear_i) |-> slide_o == $past(slide_next_o), clk_i, rst_ni)
  `TDR_ASSERT(drop_from_next, !$past(clear_i) |-> drop_o == $past(drop_next_o), clk_i, rst_ni)

endmodule
