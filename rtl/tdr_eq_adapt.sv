// Block accumulation, tap step, singularity guard, snapshot and convergence
//
// Beat gradients are registered, summed over a block of 2^block_log2 cycles,
// scaled by 2^-(mu_shift + block_log2) with rounding and added to the 24-bit
// master taps three clocks after the block ends. After every step the
// determinant of the centre taps is tested, and a run of small values rebuilds
// the y filters from the x filters. A hold reloads one of the two initial sets
// and drops every gradient still in flight.
module tdr_eq_adapt
  import tdr_pkg::*;
  import tdr_eq_pkg::*;
#(
    parameter int GRAD_DELAY = 40
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             hold_i,
    input  eq_start_e                        hold_start_i,
    input  beat_grad_set_t                   grad_i,
    input  logic           [ DISTANCE_W-1:0] sample_i,
    input  logic                             sample_valid_i,
    input  logic           [CFG_SHIFT_W-1:0] block_log2_i,
    input  logic           [CFG_SHIFT_W-1:0] block_log2_active_i,
    input  logic           [CFG_SHIFT_W-1:0] block_log2_pend_i,
    input  logic                             block_pend_i,
    input  logic           [CFG_SHIFT_W-1:0] mu_shift_i,
    input  logic           [ FILTERED_W-1:0] threshold_i,
    input  logic                             snapshot_i,
    output master_set_t                      master_o,
    output tap_set_t                         taps_o,
    output logic                             converged_o,
    output logic                             singular_o,
    output logic                             snapshot_done_o
);

  `include "tdr_assert.svh"

  localparam int SETTLE_W = $clog2(GRAD_DELAY + 1);
  localparam int CHECK_DEPTH = 5;
  localparam int RUN_W = $clog2(SINGULAR_RUN);
  localparam int SUM_W = MASTER_W + 2;
  localparam int ACC_LOW_W = BEAT_GRAD_W;
  localparam int ACC_HIGH_W = ACC_W - ACC_LOW_W;
  localparam int DET_PRODUCT_W = 2 * TAP_W;
  localparam int DET_SHIFTED_W = DET_W - DET_SHIFT;
  localparam int DET_SUM_W = DET_SHIFTED_W + 2;
  localparam logic [FILTERED_W-1:0] FILTERED_RESET = '1;
  localparam int FILTER_STEP_W = FILTERED_W + FILTER_SHIFT;
  localparam logic signed [DELTA_W-1:0] DELTA_MAX = (1 << (DELTA_W - 1)) - 1;
  localparam logic signed [DELTA_W-1:0] DELTA_MIN = -(1 << (DELTA_W - 1));
  localparam logic signed [MASTER_W-1:0] MASTER_MAX = (1 << (MASTER_W - 1)) - 1;
  localparam logic signed [MASTER_W-1:0] MASTER_MIN = -(1 << (MASTER_W - 1));

  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } acc_t;

  typedef acc_t [FILTERS-1:0][TAPS-1:0] acc_set_t;

  // Accumulator with the carry out of its low part kept apart, worth
  // {high, low} + carry * 2^ACC_LOW_W
  typedef struct packed {
    logic [ACC_HIGH_W-1:0] high;
    logic carry;
    logic [ACC_LOW_W-1:0] low;
  } split_t;

  typedef struct packed {
    split_t re;
    split_t im;
  } split_acc_t;

  typedef split_acc_t [FILTERS-1:0][TAPS-1:0] split_set_t;

  typedef struct packed {
    logic signed [DELTA_W-1:0] re;
    logic signed [DELTA_W-1:0] im;
  } delta_t;

  typedef delta_t [FILTERS-1:0][TAPS-1:0] delta_set_t;

  typedef struct packed {
    logic signed [DET_PRODUCT_W-1:0] rr;
    logic signed [DET_PRODUCT_W-1:0] ii;
    logic signed [DET_PRODUCT_W-1:0] ri;
    logic signed [DET_PRODUCT_W-1:0] ir;
  } det_product_t;

  // Trailing ones of the block counter, at most BLOCK_W
  function automatic logic [CFG_SHIFT_W-1:0] trailing_ones(logic [BLOCK_W-1:0] count);
    logic [CFG_SHIFT_W-1:0] ones;
    logic run;
    ones = '0;
    run  = 1'b1;
    for (int i = 0; i < BLOCK_W; i++) begin
      run  = run && count[i];
      ones = ones + CFG_SHIFT_W'(run);
    end
    return ones;
  endfunction

  // The low part takes the gradient's bits as they are, and the high part the
  // held carry and the gradient's sign
  function automatic split_t accumulate(split_t acc, logic signed [BEAT_GRAD_W-1:0] grad);
    split_t result;
    logic [ACC_LOW_W:0] low_sum;
    low_sum = {1'b0, acc.low} + {1'b0, grad};
    result.low = low_sum[ACC_LOW_W-1:0];
    result.carry = low_sum[ACC_LOW_W];
    result.high = acc.high + ACC_HIGH_W'(acc.carry) - ACC_HIGH_W'(grad[BEAT_GRAD_W-1]);
    return result;
  endfunction

  // {high, low} + carry * 2^ACC_LOW_W + half, with both high sums formed
  // beside the low add and picked by its carry
  function automatic logic signed [ACC_W-1:0] round_split(split_t part, logic [ACC_W-1:0] half);
    logic [ACC_LOW_W:0] low_sum;
    logic [ACC_HIGH_W-1:0] high_base;
    logic [ACC_HIGH_W-1:0] high_next;
    low_sum   = {1'b0, part.low} + {1'b0, half[ACC_LOW_W-1:0]};
    high_base = part.high + ACC_HIGH_W'(part.carry) + half[ACC_W-1:ACC_LOW_W];
    high_next = high_base + 1'b1;
    return {low_sum[ACC_LOW_W] ? high_next : high_base, low_sum[ACC_LOW_W-1:0]};
  endfunction

  // Rounding half of a shift, zero for no shift
  function automatic logic [ACC_W-1:0] round_half(logic [SHIFT_W-1:0] shift);
    if (shift == '0) begin
      return '0;
    end
    return ACC_W'(1) << (shift - 1'b1);
  endfunction

  // The clamps are decided from the top bits of the wide value, so that they
  // add no carry chain behind the shift or the sum
  function automatic logic signed [DELTA_W-1:0] shift_clamp(logic signed [ACC_W-1:0] value,
                                                            logic [SHIFT_W-1:0] shift);
    logic signed [ACC_W-1:0] shifted;
    logic [ACC_W-DELTA_W:0] top;
    shifted = value >>> shift;
    top = shifted[ACC_W-1:DELTA_W-1];
    if (top == '0 || top == '1) begin
      return shifted[DELTA_W-1:0];
    end
    return shifted[ACC_W-1] ? DELTA_MIN : DELTA_MAX;
  endfunction

  function automatic logic signed [MASTER_W-1:0] step_tap(logic signed [MASTER_W-1:0] tap,
                                                          logic signed [DELTA_W-1:0] delta);
    logic signed [SUM_W-1:0] sum;
    logic [SUM_W-MASTER_W:0] top;
    sum = SUM_W'(tap) + SUM_W'(delta);
    top = sum[SUM_W-1:MASTER_W-1];
    if (top == '0 || top == '1) begin
      return sum[MASTER_W-1:0];
    end
    return sum[SUM_W-1] ? MASTER_MIN : MASTER_MAX;
  endfunction

  // y filters from the time-reversed conjugate of the x filters
  function automatic master_set_t rebuilt_taps(master_set_t master);
    master_set_t taps;
    taps = master;
    for (int j = 0; j < TAPS; j++) begin
      taps[FILTER_YY][j].re = master[FILTER_XX][TAPS-1-j].re;
      taps[FILTER_YY][j].im = negate_master(master[FILTER_XX][TAPS-1-j].im);
      taps[FILTER_YX][j].re = negate_master(master[FILTER_XY][TAPS-1-j].re);
      taps[FILTER_YX][j].im = master[FILTER_XY][TAPS-1-j].im;
    end
    return taps;
  endfunction

  function automatic det_product_t det_product(tap_t first, tap_t second);
    det_product_t product;
    product.rr = DET_PRODUCT_W'(first.re) * DET_PRODUCT_W'(second.re);
    product.ii = DET_PRODUCT_W'(first.im) * DET_PRODUCT_W'(second.im);
    product.ri = DET_PRODUCT_W'(first.re) * DET_PRODUCT_W'(second.im);
    product.ir = DET_PRODUCT_W'(first.im) * DET_PRODUCT_W'(second.re);
    return product;
  endfunction

  function automatic logic [DET_SHIFTED_W-1:0] det_magnitude(logic signed [DET_W-1:0] value);
    logic signed [DET_SHIFTED_W-1:0] shifted;
    shifted = DET_SHIFTED_W'(value >>> DET_SHIFT);
    return (shifted < 0) ? DET_SHIFTED_W'(-shifted) : DET_SHIFTED_W'(shifted);
  endfunction

  // |re| + |im| < DET_LIMIT, from the sign of one three-operand sum
  function automatic logic det_small(logic [DET_SHIFTED_W-1:0] abs_re,
                                     logic [DET_SHIFTED_W-1:0] abs_im);
    logic signed [DET_SUM_W-1:0] sum;
    sum = DET_SUM_W'(abs_re) + DET_SUM_W'(abs_im) - DET_SUM_W'(DET_LIMIT);
    return sum[DET_SUM_W-1];
  endfunction

  // filtered + ((sample - filtered) >>> 6) as one three-operand sum, because
  // it equals (64 * filtered + sample - filtered) >> 6, which is never negative
  function automatic logic [FILTERED_W-1:0] filter_step(logic [FILTERED_W-1:0] filtered,
                                                        logic [DISTANCE_W-1:0] sample);
    logic [FILTER_STEP_W-1:0] sum;
    sum = {filtered, FILTER_SHIFT'(0)} + FILTER_STEP_W'(sample) - FILTER_STEP_W'(filtered);
    return FILTERED_W'(sum >> FILTER_SHIFT);
  endfunction

  logic restart;
  logic accept;
  logic rebuild;
  logic gate;
  logic gate_q;
  logic block_end;
  logic [BLOCK_W-1:0] count_d;
  logic write_step;
  logic check_step;
  logic snapshot_pending;
  logic [BLOCK_W-1:0] block_mask;
  logic [SHIFT_W-1:0] shift;
  split_set_t acc_sum;
  master_set_t master_d;
  tap_set_t centre_taps;

  logic [SETTLE_W-1:0] settle_q;
  logic [BLOCK_W-1:0] count_q;
  logic [CFG_SHIFT_W-1:0] ones_q;
  beat_grad_set_t grad_q;
  split_set_t acc_q;
  logic step_valid_q;
  logic step_taken_q;
  split_set_t step_q;
  logic [SHIFT_W-1:0] shift_q;
  // The rounding half reaches both adders of every tap. A copy per adder
  // keeps that fan-out off their front, and the attribute keeps synthesis
  // from joining the equal copies.
  (* keep *) logic [FILTERS-1:0][TAPS-1:0][1:0][ACC_W-1:0] half_q;
  logic round_valid_q;
  logic round_taken_q;
  acc_set_t round_q;
  logic [SHIFT_W-1:0] round_shift_q;
  logic delta_valid_q;
  logic delta_taken_q;
  delta_set_t delta_q;
  master_set_t master_q;

  det_product_t det_direct_q;
  det_product_t det_cross_q;
  logic signed [DET_W-1:0] det_re_q;
  logic signed [DET_W-1:0] det_im_q;
  logic [DET_SHIFTED_W-1:0] det_abs_re_q;
  logic [DET_SHIFTED_W-1:0] det_abs_im_q;
  logic small_q;
  logic [CHECK_DEPTH-1:0] check_q;
  logic [RUN_W-1:0] run_q;

  logic snapshot_take;
  logic snapshot_pending_q;
  logic [FILTERED_W-1:0] filtered_q;

  // The port registers hold the complements of the ports. The library's flops
  // with a reset have an inverting output only, and at N = 64 the clock tree
  // leaves an output too little time for an inverter behind the flop, so the
  // flop's own output drives the port.
  tap_set_t taps_n_q;
  logic snapshot_done_n_q;
  logic singular_n_q;
  logic converged_n_q;

  // Restart and gate. A beat gradient that arrives while accept is low is
  // registered as zero, so the accumulator needs no gate of its own.
  assign rebuild = !hold_i && check_q[CHECK_DEPTH-1] && small_q
      && (run_q == RUN_W'(SINGULAR_RUN - 1));
  assign restart = hold_i || rebuild;
  assign gate = gate_q;
  assign accept = !restart && (gate_q || (settle_q == SETTLE_W'(1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= SETTLE_W'(GRAD_DELAY);
      gate_q   <= 1'b0;
    end else begin
      gate_q <= accept;
      if (restart) begin
        settle_q <= SETTLE_W'(GRAD_DELAY);
      end else if (!gate_q) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  // Beat gradient
  always_ff @(posedge clk_i) begin
    grad_q <= accept ? grad_i : '0;
  end

  // Block accumulation. The carry out of the low part is added into the high
  // part a clock later, so no add runs the full width of the accumulator, and
  // the last carry of a block is taken up in the rounding.
  //
  // The block end compares the trailing ones of the counter, kept in a
  // register of their own, with the block setting of both generations, and the
  // commit only picks the result. This keeps the commit mark and the tracker
  // off the compare in front of the accumulator select.
  assign block_mask = ~({BLOCK_W{1'b1}} << block_log2_i);
  assign block_end = block_pend_i ? (ones_q >= block_log2_pend_i) : (ones_q >= block_log2_active_i);
  assign shift = SHIFT_W'(mu_shift_i) + SHIFT_W'(block_log2_i);
  assign count_d = restart ? '0 : count_q + 1'b1;

  always_comb begin
    for (int f = 0; f < FILTERS; f++) begin
      for (int j = 0; j < TAPS; j++) begin
        acc_sum[f][j].re = accumulate(acc_q[f][j].re, grad_q[f][j].re);
        acc_sum[f][j].im = accumulate(acc_q[f][j].im, grad_q[f][j].im);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      ones_q  <= '0;
    end else begin
      count_q <= count_d;
      ones_q  <= trailing_ones(count_d);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      step_valid_q <= 1'b0;
      step_taken_q <= 1'b0;
    end else if (restart) begin
      acc_q <= '0;
      step_valid_q <= 1'b0;
      step_taken_q <= 1'b0;
    end else begin
      acc_q <= block_end ? '0 : acc_sum;
      step_valid_q <= block_end;
      step_taken_q <= block_end && gate_q;
    end
  end

  // The step registers load in every cycle rather than at the block end
  // only, because the step reads them only in the cycle after a block end. An
  // enable there would put them behind a clock gate, whose latency the
  // rounding add cannot spare.
  always_ff @(posedge clk_i) begin
    step_q  <= acc_sum;
    shift_q <= shift;
    for (int f = 0; f < FILTERS; f++) begin
      for (int j = 0; j < TAPS; j++) begin
        for (int part = 0; part < 2; part++) begin
          half_q[f][j][part] <= round_half(shift);
        end
      end
    end
  end

  // Step: round, then shift and clamp. A block that ended before the gate
  // opened summed only zeros, and its step is kept out of the singularity run.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_valid_q <= 1'b0;
      delta_valid_q <= 1'b0;
      round_taken_q <= 1'b0;
      delta_taken_q <= 1'b0;
    end else begin
      round_valid_q <= step_valid_q && !restart;
      delta_valid_q <= round_valid_q && !restart;
      round_taken_q <= step_taken_q && !restart;
      delta_taken_q <= round_taken_q && !restart;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int f = 0; f < FILTERS; f++) begin
      for (int j = 0; j < TAPS; j++) begin
        round_q[f][j].re <= round_split(step_q[f][j].re, half_q[f][j][0]);
        round_q[f][j].im <= round_split(step_q[f][j].im, half_q[f][j][1]);
        delta_q[f][j].re <= shift_clamp(round_q[f][j].re, round_shift_q);
        delta_q[f][j].im <= shift_clamp(round_q[f][j].im, round_shift_q);
      end
    end
    round_shift_q <= shift_q;
  end

  // Master taps
  assign write_step = delta_valid_q && !restart;
  assign check_step = write_step && delta_taken_q;

  always_comb begin
    master_d = master_q;
    if (hold_i) begin
      master_d = start_taps(hold_start_i);
    end else if (rebuild) begin
      master_d = rebuilt_taps(master_q);
    end else if (delta_valid_q) begin
      for (int f = 0; f < FILTERS; f++) begin
        for (int j = 0; j < TAPS; j++) begin
          master_d[f][j].re = step_tap(master_q[f][j].re, delta_q[f][j].re);
          master_d[f][j].im = step_tap(master_q[f][j].im, delta_q[f][j].im);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      master_q <= initial_taps();
    end else begin
      master_q <= master_d;
    end
  end

  assign master_o = master_q;

  // Determinant of the centre taps
  assign centre_taps = filter_taps(master_q);

  always_ff @(posedge clk_i) begin
    det_direct_q <= det_product(
        centre_taps[FILTER_XX][CENTRE_TAP], centre_taps[FILTER_YY][CENTRE_TAP]
    );
    det_cross_q <= det_product(
        centre_taps[FILTER_XY][CENTRE_TAP], centre_taps[FILTER_YX][CENTRE_TAP]
    );
    det_re_q <= DET_W'(det_direct_q.rr) - DET_W'(det_direct_q.ii) - DET_W'(det_cross_q.rr)
        + DET_W'(det_cross_q.ii);
    det_im_q <= DET_W'(det_direct_q.ri) + DET_W'(det_direct_q.ir) - DET_W'(det_cross_q.ri)
        - DET_W'(det_cross_q.ir);
    det_abs_re_q <= det_magnitude(det_re_q);
    det_abs_im_q <= det_magnitude(det_im_q);
    small_q <= det_small(det_abs_re_q, det_abs_im_q);
  end

  // Singularity run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= '0;
      run_q <= '0;
      singular_n_q <= 1'b1;
    end else begin
      singular_n_q <= !rebuild;
      if (restart) begin
        check_q <= '0;
        run_q   <= '0;
      end else begin
        check_q <= {check_q[CHECK_DEPTH-2:0], check_step};
        if (check_q[CHECK_DEPTH-1]) begin
          run_q <= small_q ? run_q + 1'b1 : '0;
        end
      end
    end
  end

  // Snapshot at the next tap write
  assign snapshot_pending = snapshot_i || snapshot_pending_q;
  assign snapshot_take = snapshot_pending && (restart || write_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_pending_q <= 1'b0;
      snapshot_done_n_q <= 1'b1;
      taps_n_q <= '1;
    end else begin
      snapshot_pending_q <= snapshot_pending && !snapshot_take;
      snapshot_done_n_q  <= !snapshot_take;
      if (snapshot_take) begin
        taps_n_q <= tap_set_t'(~filter_taps(master_d));
      end
    end
  end

  // Filtered modulus error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filtered_q <= FILTERED_RESET;
      converged_n_q <= 1'b1;
    end else begin
      converged_n_q <= !(filtered_q < threshold_i);
      if (hold_i) begin
        filtered_q <= FILTERED_RESET;
      end else if (gate && sample_valid_i) begin
        filtered_q <= filter_step(filtered_q, sample_i);
      end
    end
  end

  assign taps_o = ~taps_n_q;
  assign converged_o = !converged_n_q;
  assign singular_o = !singular_n_q;
  assign snapshot_done_o = !snapshot_done_n_q;

  `TDR_ASSERT(HoldLoadsStart_A, hold_i |=> master_q == start_taps($past(hold_start_i)), clk_i,
              rst_ni)
  // Only a block that summed a gradient enters the run
  `TDR_ASSERT(TakenOnlyWithStep_A, delta_taken_q |-> delta_valid_q, clk_i, rst_ni)
  `TDR_ASSERT(TakenAfterGate_A, step_taken_q |-> $past(gate_q && block_end), clk_i, rst_ni)
  `TDR_ASSERT(SingularPulse_A, singular_o |=> !singular_o, clk_i, rst_ni)
  `TDR_ASSERT(SnapshotPulse_A, snapshot_done_o |=> !snapshot_done_o || $past(snapshot_i), clk_i,
              rst_ni)
  `TDR_ASSERT(NoGradientWhileSettling_A, restart |=> !gate, clk_i, rst_ni)
  `TDR_ASSERT(GateMatchesSettle_A, gate == (settle_q == '0), clk_i, rst_ni)
  `TDR_ASSERT(StepOnlyAfterBlock_A, delta_valid_q |-> $past(round_valid_q), clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(MasterKnown_A, master_q, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(GradientKnown_A, gate ? {grad_q, sample_valid_i} : '0, clk_i, rst_ni)
  `TDR_ASSERT(GradientZeroWhileSettling_A, !gate |-> grad_q == '0, clk_i, rst_ni)
  `TDR_ASSERT(BlockEndMatchesMask_A, block_end == ((count_q & block_mask) == block_mask), clk_i,
              rst_ni)
  `TDR_ASSERT(BlockSettingPicked_A,
              block_log2_i == (block_pend_i ? block_log2_pend_i : block_log2_active_i), clk_i,
              rst_ni)

endmodule
