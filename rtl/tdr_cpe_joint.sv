// Joint x/y lock of 128-SP-QAM and PS-QPSK from the parity of the derotated
// symbols
//
// Each used symbol contributes its parity to running counts of odd and used
// symbols, kept in registers for the few beats that a 32-symbol window can
// span. A symbol whose centred window holds more odd than even points is
// marked, and the caller turns its y by a quarter turn. Every change of the
// mark from one symbol to the next is reported as a slip of y. Symbols
// outside the joint formats are never marked, and a change into or out of
// them is no slip, so a format switch moves the mark on its boundary. The window
// counts of lane 0 also add up over blocks of beats, and a 128-SP-QAM block
// whose windows are neither mostly even nor mostly odd says that the pairs
// are random.
module tdr_cpe_joint
  import tdr_pkg::*;
#(
    parameter int N = 8
) (
    input  logic           clk_i,
    // Assertions sample the reset in their disable condition, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           clear_i,
    input  sym_t [2*N-1:0] data_i,
    input  logic [  N-1:0] use_i,
    input  logic [  N-1:0] grid_i,
    input  logic [  N-1:0] format_i,
    input  logic           gate_i,
    input  logic           fresh_i,
    input  logic           delayed_i,
    output logic [  N-1:0] turn_o,
    output logic [  N-1:0] change_o,
    output logic           random_o
);

  `include "tdr_assert.svh"

  // Window n - 16 to n + 15, read as the running count at n + 15 minus the
  // one at n - 17
  localparam int AHEAD = 15;
  localparam int BEHIND = 17;
  localparam int LEAD_BEATS = (N - 1 + AHEAD) / N;
  localparam int TRAIL_BEATS = (BEHIND + N - 1) / N;
  localparam int BEATS = LEAD_BEATS + TRAIL_BEATS + 1;

  // Counts modulo 64 hold a window of at most 32 exactly
  localparam int TALLY_W = 6;
  localparam int OUTER = 229;

  // The magnitude bit counts only on the 16-QAM grid
  function automatic logic component_parity(logic signed [SYM_W-1:0] value, logic grid);
    return value[SYM_W-1] ^ (grid && (value >= SYM_W'(OUTER) || value <= -SYM_W'(OUTER)));
  endfunction

  // Parity of the 4D point
  logic [N-1:0] odd_q;
  logic [N-1:0] used_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < N; lane++) begin
      odd_q[lane] <= use_i[lane] && (component_parity(
          data_i[lane].re, grid_i[lane]
      ) ^ component_parity(
          data_i[lane].im, grid_i[lane]
      ) ^ component_parity(
          data_i[N+lane].re, grid_i[lane]
      ) ^ component_parity(
          data_i[N+lane].im, grid_i[lane]
      ));
      used_q[lane] <= use_i[lane];
    end
  end

  // Prefix counts within the beat
  logic signed [N-1:0][TALLY_W-1:0] odd_in;
  logic signed [N-1:0][TALLY_W-1:0] used_in;
  logic signed [N-1:0][TALLY_W-1:0] odd_prefix;
  logic signed [N-1:0][TALLY_W-1:0] used_prefix;

  for (genvar lane = 0; lane < N; lane++) begin : g_prefix_in
    assign odd_in[lane]  = TALLY_W'(odd_q[lane]);
    assign used_in[lane] = TALLY_W'(used_q[lane]);
  end

  tdr_cpe_prefix #(
      .LANES(N),
      .WIDTH(TALLY_W)
  ) u_odd_prefix (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(odd_in),
      .sum_o (odd_prefix)
  );

  tdr_cpe_prefix #(
      .LANES(N),
      .WIDTH(TALLY_W)
  ) u_used_prefix (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(used_in),
      .sum_o (used_prefix)
  );

  // Running counts of the last beats, newest first; stale beats add nothing.
  // The gate comes a clock early and is registered here with the clear.
  logic gate_q;
  logic [BEATS-1:0][N-1:0][TALLY_W-1:0] odd_run_q;
  logic [BEATS-1:0][N-1:0][TALLY_W-1:0] used_run_q;
  logic [N-1:0][TALLY_W-1:0] odd_run_d;
  logic [N-1:0][TALLY_W-1:0] used_run_d;

  for (genvar lane = 0; lane < N; lane++) begin : g_running
    assign odd_run_d[lane]  = odd_run_q[0][N-1] + (gate_q ? odd_prefix[lane] : '0);
    assign used_run_d[lane] = used_run_q[0][N-1] + (gate_q ? used_prefix[lane] : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q     <= 1'b0;
      odd_run_q  <= '0;
      used_run_q <= '0;
    end else if (clear_i) begin
      gate_q     <= 1'b0;
      odd_run_q  <= '0;
      used_run_q <= '0;
    end else begin
      gate_q     <= gate_i;
      odd_run_q  <= {odd_run_q[BEATS-2:0], odd_run_d};
      used_run_q <= {used_run_q[BEATS-2:0], used_run_d};
    end
  end

  // The format flags and the grid flag of lane 0 wait for their beat at the
  // turn stage
  localparam int GRID_DELAY = 3 + (($clog2(N) + 1) / 2) + LEAD_BEATS;
  logic first_grid;
  logic [N-1:0] format_late;

  tdr_delay #(
      .WIDTH(N + 1),
      .DEPTH(GRID_DELAY)
  ) u_flag_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({grid_i[0], format_i}),
      .data_o({first_grid, format_late})
  );

  // Window counts and the turn of each lane of the beat LEAD_BEATS behind
  logic [N-1:0] turn_d;
  logic [N-1:0] turn_q;
  logic last_q;
  logic [TALLY_W-1:0] first_odd;
  logic [TALLY_W-1:0] first_used;

  for (genvar lane = 0; lane < N; lane++) begin : g_window
    localparam int LEAD_BEAT = LEAD_BEATS - (lane + AHEAD) / N;
    localparam int LEAD_LANE = (lane + AHEAD) % N;
    localparam int TRAIL_BEAT = LEAD_BEATS + (BEHIND - lane + N - 1) / N;
    localparam int TRAIL_LANE = (lane - BEHIND + TRAIL_BEATS * N) % N;
    logic [TALLY_W-1:0] odd;
    logic [TALLY_W-1:0] used;

    assign odd = odd_run_q[LEAD_BEAT][LEAD_LANE] - odd_run_q[TRAIL_BEAT][TRAIL_LANE];
    assign used = used_run_q[LEAD_BEAT][LEAD_LANE] - used_run_q[TRAIL_BEAT][TRAIL_LANE];
    assign turn_d[lane] = {odd, 1'b0} > {1'b0, used};

    if (lane == 0) begin : g_first_count
      assign first_odd  = odd;
      assign first_used = used;
    end

    // A window never holds more than 32 used symbols
    `TDR_ASSERT(a_window_count, $isunknown({odd, used}) || (used <= TALLY_W'(32) && odd <= used),
                clk_i, rst_ni)
  end

  always_ff @(posedge clk_i) begin
    turn_q <= turn_d;
  end

  // Changes of the turn from one symbol to the next, across beats, counted
  // only between symbols of the joint formats. A dropped beat counts as
  // outside them.
  logic [N-1:0] joint_late;
  logic last_joint_q;

  assign joint_late = fresh_i ? format_late : '0;
  assign turn_o = turn_q & joint_late;

  for (genvar lane = 0; lane < N; lane++) begin : g_change
    if (lane == 0) begin : g_first
      assign change_o[lane] = turn_o[lane] != last_q && joint_late[lane] && last_joint_q;
    end else begin : g_next
      assign change_o[lane] = turn_o[lane] != turn_o[lane-1] && joint_late[lane] &&
          joint_late[lane-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= 1'b0;
      last_joint_q <= 1'b0;
    end else if (clear_i) begin
      last_q <= 1'b0;
      last_joint_q <= 1'b0;
    end else begin
      last_q <= turn_o[N-1];
      last_joint_q <= joint_late[N-1];
    end
  end

  // Pair test over blocks of beats, on the window counts of lane 0. The
  // minority of a window (odd or even, whichever is fewer) is small for right
  // pairs and near half the window for random ones.
  localparam int BLOCK_BEATS = 256;
  localparam int BLOCK_W = $clog2(BLOCK_BEATS);
  localparam int BLOCK_SUM_W = TALLY_W + BLOCK_W + 1;
  logic [TALLY_W-1:0] first_odd_q;
  logic [TALLY_W-1:0] first_used_q;
  logic [TALLY_W-1:0] first_even;
  logic [TALLY_W-1:0] minority_q;
  logic [TALLY_W-1:0] block_used_q;
  logic counted_q;
  logic other_q;
  logic restart;
  logic block_end;
  logic [BLOCK_SUM_W-1:0] minority_sum_q;
  logic [BLOCK_SUM_W-1:0] used_sum_q;
  logic [BLOCK_SUM_W-1:0] minority_sum_d;
  logic [BLOCK_SUM_W-1:0] used_sum_d;
  logic [BLOCK_SUM_W-1:0] minority_block_q;
  logic [BLOCK_SUM_W-1:0] used_block_q;
  logic [BLOCK_W-1:0] block_count_q;
  logic block_done_q;
  logic other_done_q;
  logic random_q;


  always_ff @(posedge clk_i) begin
    first_odd_q  <= first_odd;
    first_used_q <= first_used;
  end

  // Minority of the window of lane 0
  assign first_even = first_used_q - first_odd_q;

  always_ff @(posedge clk_i) begin
    minority_q   <= (first_odd_q < first_even) ? first_odd_q : first_even;
    block_used_q <= first_used_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= 1'b0;
      other_q   <= 1'b0;
    end else begin
      counted_q <= fresh_i && first_grid && first_used_q != '0;
      other_q   <= fresh_i && !first_grid;
    end
  end

  // Block sums
  assign restart = clear_i || !delayed_i || other_q;
  assign block_end = counted_q && block_count_q == BLOCK_W'(BLOCK_BEATS - 1);
  assign minority_sum_d = minority_sum_q + BLOCK_SUM_W'(minority_q);
  assign used_sum_d = used_sum_q + BLOCK_SUM_W'(block_used_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      minority_sum_q   <= '0;
      used_sum_q       <= '0;
      block_count_q    <= '0;
      minority_block_q <= '0;
      used_block_q     <= '0;
      block_done_q     <= 1'b0;
    end else if (restart) begin
      minority_sum_q <= '0;
      used_sum_q     <= '0;
      block_count_q  <= '0;
      block_done_q   <= 1'b0;
    end else begin
      block_done_q <= block_end;
      if (block_end) begin
        minority_sum_q   <= '0;
        used_sum_q       <= '0;
        block_count_q    <= '0;
        minority_block_q <= minority_sum_d;
        used_block_q     <= used_sum_d;
      end else if (counted_q) begin
        minority_sum_q <= minority_sum_d;
        used_sum_q     <= used_sum_d;
        block_count_q  <= block_count_q + 1'b1;
      end
    end
  end

  // Random pairs: the minority is more than a quarter of the used symbols
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_done_q <= 1'b0;
      random_q <= 1'b0;
    end else if (clear_i || !delayed_i) begin
      other_done_q <= 1'b0;
      random_q <= 1'b0;
    end else begin
      other_done_q <= other_q;
      if (other_done_q) begin
        random_q <= 1'b0;
      end else if (block_done_q) begin
        random_q <= {minority_block_q, 2'b00} > {2'b00, used_block_q};
      end
    end
  end

  assign random_o = random_q;

  `TDR_ASSERT(a_block_minority, $isunknown({minority_block_q, used_block_q})
              || {minority_block_q, 1'b0} <= {1'b0, used_block_q}, clk_i, rst_ni)

endmodule
