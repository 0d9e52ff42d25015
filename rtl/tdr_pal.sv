// Polarization aligner
//
// The leading equalizer output (transmitted x) passes through a fixed delay,
// and the lagging one is read from a short history at D symbols ahead, so the
// output pairs are aligned 4D symbols at the x position and the sideband needs
// only a plain delay. The y read point moves by the slips between the two
// halves of a pair, counted over every slip mark in reach, and a pair whose y
// half was dropped is erased. The PPM pair phase is sent on the output beats
// and corrected from violation counts, and tdr_pal_lead tests the assignment
// in PS-QPSK.
module tdr_pal
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  sym_t      [SYM_PER_CLK-1:0] x_i,
    input  sym_t      [SYM_PER_CLK-1:0] y_i,
    input  logic      [SYM_PER_CLK-1:0] erase_i,
    input  side_t                       side_i,
    input  format_e                     format_pend_i,
    input  pal_cfg_t                    cfg_pend_i,
    input  logic                        cfg_force_i,
    // Only the polarization delay of the link settings is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  link_cfg_t                   link_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        pol_swap_i,
    output sym_t      [SYM_PER_CLK-1:0] x_o,
    output sym_t      [SYM_PER_CLK-1:0] y_o,
    output logic      [SYM_PER_CLK-1:0] erase_o,
    output side_t                       side_o,
    output pal_stat_t                   stat_o
);

  `include "tdr_assert.svh"

  localparam int N = SYM_PER_CLK;
  localparam int LATENCY = pal_latency(N);
  // Beats of lagging history ahead of the output beat
  localparam int AHEAD = LATENCY - 2;
  localparam int HISTORY = AHEAD + 1;
  // Largest read offset near slips either way
  localparam int OFFSET_MAX = 4;
  localparam int OFFSETS = 2 * OFFSET_MAX + 1;
  localparam int OFFSET_FRONT = OFFSET_MAX + 1;
  localparam int WINDOW = OFFSET_MAX + N * HISTORY;
  localparam int PREFIX_SPAN = OFFSET_FRONT + N * HISTORY;
  localparam int PREFIX_W = $clog2(HISTORY + 1) + 1;
  localparam int STEP_W = PREFIX_W + 2;
  localparam int SHIFT_STAGES = $clog2(MAX_POL_DELAY + 1);
  localparam int SYM_BITS = $bits(sym_t);
  localparam int VIOLATION_W = $clog2(N + 1);
  localparam int HOLD_W = $bits(cfg_pend_i.ppm_hold);
  localparam int PPM_POWER = QPSK_AMPLITUDE;

  typedef logic signed [PREFIX_W-1:0] prefix_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic [SYM_BITS-1:0] sym_bits_t;
  typedef logic [VIOLATION_W-1:0] count_t;
  typedef logic [SYM_W:0] energy_t;

  function automatic energy_t magnitude(logic signed [SYM_W-1:0] value);
    logic signed [SYM_W:0] wide;
    wide = {value[SYM_W-1], value};
    return (wide < 0) ? energy_t'(-wide) : energy_t'(wide);
  endfunction

  // Link delay
  logic [DELAY_W-1:0] delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
    end else if (link_i.pol_delay > DELAY_W'(MAX_POL_DELAY)) begin
      delay_q <= DELAY_W'(MAX_POL_DELAY);
    end else begin
      delay_q <= link_i.pol_delay;
    end
  end

  // Polarization assignment
  sym_t [N-1:0] lead;
  sym_t [N-1:0] lag;

  assign lead = pol_swap_i ? y_i : x_i;
  assign lag  = pol_swap_i ? x_i : y_i;

  // Histories, entry 0 is the newest beat
  sym_t  [HISTORY-1:0][N-1:0] lag_q;
  logic  [HISTORY-1:0][N-1:0] erase_q;
  side_t [HISTORY-1:0]        side_q;

  always_ff @(posedge clk_i) begin
    lag_q[0] <= lag;
    for (int i = 1; i < HISTORY; i++) begin
      lag_q[i] <= lag_q[i-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_q <= '0;
      side_q  <= '0;
    end else if (clear_i) begin
      erase_q <= '0;
      side_q  <= '0;
    end else begin
      erase_q[0] <= erase_i;
      side_q[0]  <= side_i;
      for (int i = 1; i < HISTORY; i++) begin
        erase_q[i] <= erase_q[i-1];
        side_q[i]  <= side_q[i-1];
      end
    end
  end

  // Leading delay, one beat short of the output register
  sym_t [HISTORY-1:0][N-1:0] lead_q;
  sym_t [N-1:0] lead_late;

  always_ff @(posedge clk_i) begin
    lead_q[0] <= lead;
    for (int i = 1; i < HISTORY; i++) begin
      lead_q[i] <= lead_q[i-1];
    end
  end

  assign lead_late = lead_q[HISTORY-1];

  // Lagging window. The output beat starts at position OFFSET_MAX, and the
  // positions in front of it are only reached with D = 0, where they are unused.
  sym_t [WINDOW-1:0] window;
  logic [WINDOW-1:0] window_erase;

  always_comb begin
    for (int j = 0; j < OFFSET_MAX; j++) begin
      window[j] = '0;
      window_erase[j] = 1'b0;
    end
    for (int i = 0; i < HISTORY; i++) begin
      for (int k = 0; k < N; k++) begin
        window[OFFSET_MAX+N*i+k] = lag_q[HISTORY-1-i][k];
        window_erase[OFFSET_MAX+N*i+k] = erase_q[HISTORY-1-i][k];
      end
    end
  end

  // Barrel shift by D, one stage per delay bit
  for (genvar b = 0; b <= SHIFT_STAGES; b++) begin : g_shift
    sym_t [WINDOW-1:0] level;
    logic [WINDOW-1:0] level_erase;

    if (b == 0) begin : g_window
      assign level = window;
      assign level_erase = window_erase;
    end else begin : g_stage
      always_comb begin
        for (int j = 0; j < WINDOW; j++) begin
          if (delay_q[b-1] && (j + (1 << (b - 1)) < WINDOW)) begin
            level[j] = g_shift[b-1].level[j+(1<<(b-1))];
            level_erase[j] = g_shift[b-1].level_erase[j+(1<<(b-1))];
          end else begin
            level[j] = g_shift[b-1].level[j];
            level_erase[j] = g_shift[b-1].level_erase[j];
          end
        end
      end
    end
  end

  sym_t [WINDOW-1:0] shifted;
  logic [WINDOW-1:0] shifted_erase;

  assign shifted = g_shift[SHIFT_STAGES].level;
  assign shifted_erase = g_shift[SHIFT_STAGES].level_erase;

  // Slip marks of the window, one clock ahead of their use. The newest mark
  // is still on side_i then, so entry 0 of the marks is the input beat.
  side_t [HISTORY-1:0] marks;

  always_comb begin
    marks[0] = side_i;
    for (int i = 1; i < HISTORY; i++) begin
      marks[i] = side_q[i-1];
    end
  end

  // Net slip count (inserts less drops) in front of every beat, kept modulo
  // 2^PREFIX_W beside the sideband history. Only differences across the
  // window are used, and they stay far inside that range.
  prefix_t                   count_q;
  prefix_t [    HISTORY-2:0] base_q;
  prefix_t [      HISTORY:0] base;
  prefix_t [PREFIX_SPAN-1:0] prefix;

  // Both neighbours of the count are formed from the register, so the input
  // mark only selects one
  always_comb begin
    if (!(side_i.valid && side_i.slip.valid)) begin
      base[0] = count_q;
    end else if (side_i.slip_drop) begin
      base[0] = count_q - prefix_t'(1);
    end else begin
      base[0] = count_q + prefix_t'(1);
    end
    base[1] = count_q;
    for (int i = 2; i <= HISTORY; i++) begin
      base[i] = base_q[i-2];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      base_q  <= '0;
    end else if (clear_i) begin
      count_q <= '0;
      base_q  <= '0;
    end else begin
      count_q   <= base[0];
      base_q[0] <= count_q;
      for (int i = 1; i < HISTORY - 1; i++) begin
        base_q[i] <= base_q[i-1];
      end
    end
  end

  // Beat i of the window is marks[HISTORY-1-i], which starts at base[HISTORY-i]
  // and ends at base[HISTORY-1-i]
  always_comb begin
    for (int j = 0; j < OFFSET_FRONT; j++) begin
      prefix[j] = '0;
    end
    for (int i = 0; i < HISTORY; i++) begin
      for (int k = 0; k < N; k++) begin
        prefix[OFFSET_FRONT+N*i+k] = (k >= int'(marks[HISTORY-1-i].slip.lane)) ? base[HISTORY-1-i]
                                                                              : base[HISTORY-i];
      end
    end
  end

  for (genvar b = 0; b <= SHIFT_STAGES; b++) begin : g_prefix_shift
    prefix_t [PREFIX_SPAN-1:0] level;

    if (b == 0) begin : g_window
      assign level = prefix;
    end else begin : g_stage
      always_comb begin
        for (int j = 0; j < PREFIX_SPAN; j++) begin
          if (delay_q[b-1] && (j + (1 << (b - 1)) < PREFIX_SPAN)) begin
            level[j] = g_prefix_shift[b-1].level[j+(1<<(b-1))];
          end else begin
            level[j] = g_prefix_shift[b-1].level[j];
          end
        end
      end
    end
  end

  prefix_t [PREFIX_SPAN-1:0] prefix_ahead;

  assign prefix_ahead = g_prefix_shift[SHIFT_STAGES].level;

  // Read offset of every lane. f(o) is how many transmitted symbols position
  // n + D + o lies past the y half of pair n, and never falls as o grows. The
  // y half is at the first o with f(o) = 0, and a step over 0 means that it was
  // dropped.
  logic [N-1:0][OFFSETS-1:0] select_d;
  logic [N-1:0]              unmatched_d;

  always_comb begin
    for (int k = 0; k < N; k++) begin
      logic [OFFSETS:0] reached;
      logic [OFFSETS:1] exact;
      logic             found;
      for (int o = 0; o <= OFFSETS; o++) begin
        prefix_t slips;
        step_t   excess;
        slips = prefix_ahead[k+o] - prefix[OFFSET_FRONT+k];
        excess = step_t'(o - OFFSET_FRONT) - step_t'(slips);
        reached[o] = excess >= step_t'(0);
        if (o > 0) begin
          exact[o] = excess == step_t'(0);
        end
      end
      // Entry 0 of reached and exact is the offset below the range
      for (int o = 0; o < OFFSETS; o++) begin
        if (o == 0) begin
          select_d[k][o] = reached[1];
        end else if (o == OFFSETS - 1) begin
          select_d[k][o] = !reached[o];
        end else begin
          select_d[k][o] = reached[o+1] && !reached[o];
        end
      end
      // f steps by at most 2, so it meets 0 exactly when its first
      // non-negative value in the range is 0
      found = |exact[OFFSETS:1];
      unmatched_d[k] = reached[0] || !found;
      if (delay_q == '0) begin
        select_d[k] = OFFSETS'(1) << OFFSET_MAX;
        unmatched_d[k] = 1'b0;
      end
    end
  end

  logic [N-1:0][OFFSETS-1:0] select;
  logic [N-1:0]              unmatched;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select <= '0;
      unmatched <= '0;
    end else if (clear_i) begin
      select <= '0;
      unmatched <= '0;
    end else begin
      select <= select_d;
      unmatched <= unmatched_d;
    end
  end

  // Output pick, an AND-OR over the one-hot offset
  sym_bits_t [N-1:0] lag_bits;
  logic      [N-1:0] erase_pick;

  always_comb begin
    for (int k = 0; k < N; k++) begin
      lag_bits[k]   = '0;
      erase_pick[k] = 1'b0;
      for (int o = 0; o < OFFSETS; o++) begin
        lag_bits[k]   = lag_bits[k] | (sym_bits_t'(shifted[k+o]) & {SYM_BITS{select[k][o]}});
        erase_pick[k] = erase_pick[k] | (shifted_erase[k+o] & select[k][o]);
      end
    end
  end

  // Output register
  side_t side_out;
  logic  lead_phase;

  always_comb begin
    side_out = side_q[HISTORY-1];
    side_out.commit_y = '0;
    side_out.frame_y = '0;
    side_out.pair_phase = lead_phase;
  end

  always_ff @(posedge clk_i) begin
    x_o <= lead_late;
    for (int k = 0; k < N; k++) begin
      y_o[k] <= sym_t'(lag_bits[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_o <= '0;
      side_o  <= '0;
    end else if (clear_i) begin
      erase_o <= '0;
      side_o  <= '0;
    end else begin
      erase_o <= erase_q[HISTORY-1] | erase_pick | unmatched;
      side_o  <= side_out;
    end
  end

  // Generation at the output
  localparam int FORMAT_W = $bits(format_e);

  logic     [FORMAT_W-1:0] format_old;
  logic     [FORMAT_W-1:0] format_new;
  mark_t                   bound;
  pal_cfg_t                cfg_new;
  // Only the newest hold matters, so the old set stays unused. The bounds are
  // formed here from the output register, because at N = 64 their lane
  // compares load the pins of the trackers beyond their budget.
  /* verilator lint_off UNUSEDSIGNAL */
  pal_cfg_t                cfg_old;
  mark_t                   format_bound;
  mark_t                   cfg_bound;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bound = cfg_force_i ? '{valid: 1'b1, lane: '0} : side_o.commit_x;

  tdr_gen_track #(
      .cfg_t(logic [FORMAT_W-1:0])
  ) u_format_track (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .pend_i  (format_pend_i),
      .force_i (cfg_force_i),
      .commit_i(side_o.commit_x),
      .old_o   (format_old),
      .new_o   (format_new),
      .bound_o (format_bound)
  );

  tdr_gen_track #(
      .cfg_t(pal_cfg_t)
  ) u_cfg_track (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .pend_i  (cfg_pend_i),
      .force_i (cfg_force_i),
      .commit_i(side_o.commit_x),
      .old_o   (cfg_old),
      .new_o   (cfg_new),
      .bound_o (cfg_bound)
  );

  // Violation counts of the output beat
  logic   [N-1:0] powered_x;
  logic   [N-1:0] powered_y;
  logic   [N-1:0] lane_ppm;
  logic           beat_clean;
  count_t         violations_even;
  count_t         violations_odd;

  always_comb begin
    for (int k = 0; k < N; k++) begin
      powered_x[k] = (magnitude(x_o[k].re) + magnitude(x_o[k].im)) >= energy_t'(PPM_POWER);
      powered_y[k] = (magnitude(y_o[k].re) + magnitude(y_o[k].im)) >= energy_t'(PPM_POWER);
      lane_ppm[k] = (bound.valid && (k >= int'(bound.lane))) ? (format_e'(format_new) == FMT_PPM_QPSK)
                                                            : (format_e'(format_old) == FMT_PPM_QPSK);
    end
  end

  // Both phases count N/2 - 1 pairs, so the last even pair is left out
  always_comb begin
    violations_even = '0;
    violations_odd  = '0;
    for (int k = 0; k + 2 < N; k++) begin
      count_t pair;
      pair = count_t'(powered_x[k] == powered_x[k+1]) + count_t'(powered_y[k] == powered_y[k+1]);
      if (k % 2 == 0) begin
        violations_even = violations_even + pair;
      end else begin
        violations_odd = violations_odd + pair;
      end
    end
  end

  assign beat_clean = side_o.valid && (&lane_ppm) && !(|erase_o) && !side_o.slip.valid
                    && !side_o.commit_x.valid && !cfg_force_i;

  // Counts against the beat's own phase
  logic   check_q;
  count_t violations_now_q;
  count_t violations_other_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
      violations_now_q <= '0;
      violations_other_q <= '0;
    end else if (clear_i) begin
      check_q <= 1'b0;
      violations_now_q <= '0;
      violations_other_q <= '0;
    end else begin
      check_q <= beat_clean;
      violations_now_q <= side_o.pair_phase ? violations_odd : violations_even;
      violations_other_q <= side_o.pair_phase ? violations_even : violations_odd;
    end
  end

  // Pair phase and its correction. phase_q is the phase of lane 0 of the beat
  // entering the output register. A beat counted in clock t is compared in
  // t + 1, when the beat behind it has already taken its phase, so a fix made
  // in t applies to the beat counted in t + 1 through fix_q.
  logic                phase_d;
  logic                phase_q;
  logic   [HOLD_W-1:0] hold_d;
  logic   [HOLD_W-1:0] hold_q;
  logic                fix_d;
  logic                fix_q;
  count_t              violations_now;
  count_t              violations_other;

  assign violations_now   = fix_q ? violations_other_q : violations_now_q;
  assign violations_other = fix_q ? violations_now_q : violations_other_q;

  always_comb begin
    hold_d = hold_q;
    fix_d  = 1'b0;
    if (check_q && (cfg_new.ppm_hold != '0)) begin
      if (violations_other < violations_now) begin
        if (hold_q + HOLD_W'(1) >= cfg_new.ppm_hold) begin
          hold_d = '0;
          fix_d  = 1'b1;
        end else begin
          hold_d = hold_q + HOLD_W'(1);
        end
      end else if ((violations_other > violations_now) && (hold_q != '0)) begin
        hold_d = hold_q - HOLD_W'(1);
      end
    end
  end

  assign lead_phase = cfg_force_i ? 1'b0 : phase_q ^ fix_d;

  always_comb begin
    phase_d = lead_phase;
    if (side_out.valid) begin
      if (side_out.commit_x.valid) begin
        phase_d = side_out.commit_x.lane[0]
                ^ (side_out.slip.valid && (side_out.slip.lane >= side_out.commit_x.lane));
      end else begin
        phase_d = lead_phase ^ side_out.slip.valid;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
      hold_q  <= '0;
      fix_q   <= 1'b0;
    end else if (clear_i) begin
      phase_q <= 1'b0;
      hold_q  <= '0;
      fix_q   <= 1'b0;
    end else begin
      phase_q <= phase_d;
      hold_q  <= hold_d;
      fix_q   <= fix_d;
    end
  end

  // PS-QPSK lead test. The other hypothesis pairs the lagging output at the
  // x position with the leading one D symbols later, read from the lead history.
  localparam int LANE_BITS = $clog2(N);

  int   other_beat;
  int   other_lane;
  sym_t other_lag;
  sym_t other_lead_q;
  sym_t other_lag_q;
  logic lead_check;
  logic swap_q;
  logic lead_swap;

  assign other_beat = int'(delay_q) >> LANE_BITS;
  assign other_lane = int'(delay_q) & (N - 1);

  always_comb begin
    other_lag = lead_q[HISTORY-1][0];
    for (int i = 0; i < HISTORY; i++) begin
      for (int k = 0; k < N; k++) begin
        if ((other_beat == i) && (other_lane == k)) begin
          other_lag = lead_q[HISTORY-1-i][k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    other_lead_q <= lag_q[HISTORY-1][0];
    other_lag_q  <= other_lag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_q <= 1'b0;
    end else begin
      swap_q <= pol_swap_i;
    end
  end

  assign lead_check = side_o.valid && !erase_o[0] && (delay_q != '0)
                    && ((bound.valid && (bound.lane == '0)) ? (format_e'(format_new) == FMT_PS_QPSK)
                                                             : (format_e'(format_old) == FMT_PS_QPSK));

  tdr_pal_lead u_lead (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i || (swap_q != pol_swap_i)),
      .check_i     (lead_check),
      .lead_i      (x_o[0]),
      .lag_i       (y_o[0]),
      .other_lead_i(other_lead_q),
      .other_lag_i (other_lag_q),
      .swap_o      (lead_swap)
  );

  assign stat_o = '{lead_swap: lead_swap, ppm_fix: fix_q, ppm_phase: phase_q};

  // Assertions
  `TDR_ASSERT_KNOWN(a_side_valid_known, side_o.valid, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(a_erase_known, erase_o, clk_i, rst_ni)
  `TDR_ASSERT_NEVER(a_y_marks_cleared, side_o.commit_y.valid || side_o.frame_y.valid, clk_i, rst_ni)
  `TDR_ASSERT(
      a_delay_range,
      (link_i.pol_delay == '0) || ((link_i.pol_delay >= DELAY_W'(MIN_POL_DELAY)) && (link_i.pol_delay <= DELAY_W'(MAX_POL_DELAY))),
      clk_i, rst_ni)
  for (genvar k = 0; k < N; k++) begin : g_assert
    `TDR_ASSERT(a_offset_onehot, $onehot(select_d[k]), clk_i, rst_ni)
  end

endmodule
