// Smith predictor of tr: the Farrow phase lead of the words inside cdc
//
// The synthesizer words written while their ADC blocks pass cdc have not yet
// moved the samples at tr's input. We keep a running sum of those words'
// offsets from the nominal word, turn it into a phase in Farrow units with a
// single floor, and hand tr the change of that phase per beat, which tr
// subtracts from tau. A word leaves the sum as the beats sampled at it arrive.
module tdr_tr_predict
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8,
    parameter int LEAD_W = 17
) (
    input  logic                      clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      clear_i,
    input  logic        [SYNTH_W-1:0] word_i,
    output logic signed [ LEAD_W-1:0] lead_o
);

  `include "tdr_assert.svh"

  localparam int N = SYM_PER_CLK;
  localparam int LOG2_N = $clog2(N);

  // The window holds the words that cdc adds to the path, one more than its
  // latency because its sample delay of half a beat centres each word's
  // arrival a clock later. Four clocks of the old path go to the line,
  // difference, sum and lead registers, so the newest word is tapped that
  // much shallower.
  localparam int OLD_PATH = SYNTH_RESPONSE + fe_latency(N);
  localparam int WINDOW = tr_synth_delay(N) - OLD_PATH + 1;
  localparam int PIPE_DEPTH = 4;
  localparam int ENTRY_TAP = OLD_PATH - PIPE_DEPTH;
  localparam int LEAVE_TAP = ENTRY_TAP + WINDOW;
  localparam int LINE_DEPTH = LEAVE_TAP + 1;

  // A word LSB moves tau by N * 2^-13 per beat
  localparam int PHASE_SHIFT = 13 - LOG2_N;
  localparam int DIFF_W = SYNTH_W + 1;
  localparam int SUM_W = SYNTH_W + $clog2(WINDOW);
  localparam int WINDOW_PHASE_W = SUM_W - PHASE_SHIFT;
  localparam int CHANGE_W = WINDOW_PHASE_W + 1;
  localparam int LEAD_LIMIT = 1 << (LEAD_W - 2);
  localparam logic [SYNTH_W-1:0] WORD_NOMINAL = SYNTH_W'(1 << (SYNTH_W - 1));

  // Word history. The line takes the clear a cycle late, which keeps its
  // flops off the tree of the clear input. What it holds in that cycle only
  // reaches diff_q, which both clears zero.
  logic clear_q;
  logic [LINE_DEPTH-1:0][SYNTH_W-1:0] line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= {LINE_DEPTH{WORD_NOMINAL}};
    end else if (clear_q) begin
      line_q <= {LINE_DEPTH{WORD_NOMINAL}};
    end else begin
      line_q <= {line_q[LINE_DEPTH-2:0], word_i};
    end
  end

  // Entering word less leaving word
  logic signed [DIFF_W-1:0] diff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_q <= '0;
    end else if (clear_i || clear_q) begin
      diff_q <= '0;
    end else begin
      diff_q <= $signed({1'b0, line_q[ENTRY_TAP]}) - $signed({1'b0, line_q[LEAVE_TAP]});
    end
  end

  // Window sum of offsets from the nominal word
  logic signed [SUM_W-1:0] sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else if (clear_i) begin
      sum_q <= '0;
    end else begin
      sum_q <= sum_q + SUM_W'(diff_q);
    end
  end

  // Phase of the window, floored once, and its change per beat
  logic signed [WINDOW_PHASE_W-1:0] phase;
  logic signed [WINDOW_PHASE_W-1:0] phase_q;
  logic signed [CHANGE_W-1:0] change;
  logic signed [LEAD_W-1:0] lead_d;
  logic signed [LEAD_W-1:0] lead_q;

  assign phase  = WINDOW_PHASE_W'(sum_q >>> PHASE_SHIFT);
  assign change = CHANGE_W'(phase) - CHANGE_W'(phase_q);

  always_comb begin
    if (change > CHANGE_W'(LEAD_LIMIT)) begin
      lead_d = LEAD_W'(LEAD_LIMIT);
    end else if (change < -CHANGE_W'(LEAD_LIMIT)) begin
      lead_d = -LEAD_W'(LEAD_LIMIT);
    end else begin
      lead_d = LEAD_W'(change);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      lead_q  <= '0;
    end else if (clear_i) begin
      phase_q <= '0;
      lead_q  <= '0;
    end else begin
      phase_q <= phase;
      lead_q  <= lead_d;
    end
  end

  assign lead_o = lead_q;

  if (WINDOW != cdc_latency(N) + 1) begin : g_bad_window
    $error("tdr_tr_predict: the window does not match cdc_latency");
  end

  if (ENTRY_TAP < 0) begin : g_bad_tap
    $error("tdr_tr_predict: the old path is shorter than the pipeline");
  end

  // Invariants
  `TDR_ASSERT_NEVER(lead_range, (lead_q > LEAD_W'(LEAD_LIMIT)) || (lead_q < -LEAD_W'(LEAD_LIMIT)),
                    clk_i, rst_ni)
  `TDR_ASSERT_NEVER(
      sum_range,
      (sum_q > SUM_W'(WINDOW) * SUM_W'((1 << (SYNTH_W - 1)) - 1)) || (sum_q < -SUM_W'(WINDOW) * SUM_W'(1 << (SYNTH_W - 1))),
      clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(lead_known, lead_o, clk_i, rst_ni)

endmodule
