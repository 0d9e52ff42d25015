// Front end: DC removal, lane skew, Gram-Schmidt and AGC
//
// Every real ADC lane loses a running-mean DC estimate and is shifted by its
// own fractional skew through a cubic Lagrange interpolator. Per
// polarization, Q then loses its projection on I with a coefficient trained
// on the output correlation, and each lane gets its own gain trained on its
// output power. Input power drives the loss-of-signal flag.
module tdr_fe
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic                                        clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic     [fe_clear_copies(SYM_PER_CLK)-1:0] clear_i,
    input  adc_t     [               2*SYM_PER_CLK-1:0] xi_i,
    input  adc_t     [               2*SYM_PER_CLK-1:0] xq_i,
    input  adc_t     [               2*SYM_PER_CLK-1:0] yi_i,
    input  adc_t     [               2*SYM_PER_CLK-1:0] yq_i,
    input  fe_cfg_t                                     cfg_pend_i,
    input  logic                                        cfg_load_i,
    output logic                                        valid_o,
    output smp_t     [               2*SYM_PER_CLK-1:0] x_o,
    output smp_t     [               2*SYM_PER_CLK-1:0] y_o,
    output fe_stat_t                                    stat_o
);

  `include "tdr_assert.svh"

  localparam int SAMPLES = 2 * SYM_PER_CLK;
  localparam int BLOCK_LOG2 = $clog2(SAMPLES);
  localparam int LANES = 4;
  localparam int POLS = 2;
  localparam int LANE_XI = 0;
  localparam int LANE_XQ = 1;
  localparam int LANE_YI = 2;
  localparam int LANE_YQ = 3;

  // Widths
  localparam int DC_W = 18;
  localparam int DC_FRAC = 8;
  localparam int V_W = 11;
  localparam int SKEW_FRAC = 6;
  localparam int WEIGHT_W = 16;
  localparam int SKEW_TAPS = 4;
  localparam int SKEW_PROD_W = V_W + WEIGHT_W;
  localparam int SKEW_PAIR_W = SKEW_PROD_W + 1;
  localparam int R_W = 12;
  localparam int COEF_W = 16;
  localparam int GS_PROD_W = COEF_W + R_W;
  localparam int GAIN_W = 16;
  localparam int GAIN_PROD_W = R_W + GAIN_W + 1;
  localparam int SQUARE_W = 2 * SMP_W;
  localparam int VSQUARE_W = 2 * V_W - 1;
  localparam int STAT_W = 20;
  localparam int DC_SUM_W = ADC_W + BLOCK_LOG2;
  localparam int SQUARE_SUM_W = SQUARE_W + BLOCK_LOG2;
  localparam int VSQUARE_SUM_W = VSQUARE_W + BLOCK_LOG2;
  localparam int POWER_SUM_W = VSQUARE_SUM_W + 2;
  localparam int HOLD_W = 16;

  // Window reach of the skew interpolator into the neighbouring blocks
  localparam int REACH_BEFORE = 3;
  localparam int REACH_AFTER = 4;
  localparam int WINDOW = REACH_BEFORE + SAMPLES + REACH_AFTER;

  localparam int Q14_HALF = 8192;
  localparam int Q14_SHIFT = 14;
  localparam int GS_SHIFT = 6;
  localparam int GAIN_ONE = 4096;
  localparam int GROUP = FE_GROUP;
  localparam int GROUPS = SAMPLES / GROUP;

  localparam fe_cfg_t CFG_RESET = '{
      dc_shift: 4'd8,
      skew_xi: 8'sd0,
      skew_xq: 8'sd0,
      skew_yi: 8'sd0,
      skew_yq: 8'sd0,
      agc_target: 16'd16384,
      agc_shift: 4'd9,
      los_threshold: 16'd16,
      los_hold: 16'd256
  };

  typedef logic signed [V_W-1:0] v_t;
  typedef logic signed [R_W-1:0] r_t;
  typedef logic signed [7:0] skew_t;
  typedef logic signed [DC_W-1:0] dc_t;
  typedef logic signed [DC_SUM_W-1:0] dc_sum_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic signed [SKEW_PROD_W-1:0] skew_product_t;
  typedef logic signed [SKEW_PAIR_W-1:0] skew_pair_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [GS_PROD_W-1:0] projection_t;
  typedef logic signed [GAIN_PROD_W-1:0] gained_t;
  typedef logic signed [SMP_W-1:0] sample_t;
  typedef logic signed [SQUARE_W-1:0] square_t;
  typedef logic signed [SQUARE_SUM_W-1:0] square_sum_t;
  typedef logic signed [STAT_W-1:0] stat_t;
  typedef logic signed [VSQUARE_W-1:0] vsquare_t;
  typedef logic signed [VSQUARE_SUM_W-1:0] vsquare_sum_t;

  function automatic r_t sat_r(logic signed [SKEW_PAIR_W:0] value);
    if (value > (SKEW_PAIR_W + 1)'((1 << (R_W - 1)) - 1)) begin
      return r_t'((1 << (R_W - 1)) - 1);
    end else if (value < -(SKEW_PAIR_W + 1)'(1 << (R_W - 1))) begin
      return r_t'(-(1 << (R_W - 1)));
    end
    return r_t'(value);
  endfunction

  function automatic logic signed [SMP_W-1:0] sat_smp(logic signed [GAIN_PROD_W-2:0] value);
    if (value > (GAIN_PROD_W - 1)'((1 << (SMP_W - 1)) - 1)) begin
      return SMP_W'((1 << (SMP_W - 1)) - 1);
    end else if (value < -(GAIN_PROD_W - 1)'(1 << (SMP_W - 1))) begin
      return SMP_W'(-(1 << (SMP_W - 1)));
    end
    return SMP_W'(value);
  endfunction

  // Active settings, kept through a clear
  fe_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CFG_RESET;
    end else if (cfg_load_i) begin
      cfg_q <= cfg_pend_i;
    end
  end

  skew_t [LANES-1:0] skew;
  assign skew = {cfg_q.skew_yq, cfg_q.skew_yi, cfg_q.skew_xq, cfg_q.skew_xi};

  // Clears. One net could not reach every register in the clock of the
  // clear, so the registers of sample j take the copy of its group, and the
  // loop and status registers take the copy of group 0.
  logic [SAMPLES-1:0] clear_sample;
  logic clear_control;

  for (genvar j = 0; j < SAMPLES; j++) begin : g_clear
    assign clear_sample[j] = clear_i[j/GROUP];
  end

  assign clear_control = clear_i[0];

  // Stage 1: input register
  adc_t [LANES-1:0][SAMPLES-1:0] raw_d;
  adc_t [LANES-1:0][SAMPLES-1:0] raw_q;

  assign raw_d = {yq_i, yi_i, xq_i, xi_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        for (int j = 0; j < SAMPLES; j++) begin
          raw_q[l][j] <= clear_sample[j] ? '0 : raw_d[l][j];
        end
      end
    end
  end

  // DC estimate per lane
  dc_sum_t [LANES-1:0] dc_sum;
  dc_t [LANES-1:0] dc_d;
  dc_t [LANES-1:0] dc_q;

  for (genvar l = 0; l < LANES; l++) begin : g_dc
    logic signed [DC_W-1:0] mean;
    logic signed [  DC_W:0] error;

    // The sum keeps its own copy of the input register
    tdr_sum_tree #(
        .COUNT(SAMPLES),
        .IN_W(ADC_W),
        .FIRST_LEVELS(2),
        .CLEARS(GROUPS)
    ) u_dc_sum (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i),
        .data_i (raw_d[l]),
        .sum_o  (dc_sum[l])
    );

    assign mean = DC_W'(dc_sum[l]) <<< (DC_FRAC - BLOCK_LOG2);
    assign error = (DC_W + 1)'(mean) - (DC_W + 1)'(dc_q[l]);
    assign dc_d[l] = dc_q[l] + DC_W'(error >>> cfg_q.dc_shift);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_q <= '0;
    end else if (clear_control) begin
      dc_q <= '0;
    end else begin
      dc_q <= dc_d;
    end
  end

  // Stage 2: DC removal in Q2
  v_t [LANES-1:0][SAMPLES-1:0] v_d;
  v_t [LANES-1:0][SAMPLES-1:0] v_q;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < SAMPLES; j++) begin
        v_d[l][j] = V_W'((V_W + 1)'(raw_q[l][j]) * 4 - (V_W + 1)'((dc_q[l] + DC_W'(32)) >>> 6));
      end
    end
  end

  // Stage 3: hold the block and keep the tail of the one before
  v_t [LANES-1:0][SAMPLES-1:0] hold_q;
  v_t [LANES-1:0][REACH_BEFORE-1:0] tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_q <= '0;
      hold_q <= '0;
      tail_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        for (int j = 0; j < SAMPLES; j++) begin
          v_q[l][j] <= clear_sample[j] ? '0 : v_d[l][j];
          hold_q[l][j] <= clear_sample[j] ? '0 : v_q[l][j];
        end
        for (int k = 0; k < REACH_BEFORE; k++) begin
          tail_q[l][k] <= clear_sample[SAMPLES-REACH_BEFORE+k] ? '0 :
              hold_q[l][SAMPLES-REACH_BEFORE+k];
        end
      end
    end
  end

  // Stage 4: skew taps and weights
  v_t [LANES-1:0][WINDOW-1:0] window;
  v_t [LANES-1:0][SAMPLES-1:0][SKEW_TAPS-1:0] tap_d;
  v_t [LANES-1:0][SAMPLES-1:0][SKEW_TAPS-1:0] tap_q;
  weight_t [LANES-1:0][SKEW_TAPS-1:0] weight_d;
  weight_t [LANES-1:0][GROUPS-1:0][SKEW_TAPS-1:0] weight_q;

  for (genvar l = 0; l < LANES; l++) begin : g_skew
    logic signed [8:0] advance;
    logic signed [2:0] base;

    assign advance = -9'(skew[l]);
    assign base = 3'(advance >>> SKEW_FRAC);

    tdr_fe_lagrange #(
        .FRAC_BITS(SKEW_FRAC),
        .WEIGHT_W(WEIGHT_W),
        .REGISTER_OUTPUT(1'b0)
    ) u_weight (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .clear_i (clear_control),
        .frac_i  (advance[SKEW_FRAC-1:0]),
        .weight_o(weight_d[l])
    );

    assign window[l] = {v_q[l][REACH_AFTER-1:0], hold_q[l], tail_q[l]};

    // Window index of tap i for output j is j + base + i + 2
    always_comb begin
      for (int j = 0; j < SAMPLES; j++) begin
        for (int i = 0; i < SKEW_TAPS; i++) begin
          case (base)
            -3'sd2:  tap_d[l][j][i] = window[l][j+i];
            -3'sd1:  tap_d[l][j][i] = window[l][j+i+1];
            3'sd1:   tap_d[l][j][i] = window[l][j+i+3];
            3'sd2:   tap_d[l][j][i] = window[l][j+i+4];
            default: tap_d[l][j][i] = window[l][j+i+2];
          endcase
        end
      end
    end
  end

  // Each copy of the weights feeds its own group of multipliers to keep the
  // fanout low
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        for (int g = 0; g < GROUPS; g++) begin
          weight_q[l][g] <= clear_i[g] ? '0 : weight_d[l];
        end
      end
    end
  end

  // Stages 5 to 7: interpolation
  skew_product_t [LANES-1:0][SAMPLES-1:0][SKEW_TAPS-1:0] product_q;
  skew_pair_t [LANES-1:0][SAMPLES-1:0][1:0] pair_q;
  r_t [LANES-1:0][SAMPLES-1:0] r_d;
  r_t [LANES-1:0][SAMPLES-1:0] r_q;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < SAMPLES; j++) begin
        r_d[l][j] = sat_r(((SKEW_PAIR_W + 1)'(pair_q[l][j][0]) + (SKEW_PAIR_W + 1)'(pair_q[l][j][1])
                          + (SKEW_PAIR_W + 1)'(Q14_HALF)) >>> Q14_SHIFT);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < LANES; l++) begin
        for (int j = 0; j < SAMPLES; j++) begin
          tap_q[l][j] <= '0;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        for (int j = 0; j < SAMPLES; j++) begin
          product_q[l][j] <= '0;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        for (int j = 0; j < SAMPLES; j++) begin
          pair_q[l][j] <= '0;
        end
      end
      r_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        for (int j = 0; j < SAMPLES; j++) begin
          if (clear_sample[j]) begin
            tap_q[l][j] <= '0;
            product_q[l][j] <= '0;
            pair_q[l][j] <= '0;
            r_q[l][j] <= '0;
          end else begin
            tap_q[l][j] <= tap_d[l][j];
            for (int i = 0; i < SKEW_TAPS; i++) begin
              product_q[l][j][i] <=
                  SKEW_PROD_W'(tap_q[l][j][i]) * SKEW_PROD_W'(weight_q[l][j/GROUP][i]);
            end
            pair_q[l][j][0] <= SKEW_PAIR_W'(product_q[l][j][0]) + SKEW_PAIR_W'(product_q[l][j][1]);
            pair_q[l][j][1] <= SKEW_PAIR_W'(product_q[l][j][2]) + SKEW_PAIR_W'(product_q[l][j][3]);
            r_q[l][j] <= r_d[l][j];
          end
        end
      end
    end
  end

  // Stages 8 and 9: Gram-Schmidt
  coef_t [POLS-1:0] coef_q;

  // Each group of samples multiplies by its own copy of the coefficient,
  // written with coef_q, because one register could not drive all 2N
  // multipliers in a clock. The attribute stops synthesis from joining the
  // copies.
  (* keep *) coef_t [GROUPS-1:0][POLS-1:0] coef_group_q;

  projection_t [POLS-1:0][SAMPLES-1:0] projection_q;
  r_t [LANES-1:0][SAMPLES-1:0] r_hold_q;
  r_t [LANES-1:0][SAMPLES-1:0] gs_d;
  r_t [LANES-1:0][SAMPLES-1:0] gs_q;

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < SAMPLES; j++) begin
        gs_d[2*p][j] = r_hold_q[2*p][j];
        gs_d[2*p+1][j] = sat_r((SKEW_PAIR_W + 1)'(r_hold_q[2*p+1][j])
                               - ((SKEW_PAIR_W + 1)'(projection_q[p][j]) + (SKEW_PAIR_W + 1)'(Q14_HALF)
                                  >>> Q14_SHIFT));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      projection_q <= '0;
      r_hold_q <= '0;
      gs_q <= '0;
    end else begin
      for (int j = 0; j < SAMPLES; j++) begin
        if (clear_sample[j]) begin
          for (int p = 0; p < POLS; p++) begin
            projection_q[p][j] <= '0;
          end
          for (int l = 0; l < LANES; l++) begin
            r_hold_q[l][j] <= '0;
            gs_q[l][j] <= '0;
          end
        end else begin
          for (int p = 0; p < POLS; p++) begin
            projection_q[p][j] <= GS_PROD_W'(coef_group_q[j/GROUP][p]) * GS_PROD_W'(r_q[2*p][j]);
          end
          for (int l = 0; l < LANES; l++) begin
            r_hold_q[l][j] <= r_q[l][j];
            gs_q[l][j] <= gs_d[l][j];
          end
        end
      end
    end
  end

  // Stages 10 and 11: gain
  logic [LANES-1:0][GAIN_W-1:0] gain_q;

  // The gains have multiplier copies for each group of samples, like the
  // coefficient
  (* keep *) logic [GROUPS-1:0][LANES-1:0][GAIN_W-1:0] gain_group_q;

  gained_t [LANES-1:0][SAMPLES-1:0] gained_q;
  sample_t [LANES-1:0][SAMPLES-1:0] out_d;
  sample_t [LANES-1:0][SAMPLES-1:0] out_q;

  // The output ports read a copy of the output register of their own,
  // because out_q also feeds the power and correlation products. The
  // attribute stops synthesis from joining the two equal registers.
  (* keep *) sample_t [LANES-1:0][SAMPLES-1:0] out_port_q;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < SAMPLES; j++) begin
        out_d[l][j] =
            sat_smp((GAIN_PROD_W - 1)'((gained_q[l][j] + GAIN_PROD_W'(Q14_HALF)) >>> Q14_SHIFT));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < LANES; l++) begin
        for (int j = 0; j < SAMPLES; j++) begin
          gained_q[l][j] <= '0;
        end
      end
      out_q <= '0;
      out_port_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        for (int j = 0; j < SAMPLES; j++) begin
          if (clear_sample[j]) begin
            gained_q[l][j] <= '0;
            out_q[l][j] <= '0;
            out_port_q[l][j] <= '0;
          end else begin
            gained_q[l][j] <= GAIN_PROD_W'(gs_q[l][j]) * $signed({1'b0, gain_group_q[j/GROUP][l]});
            out_q[l][j] <= out_d[l][j];
            out_port_q[l][j] <= out_d[l][j];
          end
        end
      end
    end
  end

  for (genvar j = 0; j < SAMPLES; j++) begin : g_out
    assign x_o[j].re = out_port_q[LANE_XI][j];
    assign x_o[j].im = out_port_q[LANE_XQ][j];
    assign y_o[j].re = out_port_q[LANE_YI][j];
    assign y_o[j].im = out_port_q[LANE_YQ][j];
  end

  // Output power and correlation, with the product registers in the sums
  square_t [LANES-1:0][SAMPLES-1:0] square_d;
  square_t [POLS-1:0][SAMPLES-1:0] cross_d;
  square_sum_t [LANES-1:0] square_sum;
  square_sum_t [POLS-1:0] cross_sum;

  always_comb begin
    for (int j = 0; j < SAMPLES; j++) begin
      for (int l = 0; l < LANES; l++) begin
        square_d[l][j] = SQUARE_W'(out_q[l][j]) * SQUARE_W'(out_q[l][j]);
      end
      for (int p = 0; p < POLS; p++) begin
        cross_d[p][j] = SQUARE_W'(out_q[2*p][j]) * SQUARE_W'(out_q[2*p+1][j]);
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_power_out
    tdr_sum_tree #(
        .COUNT(SAMPLES),
        .IN_W(SQUARE_W),
        .FIRST_LEVELS(2),
        .CLEARS(GROUPS)
    ) u_sum (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i),
        .data_i (square_d[l]),
        .sum_o  (square_sum[l])
    );
  end

  for (genvar p = 0; p < POLS; p++) begin : g_cross
    tdr_sum_tree #(
        .COUNT(SAMPLES),
        .IN_W(SQUARE_W),
        .FIRST_LEVELS(2),
        .CLEARS(GROUPS)
    ) u_sum (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i),
        .data_i (cross_d[p]),
        .sum_o  (cross_sum[p])
    );
  end

  // Valid mark, raised when beat 0 after a reset or clear leaves
  localparam int LATENCY = fe_latency(SYM_PER_CLK);
  localparam int FILL_W = $clog2(LATENCY + 1);

  logic [FILL_W-1:0] fill_q;
  logic valid_q;

  // The port reads a copy of the mark of its own, because valid_q also drives
  // the fill count and the loop marks. The attribute stops synthesis from
  // joining the two equal registers.
  (* keep *) logic valid_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      valid_q <= 1'b0;
      valid_port_q <= 1'b0;
    end else if (clear_control) begin
      fill_q <= '0;
      valid_q <= 1'b0;
      valid_port_q <= 1'b0;
    end else if (!valid_q) begin
      fill_q <= fill_q + FILL_W'(1);
      valid_q <= (fill_q == FILL_W'(LATENCY - 1));
      valid_port_q <= (fill_q == FILL_W'(LATENCY - 1));
    end
  end

  assign valid_o = valid_port_q;

  // AGC and orthogonalization updates. The gains hold while the input is
  // below the loss-of-signal threshold after a signal was seen, so an outage
  // does not wind them up.
  localparam int MARK_DELAY = 6;

  logic gain_hold;
  logic [MARK_DELAY-1:0] loop_mark_q;
  logic preset_valid;
  logic [GAIN_W-1:0] preset_gain;
  stat_t [LANES-1:0] power_error_q;
  stat_t [POLS-1:0] correlation_q;
  logic [LANES-1:0][GAIN_W-1:0] gain_d;
  coef_t [POLS-1:0] coef_d;

  // The status port reads a copy of the gains of its own, written with gain_q
  // in every clock, because gain_q also drives the gain update. The attribute
  // stops synthesis from joining the two equal registers.
  (* keep *) logic [LANES-1:0][GAIN_W-1:0] gain_status_q;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [STAT_W+1:0] next_gain;
      next_gain = (STAT_W + 2)'($signed({1'b0, gain_q[l]})) +
          (STAT_W + 2)'(power_error_q[l] >>> cfg_q.agc_shift);
      if (next_gain < 0) begin
        gain_d[l] = '0;
      end else if (next_gain > (STAT_W + 2)'((1 << GAIN_W) - 1)) begin
        gain_d[l] = '1;
      end else begin
        gain_d[l] = GAIN_W'(next_gain);
      end
    end
    for (int p = 0; p < POLS; p++) begin
      logic signed [COEF_W:0] next_coef;
      next_coef = (COEF_W + 1)'(coef_q[p]) + (COEF_W + 1)'(correlation_q[p] >>> GS_SHIFT);
      if (next_coef > (COEF_W + 1)'((1 << (COEF_W - 1)) - 1)) begin
        coef_d[p] = COEF_W'((1 << (COEF_W - 1)) - 1);
      end else if (next_coef < -(COEF_W + 1)'(1 << (COEF_W - 1))) begin
        coef_d[p] = COEF_W'(-(1 << (COEF_W - 1)));
      end else begin
        coef_d[p] = COEF_W'(next_coef);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_error_q <= '0;
      correlation_q <= '0;
      gain_q <= {LANES{GAIN_W'(GAIN_ONE)}};
      gain_status_q <= {LANES{GAIN_W'(GAIN_ONE)}};
      coef_q <= '0;
    end else if (clear_control) begin
      power_error_q <= '0;
      correlation_q <= '0;
      gain_q <= {LANES{GAIN_W'(GAIN_ONE)}};
      gain_status_q <= {LANES{GAIN_W'(GAIN_ONE)}};
      coef_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        power_error_q[l] <= STAT_W'($signed({1'b0, cfg_q.agc_target})) -
            STAT_W'(square_sum[l] >>> BLOCK_LOG2);
      end
      for (int p = 0; p < POLS; p++) begin
        correlation_q[p] <= STAT_W'(cross_sum[p] >>> BLOCK_LOG2);
      end
      if (preset_valid) begin
        gain_q <= {LANES{preset_gain}};
        gain_status_q <= {LANES{preset_gain}};
      end else if (loop_mark_q[MARK_DELAY-1] && !gain_hold) begin
        gain_q <= gain_d;
        gain_status_q <= gain_d;
      end
      if (loop_mark_q[MARK_DELAY-1]) begin
        coef_q <= coef_d;
      end
    end
  end

  // Multiplier copies, each cleared with its group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_group_q <= {(GROUPS * LANES) {GAIN_W'(GAIN_ONE)}};
      coef_group_q <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if (clear_i[g]) begin
          gain_group_q[g] <= {LANES{GAIN_W'(GAIN_ONE)}};
          coef_group_q[g] <= '0;
        end else begin
          if (preset_valid) begin
            gain_group_q[g] <= {LANES{preset_gain}};
          end else if (loop_mark_q[MARK_DELAY-1] && !gain_hold) begin
            gain_group_q[g] <= gain_d;
          end
          if (loop_mark_q[MARK_DELAY-1]) begin
            coef_group_q[g] <= coef_d;
          end
        end
      end
    end
  end

  // Valid mark of the output beat whose sums the loops take, so the zero
  // beats of a cleared pipeline never train them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_mark_q <= '0;
    end else if (clear_control) begin
      loop_mark_q <= '0;
    end else begin
      loop_mark_q <= {loop_mark_q[MARK_DELAY-2:0], valid_q};
    end
  end

  // Input power, with the square registers in the sums
  vsquare_t [LANES-1:0][SAMPLES-1:0] vsquare_d;
  vsquare_sum_t [LANES-1:0] vsquare_sum;
  logic signed [POWER_SUM_W-1:0] power_total_q;
  logic signed [POWER_SUM_W-1:0] power_scaled;
  logic [15:0] power_d;
  logic [15:0] power_q;

  // The status port reads a copy of the power of its own, because power_q
  // also drives the loss-of-signal compares. The attribute stops synthesis
  // from joining the two equal registers.
  (* keep *) logic [15:0] power_status_q;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < SAMPLES; j++) begin
        vsquare_d[l][j] = VSQUARE_W'(v_q[l][j]) * VSQUARE_W'(v_q[l][j]);
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_power_in
    tdr_sum_tree #(
        .COUNT(SAMPLES),
        .IN_W(VSQUARE_W),
        .FIRST_LEVELS(2),
        .CLEARS(GROUPS)
    ) u_sum (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i),
        .data_i (vsquare_d[l]),
        .sum_o  (vsquare_sum[l])
    );
  end

  assign power_scaled = power_total_q >>> (BLOCK_LOG2 + 6);
  assign power_d = (power_scaled > POWER_SUM_W'(16'hffff)) ? 16'hffff : 16'(power_scaled);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_total_q <= '0;
      power_q <= '0;
      power_status_q <= '0;
    end else if (clear_control) begin
      power_total_q <= '0;
      power_q <= '0;
      power_status_q <= '0;
    end else begin
      power_total_q <= POWER_SUM_W'(vsquare_sum[0]) + POWER_SUM_W'(vsquare_sum[1])
          + POWER_SUM_W'(vsquare_sum[2]) + POWER_SUM_W'(vsquare_sum[3]);
      power_q <= power_d;
      power_status_q <= power_d;
    end
  end

  // Loss of signal
  logic below;
  logic [HOLD_W:0] count_next;
  logic [HOLD_W-1:0] count_d;
  logic [HOLD_W-1:0] count_q;
  logic los_q;
  logic los_below_q;
  logic live_q;
  logic seen;

  // A threshold of 0 is never crossed, and the cleared pipeline's zero
  // beats must not count as a signal
  assign below = power_q < cfg_q.los_threshold;
  assign seen = !below && (power_q != '0);
  assign gain_hold = below && live_q;
  assign count_next = (HOLD_W + 1)'(count_q) + 1'b1;
  assign count_d = count_next[HOLD_W] ? '1 : count_next[HOLD_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      los_q <= 1'b0;
      los_below_q <= 1'b0;
      live_q <= 1'b0;
    end else if (clear_control) begin
      count_q <= '0;
      los_q <= 1'b0;
      los_below_q <= 1'b0;
      live_q <= 1'b0;
    end else begin
      if (seen) begin
        live_q <= 1'b1;
      end
      count_q <= below ? count_d : '0;
      los_q <= below && (count_d >= cfg_q.los_hold);
      los_below_q <= below;
    end
  end

  // One-time gain preset once a signal is first seen. The preset keeps its
  // own copy of power_q, so it takes the power a clock early.
  tdr_fe_preset #(
      .POWER_W(16),
      .GAIN_W (GAIN_W)
  ) u_preset (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_control),
      .start_i (!live_q && seen),
      .power_i (power_d),
      .target_i(cfg_q.agc_target),
      .valid_o (preset_valid),
      .gain_o  (preset_gain)
  );

  assign stat_o = '{
          los: los_q,
          power: power_status_q,
          gain_xi: gain_status_q[LANE_XI],
          gain_xq: gain_status_q[LANE_XQ],
          gain_yi: gain_status_q[LANE_YI],
          gain_yq: gain_status_q[LANE_YQ]
      };

  // Invariants
  `TDR_ASSERT_NEVER(dc_in_range, (dc_q[0] < -DC_W'(32768)) || (dc_q[0] > DC_W'(32512)), clk_i,
                    rst_ni)
  `TDR_ASSERT_NEVER(los_only_below, los_q && !los_below_q, clk_i, rst_ni)
  `TDR_ASSERT(zero_never_live, !live_q && (power_q == '0) && !clear_control |=> !live_q, clk_i,
              rst_ni)
  `TDR_ASSERT(gains_wait_for_mark,
              !loop_mark_q[MARK_DELAY-1] && !preset_valid && !clear_control |=> $stable(gain_q),
              clk_i, rst_ni)
  `TDR_ASSERT_NEVER(clear_copies, clear_i != {GROUPS{clear_control}}, clk_i, rst_ni)
  `TDR_ASSERT_NEVER(gain_status_copy, gain_status_q != gain_q, clk_i, rst_ni)
  `TDR_ASSERT_NEVER(gain_group_copy, gain_group_q != {GROUPS{gain_q}}, clk_i, rst_ni)
  `TDR_ASSERT_NEVER(coef_group_copy, coef_group_q != {GROUPS{coef_q}}, clk_i, rst_ni)
  `TDR_ASSERT_NEVER(out_port_copy, out_port_q != out_q, clk_i, rst_ni)
  `TDR_ASSERT_NEVER(power_status_copy, power_status_q != power_q, clk_i, rst_ni)
  `TDR_ASSERT_NEVER(valid_port_copy, valid_port_q != valid_q, clk_i, rst_ni)
  `TDR_ASSERT(fill_in_range, fill_q <= FILL_W'(LATENCY), clk_i, rst_ni)
  `TDR_ASSERT(valid_after_fill, valid_q == (fill_q == FILL_W'(LATENCY)), clk_i, rst_ni)
  `TDR_ASSERT(clear_drops_valid, clear_control |=> !valid_o, clk_i, rst_ni)
  `TDR_ASSERT(valid_held, (valid_o && !clear_control) |=> valid_o, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(valid_known, valid_o, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(x_known, x_o, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(y_known, y_o, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(stat_known, stat_o, clk_i, rst_ni)

endmodule
