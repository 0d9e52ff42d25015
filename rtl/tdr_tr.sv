// Timing recovery: Farrow interpolator, Gardner PI loop and synthesizer word
//
// The Farrow reads each beat at the phase tau, and a Gardner detector on its
// own output moves tau by the proportional step, so the fast loop closes
// inside this unit. The integral step and a slow recentring term on tau
// drive the synthesizer word, and the part the word cannot reach steps tau.
// A wrap of tau past the three-sample window moves the read position by one
// symbol and is a slip at lane 0 of the beat that first uses it. A slide of
// the sampling phase through a symbol without a wrap is found on the output,
// reported the same way, and kicks the integrator; track_lost says so.
// A Smith predictor leads tau by the phase of the words still inside cdc, and
// the loop and lock act only on beats that arrive marked valid.
module tdr_tr
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic                         clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         clear_i,
    input  logic                         acquire_i,
    input  logic                         los_i,
    input  logic                         valid_i,
    input  smp_t     [2*SYM_PER_CLK-1:0] x_i,
    input  smp_t     [2*SYM_PER_CLK-1:0] y_i,
    input  tr_cfg_t                      cfg_pend_i,
    input  logic                         cfg_load_i,
    output logic                         valid_o,
    output smp_t     [2*SYM_PER_CLK-1:0] x_o,
    output smp_t     [2*SYM_PER_CLK-1:0] y_o,
    output logic     [  SYM_PER_CLK-1:0] erase_o,
    output slip_t                        slip_o,
    output logic     [      SYNTH_W-1:0] synth_word_o,
    output tr_stat_t                     stat_o
);

  `include "tdr_assert.svh"

  localparam int N = SYM_PER_CLK;
  localparam int SAMPLES = 2 * N;
  localparam int LOG2_N = $clog2(N);
  localparam int PARTS = 4;
  localparam int PART_X_RE = 0;
  localparam int PART_X_IM = 1;
  localparam int PART_Y_RE = 2;
  localparam int PART_Y_IM = 3;

  // Loop widths and constants
  localparam int TAU_W = TR_PHASE_W;
  localparam int TAU_FRAC = 18;
  localparam int ERROR_W = 24;
  localparam int PSTEP_W = 18;
  localparam int PSTEP_LIMIT = 65536;
  localparam int ISTEP_W = 48;
  localparam int ISTEP_LEFT = 24;
  localparam int KC_LEFT = 16;
  localparam int KC_W = TAU_W + KC_LEFT;
  localparam int ACC_FRAC = 16;
  localparam int ACC_W = ACC_FRAC + SYNTH_W + 1;
  localparam int OVER_W = ACC_W - ACC_FRAC;
  localparam int FSTEP_SHIFT = 13;
  localparam int FSTEP_W = 18;
  localparam int STEP_W = PSTEP_W + 1;
  localparam logic signed [FSTEP_W-1:0] FSTEP_LIMIT = FSTEP_W'(1 << (10 + LOG2_N));
  localparam int AVG_SHIFT = 4;
  localparam int AVG_SUM_W = ERROR_W + AVG_SHIFT + 1;
  localparam int LOCK_ENTER = 4096;
  localparam int LOCK_LEAVE = 8192;
  localparam int LOCK_BEATS = 32;
  localparam int LOCK_COUNT_W = 6;
  localparam int LOST_CYCLES = 64;
  localparam int LOST_COUNT_W = $clog2(LOST_CYCLES);
  localparam int KICK_SHIFT = 40 - LOG2_N;
  localparam int FARROW_DEPTH = 4;
  localparam int GARDNER_DEPTH = 2;
  localparam int TREE_DEPTH = 4;
  localparam int STEP_DEPTH = 2;
  localparam int SLIP_DEPTH = 5;
  localparam int LEAD_W = 17;
  localparam int LEAD_LIMIT = 1 << (LEAD_W - 2);
  localparam int OUT_STAGE = tr_latency(N);
  localparam int INPUT_DEPTH = 2;
  localparam int LOOP_STAGE = INPUT_DEPTH + FARROW_DEPTH + GARDNER_DEPTH + TREE_DEPTH;
  localparam int LOCK_STAGE = LOOP_STAGE + 1;
  localparam int FIRST_VALID = fe_latency(N) + cdc_latency(N) + 1;
  localparam int FIRST_COUNT_W = $clog2(FIRST_VALID + 1);
  localparam int PRESET_CYCLES = 48;
  localparam int HOLD_CYCLES = PRESET_CYCLES + TR_LOOP_DELAY - 2;
  localparam int HOLD_COUNT_W = $clog2(HOLD_CYCLES + 1);
  localparam int HOLD_LEFT_AT_PRESET = HOLD_CYCLES - PRESET_CYCLES + 1;
  localparam int BOOST_CYCLES = 512;
  localparam int BOOST_COUNT_W = $clog2(BOOST_CYCLES + 1);
  localparam int SHIFT_W = 5;

  // The window is a sample wider than the wrap. A wrapped tau lands a quarter
  // to half a sample from mid-window, so the next wrap is a sample away.
  localparam logic signed [TAU_W-1:0] WINDOW_HIGH = TAU_W'(3 << (TAU_FRAC - 1));
  localparam logic signed [TAU_W-1:0] WINDOW_LOW = -TAU_W'(3 << (TAU_FRAC - 1));
  localparam logic signed [TAU_W:0] WINDOW_SPAN = (TAU_W + 1)'(2 << TAU_FRAC);
  localparam logic signed [TAU_W-1:0] LANDING_NEAR = TAU_W'(PSTEP_LIMIT - LEAD_LIMIT);
  localparam logic signed [TAU_W-1:0] LANDING_FAR = TAU_W'(1 << (TAU_FRAC - 1));
  localparam logic [SYNTH_W-1:0] WORD_NOMINAL = SYNTH_W'(1 << (SYNTH_W - 1));
  localparam logic signed [OVER_W-1:0] WORD_TOP = OVER_W'((1 << (SYNTH_W - 1)) - 1);
  localparam logic signed [OVER_W-1:0] WORD_BOTTOM = -OVER_W'(1 << (SYNTH_W - 1));
  localparam logic signed [ACC_W-1:0] ACC_MAX = ACC_W'((64'sd1 <<< (ACC_W - 1)) - 64'sd1);
  localparam logic signed [ACC_W-1:0] ACC_MIN = ACC_W'(-(64'sd1 <<< (ACC_W - 1)));

  localparam tr_cfg_t CFG_RESET = '{
      kp_shift: 5'd2,
      ki_shift: 5'(4 + LOG2_N),
      kc_shift: 5'(3 + LOG2_N),
      preset_enable: 1'b1
  };

  typedef logic signed [SMP_W-1:0] sample_t;
  typedef sample_t [PARTS-1:0][SAMPLES-1:0] block_t;

  // Active settings, kept through a clear
  tr_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CFG_RESET;
    end else if (cfg_load_i) begin
      cfg_q <= cfg_pend_i;
    end
  end

  // After a clear, cdc still holds beats from before fe's restart, with
  // whatever marks they had. No beat counts before the first one that can
  // hold only samples taken after the restart, so the valid beats form one
  // run wherever the clear falls.
  logic [FIRST_COUNT_W-1:0] first_count_q;
  logic beat_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_count_q <= '0;
    end else if (clear_i) begin
      first_count_q <= '0;
    end else if (first_count_q != FIRST_COUNT_W'(FIRST_VALID)) begin
      first_count_q <= first_count_q + 1'b1;
    end
  end

  assign beat_valid = valid_i && (first_count_q == FIRST_COUNT_W'(FIRST_VALID));

  // Stage 1: input register, zeros for an invalid beat
  block_t in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
    end else if (clear_i || !beat_valid) begin
      in_q <= '0;
    end else begin
      for (int j = 0; j < SAMPLES; j++) begin
        in_q[PART_X_RE][j] <= x_i[j].re;
        in_q[PART_X_IM][j] <= x_i[j].im;
        in_q[PART_Y_RE][j] <= y_i[j].re;
        in_q[PART_Y_IM][j] <= y_i[j].im;
      end
    end
  end

  // Valid marks travel with the beats
  logic [LOCK_STAGE-1:0] mark_q;
  logic loop_valid;
  logic lock_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else if (clear_i) begin
      mark_q <= '0;
    end else begin
      mark_q <= {mark_q[LOCK_STAGE-2:0], beat_valid};
    end
  end

  assign loop_valid = mark_q[LOOP_STAGE-1];
  assign lock_valid = mark_q[LOCK_STAGE-1];
  assign valid_o = mark_q[OUT_STAGE-1];

  // An invalid beat leaves the interpolator as zeros, for the ports and for
  // the detectors, which read its last samples with the next beat. The flag
  // into the Farrow is a flop of its own, the complement of the mark it
  // follows, which the attribute keeps apart.
  logic out_zero;
  (* keep *)logic farrow_zero_q;

  assign out_zero = !mark_q[OUT_STAGE-2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      farrow_zero_q <= 1'b1;
    end else if (clear_i) begin
      farrow_zero_q <= 1'b1;
    end else begin
      farrow_zero_q <= !mark_q[OUT_STAGE-3];
    end
  end

  // Stages 2 to 6: interpolation at the current phase
  logic signed [TAU_W-1:0] tau_q;
  block_t farrow_out;
  block_t farrow_round;

  tdr_tr_farrow #(
      .SYM_PER_CLK(N),
      .PARTS      (PARTS),
      .TAU_W      (TAU_W)
  ) u_farrow (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .zero_i (farrow_zero_q),
      .block_i(in_q),
      .tau_i  (tau_q),
      .block_o(farrow_out),
      .round_o(farrow_round)
  );

  // The data ports take a copy of the Farrow output register of their own,
  // off the detectors' multipliers. It sits here rather than in the Farrow,
  // because synthesis keeps the Farrow whole and would time its border
  // between the flop and the port. The attribute keeps the two apart.
  (* keep *) block_t port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_q <= '0;
    end else if (clear_i || out_zero) begin
      port_q <= '0;
    end else begin
      port_q <= farrow_round;
    end
  end

  // Slip flags travel with the beat that first uses the wrapped phase
  logic tau_insert_q;
  logic tau_drop_q;
  logic [SLIP_DEPTH-1:0] insert_q;
  logic [SLIP_DEPTH-1:0] drop_q;
  logic out_insert;
  logic out_drop;
  logic gardner_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_q <= '0;
      drop_q   <= '0;
    end else if (clear_i) begin
      insert_q <= '0;
      drop_q   <= '0;
    end else begin
      insert_q <= {insert_q[SLIP_DEPTH-2:0], tau_insert_q};
      drop_q   <= {drop_q[SLIP_DEPTH-2:0], tau_drop_q};
    end
  end

  // Phase of the beat on the outputs, for the sampling instant readout. The
  // last stage is the readout itself, zero unless the beat is valid.
  logic [FARROW_DEPTH-2:0][TAU_W-1:0] phase_q;
  logic [TAU_W-1:0] phase_report_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      phase_report_q <= '0;
    end else if (clear_i) begin
      phase_q <= '0;
      phase_report_q <= '0;
    end else begin
      phase_q <= {phase_q[FARROW_DEPTH-3:0], tau_q};
      phase_report_q <= mark_q[OUT_STAGE-2] ? phase_q[FARROW_DEPTH-2] : '0;
    end
  end

  assign out_insert = insert_q[FARROW_DEPTH-1];
  assign out_drop = drop_q[FARROW_DEPTH-1];
  assign gardner_mask = insert_q[FARROW_DEPTH] || drop_q[FARROW_DEPTH];

  // Gardner detector, E readable in stage 12
  logic signed [ERROR_W-1:0] timing_error;

  tdr_tr_gardner #(
      .SYM_PER_CLK(N),
      .PARTS      (PARTS),
      .ERROR_W    (ERROR_W)
  ) u_gardner (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .block_i     (farrow_out),
      .mask_first_i(gardner_mask),
      .error_o     (timing_error)
  );

  // Feed-forward preset
  logic preset_valid;
  logic signed [TAU_W-1:0] preset_tau;

  tdr_tr_preset #(
      .SYM_PER_CLK(N),
      .PARTS      (PARTS),
      .TAU_W      (TAU_W)
  ) u_preset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .acquire_i(acquire_i),
      .block_i  (in_q),
      .valid_o  (preset_valid),
      .tau_o    (preset_tau)
  );

  // Loop steps from E
  logic signed [ERROR_W-1:0] pstep_shifted;
  logic signed [PSTEP_W-1:0] pstep_d;
  logic signed [PSTEP_W-1:0] pstep_q;
  logic signed [ISTEP_W-1:0] istep_q;
  logic signed [ERROR_W-1:0] avg_q;
  logic signed [AVG_SUM_W-1:0] avg_sum;
  logic signed [ERROR_W-1:0] avg_next;

  // Acquisition boost: double proportional and quadruple integral gain for
  // the first cycles after acquire_i, which keeps the damping. The shifts
  // are registered from the next settings and flag, so that only a register
  // drives the shifters.
  logic boost_d;
  logic boost_q;
  logic [BOOST_COUNT_W-1:0] boost_count_d;
  logic [BOOST_COUNT_W-1:0] boost_count_q;
  logic [SHIFT_W-1:0] kp_setting;
  logic [SHIFT_W-1:0] ki_setting;
  logic [SHIFT_W-1:0] kp_shift_d;
  logic [SHIFT_W-1:0] ki_shift_d;
  logic [SHIFT_W-1:0] kp_shift_q;
  logic [SHIFT_W-1:0] ki_shift_q;
  logic stop_d;
  logic tau_stop_q;

  assign kp_setting = cfg_load_i ? cfg_pend_i.kp_shift : cfg_q.kp_shift;
  assign ki_setting = cfg_load_i ? cfg_pend_i.ki_shift : cfg_q.ki_shift;

  always_comb begin
    boost_d = boost_q;
    boost_count_d = boost_count_q;
    if (clear_i) begin
      boost_d = 1'b0;
      boost_count_d = '0;
    end else if (acquire_i) begin
      boost_d = 1'b1;
      boost_count_d = BOOST_COUNT_W'(BOOST_CYCLES);
    end else if (boost_q) begin
      boost_count_d = boost_count_q - 1'b1;
      if (boost_count_q == BOOST_COUNT_W'(1)) begin
        boost_d = 1'b0;
      end
    end
  end

  always_comb begin
    kp_shift_d = kp_setting;
    ki_shift_d = ki_setting;
    if (boost_d) begin
      kp_shift_d = (kp_setting > SHIFT_W'(1)) ? kp_setting - SHIFT_W'(1) : '0;
    end
    // With tau stopped at the window edge the integrator alone closes the
    // loop, and at the boosted gain it swings the word far past the rate
    if (boost_d && !stop_d) begin
      ki_shift_d = (ki_setting > SHIFT_W'(2)) ? ki_setting - SHIFT_W'(2) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boost_q <= 1'b0;
      boost_count_q <= '0;
      kp_shift_q <= CFG_RESET.kp_shift;
      ki_shift_q <= CFG_RESET.ki_shift;
    end else begin
      boost_q <= boost_d;
      boost_count_q <= boost_count_d;
      kp_shift_q <= kp_shift_d;
      ki_shift_q <= ki_shift_d;
    end
  end

  assign pstep_shifted = timing_error >>> kp_shift_q;
  // avg + ((E - avg) >>> 4) is (E + 15 avg) >>> 4, one sum with one carry
  // chain rather than a difference and a sum in series
  assign avg_sum = AVG_SUM_W'(timing_error) + (AVG_SUM_W'(avg_q) <<< AVG_SHIFT) - AVG_SUM_W'(avg_q);
  assign avg_next = ERROR_W'(avg_sum >>> AVG_SHIFT);

  always_comb begin
    if (pstep_shifted > ERROR_W'(PSTEP_LIMIT)) begin
      pstep_d = PSTEP_W'(PSTEP_LIMIT);
    end else if (pstep_shifted < -ERROR_W'(PSTEP_LIMIT)) begin
      pstep_d = -PSTEP_W'(PSTEP_LIMIT);
    end else begin
      pstep_d = PSTEP_W'(pstep_shifted);
    end
  end

  // The loop waits from acquire_i until the errors of the preset phase come
  // back, so the integrator does not wind up on a phase that is about to be
  // replaced and the new phase is not moved by errors of the old one.
  logic hold_q;
  logic [HOLD_COUNT_W-1:0] hold_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_count_q <= '0;
    end else if (clear_i) begin
      hold_q <= 1'b0;
      hold_count_q <= '0;
    end else if (acquire_i && cfg_q.preset_enable) begin
      hold_q <= 1'b1;
      hold_count_q <= HOLD_COUNT_W'(HOLD_CYCLES);
    end else if (hold_q) begin
      hold_count_q <= hold_count_q - 1'b1;
      if (hold_count_q == HOLD_COUNT_W'(1)) begin
        hold_q <= 1'b0;
      end
    end
  end

  // Held for the preset, for an invalid beat and through a loss of signal,
  // when the recentring term would otherwise walk the word away
  logic loop_held;

  assign loop_held = hold_q || los_i || !loop_valid;

  // Slides of the sampling phase, tested in stage 13 of the output beat
  logic locked_q;
  logic lost_q;
  logic slide;
  logic slide_drop;
  logic slide_next;
  logic slide_drop_next;
  logic armed;

  tdr_tr_slide #(
      .SYM_PER_CLK(N),
      .PARTS      (PARTS)
  ) u_slide (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .acquire_i   (acquire_i),
      .held_i      (loop_held),
      .locked_i    (locked_q),
      .lost_i      (lost_q),
      .block_i     (farrow_out),
      .slide_o     (slide),
      .drop_o      (slide_drop),
      .slide_next_o(slide_next),
      .drop_next_o (slide_drop_next),
      .armed_o     (armed)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pstep_q <= '0;
      istep_q <= '0;
      avg_q   <= '0;
    end else if (clear_i) begin
      pstep_q <= '0;
      istep_q <= '0;
      avg_q   <= '0;
    end else begin
      if (loop_valid) begin
        avg_q <= avg_next;
      end
      if (loop_held) begin
        pstep_q <= '0;
        istep_q <= '0;
      end else begin
        pstep_q <= pstep_d;
        istep_q <= (ISTEP_W'(timing_error) <<< ISTEP_LEFT) >>> ki_shift_q;
      end
    end
  end

  // Lead of the words inside cdc
  logic [SYNTH_W-1:0] word_q;
  logic signed [LEAD_W-1:0] lead;

  tdr_tr_predict #(
      .SYM_PER_CLK(N),
      .LEAD_W     (LEAD_W)
  ) u_predict (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .word_i (word_q),
      .lead_o (lead)
  );

  // Farrow phase with wrap
  logic signed [FSTEP_W-1:0] fstep_q;
  logic signed [TAU_W-1:0] tau_d;
  logic insert_d;
  logic drop_d;

  // The phase is stepped for the plain sum and for either clipped step at
  // once, and the clip of the step only selects among them, so the clip and
  // the window test are not in series.
  localparam int STEP_PLAIN = 0;
  localparam int STEP_HIGH = 1;
  localparam int STEP_LOW = 2;
  localparam int STEP_CHOICES = 3;

  logic [STEP_CHOICES-1:0][TAU_W:0] tau_choice;
  logic [STEP_CHOICES-1:0][TAU_W-1:0] tau_wrapped;
  logic [STEP_CHOICES-1:0] insert_choice;
  logic [STEP_CHOICES-1:0] drop_choice;
  logic [STEP_CHOICES-1:0] stop_choice;
  logic step_high;
  logic step_low;
  logic beyond;
  logic edge_stop;

  // While boosted inside the synthesizer range the pull-in stops tau at the
  // window edge, because a wrap there would slip a symbol before lock
  assign edge_stop = boost_q && !beyond;

  // The clip of pstep + fstep, in two parts. The upper part is summed and
  // tested for either carry of the lower part, which only selects.
  localparam int STEP_LOW_W = STEP_W / 2;
  localparam int STEP_HIGH_W = STEP_W - STEP_LOW_W;

  logic signed [STEP_W-1:0] pstep_wide;
  logic signed [STEP_W-1:0] fstep_wide;
  logic [STEP_LOW_W:0] step_low_sum;
  logic [1:0] step_above;
  logic [1:0] step_below;

  assign pstep_wide   = STEP_W'(pstep_q);
  assign fstep_wide   = STEP_W'(fstep_q);
  assign step_low_sum = {1'b0, pstep_wide[STEP_LOW_W-1:0]} + {1'b0, fstep_wide[STEP_LOW_W-1:0]};

  for (genvar k = 0; k < 2; k++) begin : g_step_carry
    logic [STEP_HIGH_W-1:0] high_sum;
    logic signed [STEP_W-1:0] sum;

    assign high_sum = pstep_wide[STEP_W-1:STEP_LOW_W] + fstep_wide[STEP_W-1:STEP_LOW_W]
        + STEP_HIGH_W'(k);
    assign sum = {high_sum, step_low_sum[STEP_LOW_W-1:0]};
    assign step_above[k] = sum > STEP_W'(PSTEP_LIMIT);
    assign step_below[k] = sum < -STEP_W'(PSTEP_LIMIT);
  end

  assign step_high = step_above[step_low_sum[STEP_LOW_W]];
  assign step_low  = step_below[step_low_sum[STEP_LOW_W]];

  // Each choice sums tau, ~lead + 1 and the negated step, which is ~pstep +
  // ~fstep + 2 or a clip without bits in the lower part. The upper part is
  // summed and window tested for every carry of the lower part (0 to 3, or
  // 0 and 1 for a clip), so the carry only selects.
  localparam int TAU_SUM_W = TAU_W + 1;
  localparam int TAU_LOW_W = TAU_SUM_W / 2;
  localparam int TAU_HIGH_W = TAU_SUM_W - TAU_LOW_W;

  // The adders read a copy of tau of their own, because the Farrow's
  // coefficients load every bit of tau many times over. The attribute keeps
  // the two apart.
  (* keep *) logic signed [TAU_W-1:0] loop_tau_q;
  logic [TAU_SUM_W-1:0] tau_wide;
  logic [TAU_SUM_W-1:0] lead_inverse;
  logic [STEP_CHOICES-1:0][1:0][TAU_SUM_W-1:0] step_term;

  assign tau_wide = TAU_SUM_W'(loop_tau_q);
  assign lead_inverse = ~TAU_SUM_W'(lead);
  assign step_term[STEP_PLAIN] = {~TAU_SUM_W'(fstep_q), ~TAU_SUM_W'(pstep_q)};
  assign step_term[STEP_HIGH] = {TAU_SUM_W'(0), -TAU_SUM_W'(PSTEP_LIMIT)};
  assign step_term[STEP_LOW] = {TAU_SUM_W'(0), TAU_SUM_W'(PSTEP_LIMIT)};

  for (genvar c = 0; c < STEP_CHOICES; c++) begin : g_tau_choice
    localparam int CARRY_W = (c == STEP_PLAIN) ? 2 : 1;
    localparam int CARRIES = 1 << CARRY_W;
    localparam int LOW_SUM_W = TAU_LOW_W + CARRY_W;
    localparam int CARRY_IN = (c == STEP_PLAIN) ? 3 : 1;

    logic [LOW_SUM_W-1:0] low_sum;
    logic [CARRY_W-1:0] carry;
    logic [CARRIES-1:0][TAU_SUM_W-1:0] sum;
    logic [CARRIES-1:0][TAU_W-1:0] wrapped;
    logic [CARRIES-1:0] insert;
    logic [CARRIES-1:0] drop;
    logic [CARRIES-1:0] stop;

    assign low_sum = {{CARRY_W{1'b0}}, tau_wide[TAU_LOW_W-1:0]}
        + {{CARRY_W{1'b0}}, lead_inverse[TAU_LOW_W-1:0]}
        + {{CARRY_W{1'b0}}, step_term[c][0][TAU_LOW_W-1:0]}
        + {{CARRY_W{1'b0}}, step_term[c][1][TAU_LOW_W-1:0]} + LOW_SUM_W'(CARRY_IN);
    assign carry = low_sum[LOW_SUM_W-1:TAU_LOW_W];

    for (genvar k = 0; k < CARRIES; k++) begin : g_carry
      logic [TAU_HIGH_W-1:0] high_sum;

      assign high_sum = tau_wide[TAU_SUM_W-1:TAU_LOW_W] + lead_inverse[TAU_SUM_W-1:TAU_LOW_W]
          + step_term[c][0][TAU_SUM_W-1:TAU_LOW_W] + step_term[c][1][TAU_SUM_W-1:TAU_LOW_W]
          + TAU_HIGH_W'(k);
      assign sum[k] = {high_sum, low_sum[TAU_LOW_W-1:0]};

      always_comb begin
        insert[k] = 1'b0;
        drop[k]   = 1'b0;
        stop[k]   = 1'b0;
        if ($signed(sum[k]) >= (TAU_W + 1)'(WINDOW_HIGH)) begin
          if (edge_stop) begin
            wrapped[k] = WINDOW_HIGH - TAU_W'(1);
            stop[k] = 1'b1;
          end else begin
            wrapped[k] = TAU_W'(sum[k] - WINDOW_SPAN);
            insert[k]  = 1'b1;
          end
        end else if ($signed(sum[k]) < (TAU_W + 1)'(WINDOW_LOW)) begin
          if (edge_stop) begin
            wrapped[k] = WINDOW_LOW;
            stop[k] = 1'b1;
          end else begin
            wrapped[k] = TAU_W'(sum[k] + WINDOW_SPAN);
            drop[k] = 1'b1;
          end
        end else begin
          wrapped[k] = TAU_W'(sum[k]);
        end
      end
    end

    assign tau_choice[c] = sum[carry];
    assign tau_wrapped[c] = wrapped[carry];
    assign insert_choice[c] = insert[carry];
    assign drop_choice[c] = drop[carry];
    assign stop_choice[c] = stop[carry];
  end

  always_comb begin
    if (step_high) begin
      tau_d    = tau_wrapped[STEP_HIGH];
      insert_d = insert_choice[STEP_HIGH];
      drop_d   = drop_choice[STEP_HIGH];
      stop_d   = stop_choice[STEP_HIGH];
    end else if (step_low) begin
      tau_d    = tau_wrapped[STEP_LOW];
      insert_d = insert_choice[STEP_LOW];
      drop_d   = drop_choice[STEP_LOW];
      stop_d   = stop_choice[STEP_LOW];
    end else begin
      tau_d    = tau_wrapped[STEP_PLAIN];
      insert_d = insert_choice[STEP_PLAIN];
      drop_d   = drop_choice[STEP_PLAIN];
      stop_d   = stop_choice[STEP_PLAIN];
    end

    // The preset replaces the loop's step in the beat it lands
    if (preset_valid && cfg_q.preset_enable) begin
      tau_d = preset_tau;
      insert_d = 1'b0;
      drop_d = 1'b0;
      stop_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tau_q <= '0;
      loop_tau_q <= '0;
      tau_insert_q <= 1'b0;
      tau_drop_q <= 1'b0;
      tau_stop_q <= 1'b0;
    end else if (clear_i) begin
      tau_q <= '0;
      loop_tau_q <= '0;
      tau_insert_q <= 1'b0;
      tau_drop_q <= 1'b0;
      tau_stop_q <= 1'b0;
    end else begin
      tau_q <= tau_d;
      loop_tau_q <= tau_d;
      tau_insert_q <= insert_d;
      tau_drop_q <= drop_d;
      tau_stop_q <= stop_d;
    end
  end

  // Frequency integrator and synthesizer word
  logic signed [KC_W-1:0] centre_q;
  logic signed [ACC_W-1:0] acc;
  logic signed [OVER_W-1:0] word_offset;
  logic signed [OVER_W-1:0] over;
  logic [SYNTH_W-1:0] word_d;

  tdr_tr_integrator #(
      .ISTEP_W   (ISTEP_W),
      .CENTRE_W  (KC_W),
      .ACC_W     (ACC_W),
      .KICK_SHIFT(KICK_SHIFT)
  ) u_integrator (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .held_i  (loop_held),
      .slide_i (slide),
      .drop_i  (slide_drop),
      .istep_i (istep_q),
      .centre_i(centre_q),
      .acc_o   (acc)
  );

  assign word_offset = OVER_W'(acc >>> ACC_FRAC);

  // The word takes what the synthesizer can, the rest moves the phase
  always_comb begin
    if (word_offset > WORD_TOP) begin
      word_d = '1;
      over   = word_offset - WORD_TOP;
      beyond = 1'b1;
    end else if (word_offset < WORD_BOTTOM) begin
      word_d = '0;
      over   = word_offset - WORD_BOTTOM;
      beyond = 1'b1;
    end else begin
      word_d = {~word_offset[SYNTH_W-1], word_offset[SYNTH_W-2:0]};
      over   = '0;
      beyond = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      centre_q <= '0;
      word_q   <= WORD_NOMINAL;
      fstep_q  <= '0;
    end else if (clear_i) begin
      centre_q <= '0;
      word_q   <= WORD_NOMINAL;
      fstep_q  <= '0;
    end else begin
      // The recentring term is a cycle older than the phase, which the slow
      // path does not notice, so the shifter gets a stage of its own. Beyond
      // the word's range the phase sweeps the window on purpose, and
      // recentring it would wind up the integrator, so the term is zero there
      // unless the track is lost.
      if (beyond && !lost_q) begin
        centre_q <= '0;
      end else begin
        centre_q <= (KC_W'(tau_q) <<< KC_LEFT) >>> cfg_q.kc_shift;
      end
      if (loop_held) begin
        fstep_q <= '0;
      end else begin
        fstep_q <= FSTEP_W'(over >>> (FSTEP_SHIFT - LOG2_N));
      end
      word_q <= word_d;
    end
  end

  // The word ports take a copy of their own, off the predictor's load
  (* keep *) logic [SYNTH_W-1:0] word_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_port_q <= WORD_NOMINAL;
    end else if (clear_i) begin
      word_port_q <= WORD_NOMINAL;
    end else begin
      word_port_q <= word_d;
    end
  end

  assign synth_word_o = word_port_q;

  // Lock on the filtered detector output
  logic in_range;
  logic out_of_range;
  logic [LOCK_COUNT_W-1:0] lock_count_q;

  // The bounds on |avg| are tested on avg against both signs, without a
  // negation in front of the compares
  assign in_range = (avg_q < ERROR_W'(LOCK_ENTER)) && (avg_q > -ERROR_W'(LOCK_ENTER));
  assign out_of_range = (avg_q >= ERROR_W'(LOCK_LEAVE)) || (avg_q <= -ERROR_W'(LOCK_LEAVE));

  // Track loss: a slide, a clipped step or the integrator at its end,
  // released after quiet cycles
  logic lost_d;
  logic lost_cause;
  logic [LOST_COUNT_W-1:0] lost_count_q;

  assign lost_cause = armed && (slide || step_high || step_low || (acc == ACC_MAX)
      || (acc == ACC_MIN));

  always_comb begin
    lost_d = lost_q;
    if (clear_i || acquire_i) begin
      lost_d = 1'b0;
    end else if (lost_cause) begin
      lost_d = 1'b1;
    end else if (lost_q && (lost_count_q == LOST_COUNT_W'(LOST_CYCLES - 1))) begin
      lost_d = 1'b0;
    end
  end

  // The status port takes a copy of its own, off the recentring term's load
  (* keep *) logic lost_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= 1'b0;
      lost_port_q <= 1'b0;
      lost_count_q <= '0;
    end else begin
      lost_q <= lost_d;
      lost_port_q <= lost_d;
      if (clear_i || acquire_i || lost_cause) begin
        lost_count_q <= '0;
      end else if (lost_q) begin
        lost_count_q <= lost_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_count_q <= '0;
      locked_q <= 1'b0;
    end else if (clear_i || acquire_i || lost_d) begin
      lock_count_q <= '0;
      locked_q <= 1'b0;
    end else if (lock_valid) begin
      if (!in_range) begin
        lock_count_q <= '0;
      end else if (lock_count_q != LOCK_COUNT_W'(LOCK_BEATS)) begin
        lock_count_q <= lock_count_q + 1'b1;
      end

      if (out_of_range) begin
        locked_q <= 1'b0;
      end else if (in_range && (lock_count_q == LOCK_COUNT_W'(LOCK_BEATS - 1))) begin
        locked_q <= 1'b1;
      end
    end
  end

  // A slide goes with the beat on the outputs, or with the next one when
  // this beat carries a wrap. The marks are formed a clock ahead from the
  // next values of their sources and registered at the ports.
  logic next_valid;
  logic next_insert;
  logic next_drop;
  logic next_pending;
  logic next_report;
  logic next_report_drop;
  logic slip_insert_d;
  logic slip_drop_d;
  logic slip_insert_q;
  logic slip_drop_q;
  logic slip_valid_q;

  assign next_valid = mark_q[OUT_STAGE-2];
  assign next_insert = insert_q[FARROW_DEPTH-2];
  assign next_drop = drop_q[FARROW_DEPTH-2];
  assign next_pending = slide && (out_insert || out_drop);
  assign next_report = next_pending || (slide_next && !(next_insert || next_drop));
  assign next_report_drop = next_pending ? slide_drop : slide_drop_next;
  assign slip_insert_d = next_valid && (next_insert || (next_report && !next_report_drop));
  assign slip_drop_d = next_valid && (next_drop || (next_report && next_report_drop));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slip_insert_q <= 1'b0;
      slip_drop_q   <= 1'b0;
      slip_valid_q  <= 1'b0;
    end else if (clear_i) begin
      slip_insert_q <= 1'b0;
      slip_drop_q   <= 1'b0;
      slip_valid_q  <= 1'b0;
    end else begin
      slip_insert_q <= slip_insert_d;
      slip_drop_q   <= slip_drop_d;
      slip_valid_q  <= slip_insert_d || slip_drop_d;
    end
  end

  // Outputs
  for (genvar j = 0; j < SAMPLES; j++) begin : g_out
    assign x_o[j].re = port_q[PART_X_RE][j];
    assign x_o[j].im = port_q[PART_X_IM][j];
    assign y_o[j].re = port_q[PART_Y_RE][j];
    assign y_o[j].im = port_q[PART_Y_IM][j];
  end

  assign erase_o = N'(slip_insert_q);
  assign slip_o  = '{valid: slip_valid_q, drop: slip_drop_q, lane: '0};

  // The reported error is saturated from the average's next value, so the
  // port leaves a flop
  function automatic logic signed [15:0] saturate_error(logic signed [ERROR_W-1:0] value);
    if (value > ERROR_W'(32767)) begin
      return 16'sd32767;
    end else if (value < -ERROR_W'(32768)) begin
      return -16'sd32768;
    end
    return 16'(value);
  endfunction

  logic signed [15:0] error_report_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_report_q <= '0;
    end else if (clear_i) begin
      error_report_q <= '0;
    end else if (loop_valid) begin
      error_report_q <= saturate_error(avg_next);
    end
  end

  `TDR_ASSERT(error_report_saturated, error_report_q == saturate_error(avg_q), clk_i, rst_ni)

  assign stat_o = '{
          locked: locked_q,
          track_lost: lost_port_q,
          slip_drop: slip_drop_q,
          slip_insert: slip_insert_q,
          timing_error: error_report_q,
          synth_word: word_port_q,
          phase: TR_PHASE_W'($signed(phase_report_q))
      };

  if (PSTEP_LIMIT % (1 << TAU_LOW_W) != 0) begin : g_bad_tau_parts
    $error("tdr_tr: the step clip has bits in the lower part of the phase sum");
  end

  if (FARROW_DEPTH + GARDNER_DEPTH + TREE_DEPTH + STEP_DEPTH != TR_LOOP_DELAY) begin : g_bad_delay
    $error("tdr_tr: the pipeline does not match TR_LOOP_DELAY");
  end

  // Plain sums, for the checks of the split ones
  logic signed [STEP_W-1:0] check_step;
  logic [TAU_W:0] check_tau;

  assign check_step = STEP_W'(pstep_q) + STEP_W'(fstep_q);
  assign check_tau  = TAU_SUM_W'(tau_q) - TAU_SUM_W'(lead);

  // Invariants
  `TDR_ASSERT(
      preset_inside_hold,
      preset_valid && cfg_q.preset_enable && hold_q |-> hold_count_q == HOLD_COUNT_W'(HOLD_LEFT_AT_PRESET),
      clk_i, rst_ni)
  `TDR_ASSERT_NEVER(tau_in_window, (tau_q >= WINDOW_HIGH) || (tau_q < WINDOW_LOW), clk_i, rst_ni)
  `TDR_ASSERT_NEVER(slip_one_way, tau_insert_q && tau_drop_q, clk_i, rst_ni)
  `TDR_ASSERT_NEVER(no_wrap_at_edge, edge_stop && (insert_d || drop_d), clk_i, rst_ni)
  `TDR_ASSERT(stop_at_edge,
              tau_stop_q |-> (tau_q == WINDOW_HIGH - TAU_W'(1)) || (tau_q == WINDOW_LOW), clk_i,
              rst_ni)
  `TDR_ASSERT(stop_only_boosted, tau_stop_q |-> $past(boost_q), clk_i, rst_ni)
  `TDR_ASSERT_NEVER(fstep_range, (fstep_q > FSTEP_LIMIT) || (fstep_q < -FSTEP_LIMIT), clk_i, rst_ni)
  `TDR_ASSERT(above_parts, step_high == (check_step > STEP_W'(PSTEP_LIMIT)), clk_i, rst_ni)
  `TDR_ASSERT(below_parts, step_low == (check_step < -STEP_W'(PSTEP_LIMIT)), clk_i, rst_ni)
  `TDR_ASSERT(plain_parts, tau_choice[STEP_PLAIN] == check_tau - TAU_SUM_W'(check_step), clk_i,
              rst_ni)
  `TDR_ASSERT(high_parts, tau_choice[STEP_HIGH] == check_tau - TAU_SUM_W'(PSTEP_LIMIT), clk_i,
              rst_ni)
  `TDR_ASSERT(low_parts, tau_choice[STEP_LOW] == check_tau + TAU_SUM_W'(PSTEP_LIMIT), clk_i, rst_ni)
  `TDR_ASSERT(insert_lands_inside,
              tau_insert_q |-> (tau_q >= -LANDING_FAR) && (tau_q < -LANDING_NEAR), clk_i, rst_ni)
  `TDR_ASSERT(drop_lands_inside, tau_drop_q |-> (tau_q >= LANDING_NEAR) && (tau_q < LANDING_FAR),
              clk_i, rst_ni)
  `TDR_ASSERT_NEVER(slip_needs_valid, slip_o.valid && !valid_o, clk_i, rst_ni)
  `TDR_ASSERT_NEVER(erase_only_inserted, (erase_o != '0) && !(slip_o.valid && !slip_o.drop), clk_i,
                    rst_ni)
  `TDR_ASSERT(valid_follows, (!clear_i) [* OUT_STAGE] |=> valid_o == $past(beat_valid, OUT_STAGE),
              clk_i, rst_ni)
  `TDR_ASSERT(early_beat_dropped,
              (first_count_q != FIRST_COUNT_W'(FIRST_VALID)) && !clear_i |=> !mark_q[0], clk_i,
              rst_ni)
  `TDR_ASSERT(held_while_invalid, !loop_valid |=> (pstep_q == '0) && (istep_q == '0), clk_i, rst_ni)
  `TDR_ASSERT_NEVER(lost_unlocked, lost_q && locked_q, clk_i, rst_ni)
  `TDR_ASSERT_NEVER(pending_alone,
                    !clear_i && next_pending && (slide_next || next_insert || next_drop), clk_i,
                    rst_ni)
  `TDR_ASSERT(zero_copy, farrow_zero_q == out_zero, clk_i, rst_ni)
  `TDR_ASSERT(tau_copy, loop_tau_q == tau_q, clk_i, rst_ni)
  `TDR_ASSERT(port_copies,
              (port_q == farrow_out) && (word_port_q == word_q) && (lost_port_q == lost_q), clk_i,
              rst_ni)
  `TDR_ASSERT_NEVER(phase_only_valid, !valid_o && (phase_report_q != '0), clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(word_known, synth_word_o, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(output_known, {x_o, y_o, erase_o, slip_o, valid_o}, clk_i, rst_ni)

  // Early slip marks
  `TDR_ASSERT(slip_valid_either, slip_valid_q == (slip_insert_q || slip_drop_q), clk_i, rst_ni)
  `TDR_ASSERT(slip_insert_from_next, !$past(clear_i) |-> slip_insert_q == $past(slip_insert_d),
              clk_i, rst_ni)
  `TDR_ASSERT(slip_drop_from_next, !$past(clear_i) |-> slip_drop_q == $past(slip_drop_d), clk_i,
              rst_ni)

endmodule
