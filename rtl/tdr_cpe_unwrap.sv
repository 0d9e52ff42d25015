// Parallel unwrap of the combined phase estimates
//
// Each lane's estimate, within -pi/4 to pi/4, is compared with the lane before
// it (lane 0 with the last lane of the previous beat). A step past pi/4 counts
// one quadrant up or down, and a prefix tree over the lanes adds the quadrant
// steps to the count carried from the previous beat. Slips are flagged a clock
// after the phase, from the registered step and threshold. Every input is
// registered first, the clear and freshness with them, so the unwrap runs a
// clock after its inputs as a whole.
module tdr_cpe_unwrap
  import tdr_pkg::*;
#(
    parameter int N = 8
) (
    input  logic                 clk_i,
    // Assertions sample the reset in their disable condition, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 clear_i,
    input  phase_t [    2*N-1:0] estimate_i,
    input  logic   [    2*N-1:0] estimate_valid_i,
    input  logic                 fresh_estimate_i,
    input  logic                 fresh_step_i,
    input  logic                 valid_step_i,
    input  logic   [PHASE_W-1:0] threshold_i,
    output phase_t [    2*N-1:0] phase_o,
    output phase_t [    2*N-1:0] phase_copy_o,
    output logic   [    2*N-1:0] slip_o
);

  `include "tdr_assert.svh"

  localparam int LANES = 2 * N;
  localparam int LANE_LOG2 = $clog2(N);
  localparam int QUARTER = 1 << (PHASE_W - 2);
  localparam int EIGHTH = 1 << (PHASE_W - 3);

  // Copies of the beat flags and the threshold, one per group of lanes
  localparam int GROUP = 8;
  localparam int GROUPS = (LANES + GROUP - 1) / GROUP;

  // Input registers
  phase_t [LANES-1:0] estimate_in_q;
  logic [LANES-1:0] estimate_valid_in_q;
  logic clear_q;
  logic [GROUPS-1:0] fresh_estimate_q;
  logic [GROUPS-1:0] fresh_step_q;
  logic [GROUPS-1:0] valid_step_q;
  logic [GROUPS-1:0][PHASE_W-1:0] threshold_q;

  always_ff @(posedge clk_i) begin
    estimate_in_q <= estimate_i;
    threshold_q   <= {GROUPS{threshold_i}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_valid_in_q <= '0;
      clear_q <= 1'b0;
      fresh_estimate_q <= '0;
      fresh_step_q <= '0;
      valid_step_q <= '0;
    end else begin
      estimate_valid_in_q <= estimate_valid_i;
      clear_q <= clear_i;
      fresh_estimate_q <= {GROUPS{fresh_estimate_i}};
      fresh_step_q <= {GROUPS{fresh_step_i}};
      valid_step_q <= {GROUPS{valid_step_i}};
    end
  end


  // Quadrant step against the previous symbol
  logic signed [LANES-1:0][PHASE_W-1:0] estimate;
  logic [LANES-1:0] estimate_valid;
  logic signed [1:0][PHASE_W-1:0] last_estimate_q;
  logic [1:0] last_valid_q;
  logic signed [LANES-1:0][PHASE_W-1:0] estimate_q;
  logic [LANES-1:0][1:0] turn_q;
  logic signed [LANES-1:0][PHASE_W-1:0] step_q;
  logic [LANES-1:0] pair_valid_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_step
    localparam int FIRST = (lane < N) ? 0 : N;
    logic signed [PHASE_W-1:0] previous;
    logic previous_valid;
    logic signed [PHASE_W:0] difference;
    logic [1:0] turn;
    logic both_valid;

    assign estimate_valid[lane] = estimate_valid_in_q[lane] && fresh_estimate_q[lane/GROUP];
    assign estimate[lane] = estimate_valid[lane] ? $signed(estimate_in_q[lane]) : '0;

    if (lane == FIRST) begin : g_first
      assign previous = last_estimate_q[lane/N];
      assign previous_valid = last_valid_q[lane/N];
    end else begin : g_next
      assign previous = estimate[lane-1];
      assign previous_valid = estimate_valid[lane-1];
    end

    assign both_valid = estimate_valid[lane] && previous_valid;
    assign difference = (PHASE_W + 1)'($signed(estimate[lane])) - (PHASE_W + 1)'(previous);
    assign turn = !both_valid ? 2'd0 : (difference >= (PHASE_W + 1)'(EIGHTH)) ? 2'd3 :
        (difference < -(PHASE_W + 1)'(EIGHTH)) ? 2'd1 : 2'd0;

    always_ff @(posedge clk_i) begin
      estimate_q[lane] <= estimate[lane];
      turn_q[lane] <= turn;
      step_q[lane] <= PHASE_W'(difference) + PHASE_W'(turn == 2'd3 ? -QUARTER :
                                                          turn == 2'd1 ? QUARTER : 0);
      pair_valid_q[lane] <= both_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_estimate_q <= '0;
      last_valid_q <= '0;
    end else if (clear_q) begin
      last_estimate_q <= '0;
      last_valid_q <= '0;
    end else begin
      last_estimate_q <= {estimate[LANES-1], estimate[N-1]};
      last_valid_q <= {estimate_valid[LANES-1], estimate_valid[N-1]};
    end
  end

  // Running quadrant count by a prefix over the lanes
  logic [1:0][1:0] quadrant_q;
  logic [LANES-1:0][1:0] quadrant;
  phase_t [LANES-1:0] phase_d;
  phase_t [LANES-1:0] phase_q;
  phase_t [LANES-1:0] phase_copy_q;
  logic [LANES-1:0][PHASE_W-1:0] magnitude_q;
  logic [LANES-1:0] counted_q;
  logic [LANES-1:0] slip_d;
  logic [LANES-1:0] slip_q;


  for (genvar pol = 0; pol < 2; pol++) begin : g_quadrant
    logic [LANE_LOG2:0][N-1:0][1:0] level;

    for (genvar lane = 0; lane < N; lane++) begin : g_turn
      assign level[0][lane] = fresh_step_q[(pol*N+lane)/GROUP] ? turn_q[pol*N+lane] : 2'd0;
    end

    for (genvar l = 0; l < LANE_LOG2; l++) begin : g_level
      for (genvar lane = 0; lane < N; lane++) begin : g_lane
        if (lane >= (1 << l)) begin : g_add
          assign level[l+1][lane] = level[l][lane] + level[l][lane-(1<<l)];
        end else begin : g_pass
          assign level[l+1][lane] = level[l][lane];
        end
      end
    end

    for (genvar lane = 0; lane < N; lane++) begin : g_count
      assign quadrant[pol*N+lane] = quadrant_q[pol] + level[LANE_LOG2][lane];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_phase
    assign phase_d[lane] = !fresh_step_q[lane/GROUP] ? '0 :
        phase_t'(estimate_q[lane]) + {quadrant[lane], {(PHASE_W - 2) {1'b0}}};
    assign slip_d[lane] = counted_q[lane] && magnitude_q[lane] > threshold_q[lane/GROUP];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quadrant_q <= '0;
      phase_q <= '0;
      phase_copy_q <= '0;
      counted_q <= '0;
      slip_q <= '0;
    end else begin
      quadrant_q <= clear_q ? '0 : {quadrant[LANES-1], quadrant[N-1]};
      phase_q <= phase_d;
      phase_copy_q <= phase_d;
      for (int lane = 0; lane < LANES; lane++) begin
        counted_q[lane] <= fresh_step_q[lane/GROUP] && valid_step_q[lane/GROUP] &&
            pair_valid_q[lane];
      end
      slip_q <= slip_d;
    end
  end

  // The threshold is taken a clock after the step of its beat, so that it
  // meets the step's magnitude
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      magnitude_q[lane] <= step_q[lane][PHASE_W-1] ? -step_q[lane] : step_q[lane];
    end
  end

  assign phase_o = phase_q;
  assign phase_copy_o = phase_copy_q;
  assign slip_o = slip_q;

  // Invariant: the unwrapped phase steps by at most pi/4 except at a slip
  phase_t [1:0] last_phase_q;

  always_ff @(posedge clk_i) begin
    last_phase_q <= {phase_q[LANES-1], phase_q[N-1]};
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    localparam int FIRST = (lane < N) ? 0 : N;
    phase_t neighbour;
    logic signed [PHASE_W-1:0] jump;
    logic within_eighth;

    if (lane == FIRST) begin : g_first
      assign neighbour = last_phase_q[lane/N];
    end else begin : g_next
      assign neighbour = phase_q[lane-1];
    end
    assign jump = $signed(phase_q[lane] - neighbour);

    assign within_eighth = jump <= PHASE_W'(EIGHTH) && jump >= -PHASE_W'(EIGHTH);

    `TDR_ASSERT(a_unwrap_step, !$past(fresh_step_q[0], 2) || !$past(fresh_step_q[0], 3
                ) || slip_q[lane] || $past(within_eighth), clk_i, rst_ni)
  end

endmodule
