// Joint x/y lock of 128-SP-QAM and PS-QPSK from the parity of the derotated
// symbols
//
// Each used symbol contributes its parity to running counts of odd and used
// symbols, kept in registers for the few beats that a 32-symbol window can
// span. A symbol whose centred window holds more odd than even points is
// marked, and its y, which waits in a delay line here, is turned by a
// quarter turn on its way out. Every change of the mark from one symbol to
// the next is reported as a slip of y. Symbols outside the joint formats are
// never marked, and a change into or out of them is no slip, so a format
// switch moves the mark on its boundary. The mark leaves with its symbols, so
// that dif can turn its y reference alike. The window counts of lane 0 also add
// up over blocks of beats, and a 128-SP-QAM block whose windows are neither
// mostly even nor mostly odd says that the pairs are random. Every input is
// registered first and every output leaves from a register.
module tdr_cpe_joint
  import tdr_pkg::*;
#(
    parameter int N = 8
) (
    input  logic               clk_i,
    // Assertions sample the reset in their disable condition, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               clear_i,
    input  sym_t [    2*N-1:0] data_i,
    input  logic [      N-1:0] use_i,
    input  logic [      N-1:0] grid_i,
    input  logic [      N-1:0] format_i,
    input  logic               gate_i,
    input  logic               fresh_i,
    input  logic [DELAY_W-1:0] pol_delay_i,
    input  logic [      N-1:0] erase_i,
    output sym_t [      N-1:0] x_o,
    output sym_t [      N-1:0] y_o,
    output logic [      N-1:0] turn_o,
    output logic [      N-1:0] erase_o,
    output logic               change_o,
    output logic               random_o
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

  // Prefix tree over the lanes, a register after every second level
  localparam int LEVELS = $clog2(N);
  localparam int STAGES = (LEVELS + 1) / 2;

  // Clocks from the input to the turn of a beat
  localparam int TURN_AT = 3 + STAGES + LEAD_BEATS;

  // Copies of the beat flags, one per group of lanes
  localparam int GROUP = 8;
  localparam int GROUPS = (N + GROUP - 1) / GROUP;

  // The magnitude bit counts only on the 16-QAM grid
  function automatic logic component_parity(logic signed [SYM_W-1:0] value, logic grid);
    return value[SYM_W-1] ^ (grid && (value >= SYM_W'(OUTER) || value <= -SYM_W'(OUTER)));
  endfunction

  // A quarter turn of y: j * (re + j im) = -im + j re, with -(-2048) kept at
  // 2047
  function automatic sym_t quarter_turn(sym_t value);
    sym_t turned;
    turned.re = (value.im == -SYM_W'(1 << (SYM_W - 1))) ? SYM_W'((1 << (SYM_W - 1)) - 1) :
        -value.im;
    turned.im = value.re;
    return turned;
  endfunction

  // Input registers
  sym_t [2*N-1:0] data_q;
  logic [N-1:0] erase_q;
  logic [N-1:0] use_q;
  logic [N-1:0] grid_q;
  logic [N-1:0] format_q;
  logic [GROUPS-1:0] clear_q;
  logic gate_in_q;
  logic [GROUPS-1:0] fresh_q;
  logic [DELAY_W-1:0] pol_delay_q;

  always_ff @(posedge clk_i) begin
    data_q  <= data_i;
    erase_q <= erase_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_q <= '0;
      grid_q <= '0;
      format_q <= '0;
      clear_q <= '0;
      gate_in_q <= 1'b0;
      fresh_q <= '0;
      pol_delay_q <= '0;
    end else begin
      use_q <= use_i;
      grid_q <= grid_i;
      format_q <= format_i;
      clear_q <= {GROUPS{clear_i}};
      gate_in_q <= gate_i;
      fresh_q <= {GROUPS{fresh_i}};
      pol_delay_q <= pol_delay_i;
    end
  end

  // Parity of the 4D point
  logic [N-1:0] odd_q;
  logic [N-1:0] used_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < N; lane++) begin
      odd_q[lane] <= use_q[lane] && (component_parity(
          data_q[lane].re, grid_q[lane]
      ) ^ component_parity(
          data_q[lane].im, grid_q[lane]
      ) ^ component_parity(
          data_q[N+lane].re, grid_q[lane]
      ) ^ component_parity(
          data_q[N+lane].im, grid_q[lane]
      ));
      used_q[lane] <= use_q[lane];
    end
  end

  // Prefix counts within the beat, odd in 0 and used in 1
  logic [1:0][LEVELS:0][N-1:0][TALLY_W-1:0] level;
  logic [1:0][STAGES:1][N-1:0][TALLY_W-1:0] stage_q;
  logic [1:0][N-1:0][TALLY_W-1:0] prefix;

  for (genvar count = 0; count < 2; count++) begin : g_prefix
    for (genvar lane = 0; lane < N; lane++) begin : g_lane
      assign level[count][0][lane] = TALLY_W'((count == 0) ? odd_q[lane] : used_q[lane]);
    end

    for (genvar l = 0; l < LEVELS; l++) begin : g_level
      logic [N-1:0][TALLY_W-1:0] source;

      if (l % 2 == 0 && l > 0) begin : g_from_register
        assign source = stage_q[count][l/2];
      end else begin : g_from_level
        assign source = level[count][l];
      end

      for (genvar lane = 0; lane < N; lane++) begin : g_lane
        if (lane >= (1 << l)) begin : g_add
          assign level[count][l+1][lane] = source[lane] + source[lane-(1<<l)];
        end else begin : g_pass
          assign level[count][l+1][lane] = source[lane];
        end
      end
    end

    for (genvar s = 1; s <= STAGES; s++) begin : g_stage
      always_ff @(posedge clk_i) begin
        stage_q[count][s] <= level[count][(2*s>LEVELS)?LEVELS : 2*s];
      end
    end

    assign prefix[count] = stage_q[count][STAGES];
  end

  // Running counts of the last beats, newest first; stale beats add nothing.
  // The gate comes a clock early and is cleared here with the clear.
  logic gate_q;
  logic [BEATS-1:0][N-1:0][TALLY_W-1:0] odd_run_q;
  logic [BEATS-1:0][N-1:0][TALLY_W-1:0] used_run_q;
  logic [N-1:0][TALLY_W-1:0] odd_run_d;
  logic [N-1:0][TALLY_W-1:0] used_run_d;

  for (genvar lane = 0; lane < N; lane++) begin : g_running
    assign odd_run_d[lane]  = odd_run_q[0][N-1] + (gate_q ? prefix[0][lane] : '0);
    assign used_run_d[lane] = used_run_q[0][N-1] + (gate_q ? prefix[1][lane] : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q <= 1'b0;
    end else begin
      gate_q <= gate_in_q && !clear_q[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_run_q  <= '0;
      used_run_q <= '0;
    end else begin
      for (int lane = 0; lane < N; lane++) begin
        if (clear_q[lane/GROUP]) begin
          for (int beat = 0; beat < BEATS; beat++) begin
            odd_run_q[beat][lane]  <= '0;
            used_run_q[beat][lane] <= '0;
          end
        end else begin
          odd_run_q[0][lane]  <= odd_run_d[lane];
          used_run_q[0][lane] <= used_run_d[lane];
          for (int beat = 1; beat < BEATS; beat++) begin
            odd_run_q[beat][lane]  <= odd_run_q[beat-1][lane];
            used_run_q[beat][lane] <= used_run_q[beat-1][lane];
          end
        end
      end
    end
  end

  // The format flags and the grid flag of lane 0 wait for their beat at the
  // turn stage
  logic [TURN_AT-2:0][N:0] flag_q;
  logic first_grid;
  logic [N-1:0] format_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= '0;
    end else begin
      flag_q <= {flag_q[TURN_AT-3:0], grid_q[0], format_q};
    end
  end

  assign {first_grid, format_late} = flag_q[TURN_AT-2];

  // Window counts and the turn of each lane of the beat LEAD_BEATS behind
  logic [N-1:0] turn;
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
    assign turn[lane] = {odd, 1'b0} > {1'b0, used};

    if (lane == 0) begin : g_first_count
      assign first_odd  = odd;
      assign first_used = used;
    end

    // A window never holds more than 32 used symbols
    `TDR_ASSERT(a_window_count, $isunknown({odd, used}) || (used <= TALLY_W'(32) && odd <= used),
                clk_i, rst_ni)
  end

  // Freshness of the beat at the turn stage. fresh_i comes a clock early and
  // misses a clear in that clock, which the registered clear makes up for.
  logic [GROUPS-1:0] fresh;

  assign fresh = fresh_q & ~clear_q;

  // Changes of the turn from one symbol to the next, across beats, counted
  // only between symbols of the joint formats. A dropped beat counts as
  // outside them.
  logic [N-1:0] joint_late;
  logic [N-1:0] turn_joint;
  logic [N-1:0] change;
  logic last_q;
  logic last_joint_q;
  logic change_q;

  for (genvar lane = 0; lane < N; lane++) begin : g_change
    assign joint_late[lane] = fresh[lane/GROUP] && format_late[lane];
    assign turn_joint[lane] = turn[lane] && joint_late[lane];

    if (lane == 0) begin : g_first
      assign change[lane] = turn_joint[lane] != last_q && joint_late[lane] && last_joint_q;
    end else begin : g_next
      assign change[lane] = turn_joint[lane] != turn_joint[lane-1] && joint_late[lane] &&
          joint_late[lane-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= 1'b0;
      last_joint_q <= 1'b0;
      change_q <= 1'b0;
    end else begin
      change_q <= |change;
      if (clear_q[0]) begin
        last_q <= 1'b0;
        last_joint_q <= 1'b0;
      end else begin
        last_q <= turn_joint[N-1];
        last_joint_q <= joint_late[N-1];
      end
    end
  end

  assign change_o = change_q;

  // Symbols and erase mask wait for the turn in a delay line, and the turn
  // waits two clocks for them. The erase mask leaves two clocks ahead of the
  // symbols, because cpe still gates it with a late clear.
  typedef struct packed {
    logic erase;
    sym_t y;
    sym_t x;
  } lane_held_t;

  lane_held_t [N-1:0] held_in;
  lane_held_t [N-1:0] held;
  sym_t [1:0][2*N-1:0] held_q;
  logic [N-1:0] erase_out_q;
  logic [1:0][N-1:0] turn_q;
  logic [N-1:0] turn_out_q;
  sym_t [N-1:0] x_q;
  sym_t [N-1:0] y_q;

  for (genvar lane = 0; lane < N; lane++) begin : g_held
    assign held_in[lane] = '{erase: erase_q[lane], y: data_q[N+lane], x: data_q[lane]};
  end

  tdr_cpe_delay #(
      .WIDTH ($bits(held_in)),
      .DELAY (TURN_AT - 1),
      .GROUPS(GROUPS)
  ) u_held_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(held_in),
      .data_o(held)
  );

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < N; lane++) begin
      held_q[0][lane]   <= held[lane].x;
      held_q[0][N+lane] <= held[lane].y;
      erase_out_q[lane] <= held[lane].erase;
    end
    held_q[1] <= held_q[0];
  end

  assign erase_o = erase_out_q;

  // The turn also leaves with its symbols, for dif's y reference
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
      turn_out_q <= '0;
    end else begin
      turn_q <= {turn_q[0], turn_joint};
      turn_out_q <= turn_q[1];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < N; lane++) begin
      x_q[lane] <= held_q[1][lane];
      y_q[lane] <= turn_q[1][lane] ? quarter_turn(held_q[1][N+lane]) : held_q[1][N+lane];
    end
  end

  assign x_o = x_q;
  assign y_o = y_q;
  assign turn_o = turn_out_q;

  // Pair test over blocks of beats, on the window counts of lane 0. The
  // minority of a window (odd or even, whichever is fewer) is small for right
  // pairs and near half the window for random ones.
  localparam int BLOCK_BEATS = 256;
  localparam int BLOCK_W = $clog2(BLOCK_BEATS);
  localparam int BLOCK_SUM_W = TALLY_W + BLOCK_W + 1;
  logic [TALLY_W-1:0] first_even;
  logic [TALLY_W-1:0] minority_q;
  logic [TALLY_W-1:0] block_used_q;
  logic counted_q;
  logic other_q;
  logic delayed;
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

  // Minority of the window of lane 0
  assign first_even = first_used - first_odd;

  always_ff @(posedge clk_i) begin
    minority_q   <= (first_odd < first_even) ? first_odd : first_even;
    block_used_q <= first_used;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= 1'b0;
      other_q   <= 1'b0;
    end else begin
      counted_q <= fresh[0] && first_grid && first_used != '0;
      other_q   <= fresh[0] && !first_grid;
    end
  end

  // Block sums. D is taken through its input register alone.
  assign delayed = pol_delay_q != '0;
  assign restart = clear_q[0] || !delayed || other_q;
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
    end else if (clear_q[0] || !delayed) begin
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
