// Frequency integrator of timing recovery
//
// fsum takes istep - centre, zero while the loop is held and the kick at a
// slide, and a clock later acc takes acc + fsum saturated to ACC_W bits.
// Both are carry-select adders. Every part of PART_W bits is summed for
// either carry straight from the registers and the carries between parts
// only select, so no select or wide fan-out sits in front of a carry chain.
// The bounds are tested on both candidates of the top part, beside its carry.
module tdr_tr_integrator #(
    parameter int ISTEP_W = 48,
    parameter int CENTRE_W = 36,
    parameter int ACC_W = 41,
    parameter int KICK_SHIFT = 37,
    parameter int PART_W = 13
) (
    input  logic                       clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       clear_i,
    input  logic                       held_i,
    input  logic                       slide_i,
    input  logic                       drop_i,
    input  logic signed [ ISTEP_W-1:0] istep_i,
    input  logic signed [CENTRE_W-1:0] centre_i,
    output logic signed [   ACC_W-1:0] acc_o
);

  `include "tdr_assert.svh"

  localparam int FSUM_W = ISTEP_W + 1;
  localparam int FSUM_PARTS = (FSUM_W + PART_W - 1) / PART_W;
  localparam int SUM_W = FSUM_W + 1;
  localparam int SUM_PARTS = (SUM_W + PART_W - 1) / PART_W;
  localparam int TOP_LOW = (SUM_PARTS - 1) * PART_W;
  localparam int GUARD_W = SUM_W - ACC_W + 1;
  localparam logic signed [FSUM_W-1:0] KICK = FSUM_W'(64'sd1 <<< KICK_SHIFT);
  localparam logic signed [ACC_W-1:0] ACC_MAX = ACC_W'((64'sd1 <<< (ACC_W - 1)) - 64'sd1);
  localparam logic signed [ACC_W-1:0] ACC_MIN = ACC_W'(-(64'sd1 <<< (ACC_W - 1)));

  function automatic logic signed [ACC_W-1:0] saturate(logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(ACC_MAX)) begin
      return ACC_MAX;
    end else if (value < SUM_W'(ACC_MIN)) begin
      return ACC_MIN;
    end
    return ACC_W'(value);
  endfunction

  // istep - centre, as istep + ~centre with a carry into the first part
  logic signed [FSUM_W-1:0] istep_wide;
  logic [FSUM_W-1:0] centre_inverse;
  logic signed [FSUM_W-1:0] fsum_next;
  // The first part's carry is fixed and the top part's carry goes nowhere, so
  // synthesis drops the candidates that are never picked
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][FSUM_W-1:0] fsum_choice;
  logic [1:0][FSUM_PARTS-1:0] fsum_choice_carry;
  logic [FSUM_PARTS:0] fsum_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [FSUM_W-1:0] fsum_q;

  assign istep_wide = FSUM_W'(istep_i);
  assign centre_inverse = ~FSUM_W'(centre_i);
  assign fsum_carry[0] = 1'b1;

  for (genvar p = 0; p < FSUM_PARTS; p++) begin : g_fsum_part
    localparam int LOW = p * PART_W;
    localparam int WIDTH = (p == FSUM_PARTS - 1) ? FSUM_W - LOW : PART_W;

    for (genvar c = 0; c < 2; c++) begin : g_carry
      assign {fsum_choice_carry[c][p], fsum_choice[c][LOW+:WIDTH]} =
          {1'b0, istep_wide[LOW+:WIDTH]} + {1'b0, centre_inverse[LOW+:WIDTH]} + (WIDTH + 1)'(c);
    end

    assign fsum_carry[p+1] = fsum_carry[p] ? fsum_choice_carry[1][p] : fsum_choice_carry[0][p];
    assign fsum_next[LOW+:WIDTH] = fsum_carry[p] ? fsum_choice[1][LOW+:WIDTH]
        : fsum_choice[0][LOW+:WIDTH];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsum_q <= '0;
    end else if (clear_i || held_i) begin
      fsum_q <= '0;
    end else if (slide_i) begin
      fsum_q <= drop_i ? KICK : -KICK;
    end else begin
      fsum_q <= fsum_next;
    end
  end

  // acc + fsum with saturation
  logic signed [SUM_W-1:0] acc_wide;
  logic signed [SUM_W-1:0] fsum_wide;
  // As above, and the sum's bits over ACC_W go nowhere, because the bounds
  // are tested on the candidates
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][SUM_W-1:0] sum_choice;
  logic [1:0][SUM_PARTS-1:0] sum_choice_carry;
  logic [SUM_PARTS:0] sum_carry;
  logic [SUM_W-1:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] above_choice;
  logic [1:0] below_choice;
  logic above;
  logic below;
  logic signed [ACC_W-1:0] acc_d;
  logic signed [ACC_W-1:0] acc_q;

  assign acc_wide = SUM_W'(acc_q);
  assign fsum_wide = SUM_W'(fsum_q);
  assign sum_carry[0] = 1'b0;

  for (genvar p = 0; p < SUM_PARTS; p++) begin : g_sum_part
    localparam int LOW = p * PART_W;
    localparam int WIDTH = (p == SUM_PARTS - 1) ? SUM_W - LOW : PART_W;

    for (genvar c = 0; c < 2; c++) begin : g_carry
      assign {sum_choice_carry[c][p], sum_choice[c][LOW+:WIDTH]} =
          {1'b0, acc_wide[LOW+:WIDTH]} + {1'b0, fsum_wide[LOW+:WIDTH]} + (WIDTH + 1)'(c);
    end

    assign sum_carry[p+1]  = sum_carry[p] ? sum_choice_carry[1][p] : sum_choice_carry[0][p];
    assign sum[LOW+:WIDTH] = sum_carry[p] ? sum_choice[1][LOW+:WIDTH] : sum_choice[0][LOW+:WIDTH];
  end

  // The guard bits lie in the top part, so each candidate of that part
  // carries its own bounds test
  for (genvar c = 0; c < 2; c++) begin : g_bounds
    logic [GUARD_W-1:0] guard;

    assign guard = sum_choice[c][SUM_W-1-:GUARD_W];
    assign above_choice[c] = !guard[GUARD_W-1] && (guard != '0);
    assign below_choice[c] = guard[GUARD_W-1] && (guard != '1);
  end

  assign above = sum_carry[SUM_PARTS-1] ? above_choice[1] : above_choice[0];
  assign below = sum_carry[SUM_PARTS-1] ? below_choice[1] : below_choice[0];

  always_comb begin
    if (above) begin
      acc_d = ACC_MAX;
    end else if (below) begin
      acc_d = ACC_MIN;
    end else begin
      acc_d = ACC_W'(sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (clear_i) begin
      acc_q <= '0;
    end else begin
      acc_q <= acc_d;
    end
  end

  assign acc_o = acc_q;

  if (SUM_W - GUARD_W < TOP_LOW) begin : g_bad_parts
    $error("tdr_tr_integrator: the guard bits do not fit the top part");
  end

  // The parts against the plain operators
  `TDR_ASSERT(fsum_parts, fsum_next == FSUM_W'(istep_i) - FSUM_W'(centre_i), clk_i, rst_ni)
  `TDR_ASSERT(acc_parts, acc_d == saturate(SUM_W'(acc_q) + SUM_W'(fsum_q)), clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(acc_known, acc_o, clk_i, rst_ni)

endmodule
