// Window sums across lanes and beats and their angles, for both cpe stages
//
// The four components of each lane (x and y, re and im) are summed into
// running prefix sums, which go into two RAM histories, one for each edge of
// the window. The window sum of a lane is the leading edge read minus the
// trailing one, each lined up with its lane by a shifter, and a CORDIC takes
// its angle. A beat whose prefix sums come a clock after gate_i was low adds
// nothing. The window length is taken four clocks before the histories read
// the beat's edges, because it passes the length register, the edge delays
// and the histories' own input registers first.
module tdr_cpe_window
  import tdr_pkg::*;
#(
    parameter int N = 8,
    parameter int WINDOW_W = 9,
    parameter int INPUT_W = 14,
    parameter int SUM_W = 21
) (
    input  logic                                           clk_i,
    // Assertions sample the reset in their disable condition, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                           clear_i,
    input  logic signed [         3:0][N-1:0][INPUT_W-1:0] data_i,
    input  logic                                           gate_i,
    input  logic        [WINDOW_W-1:0]                     window_i,
    output phase_t      [     2*N-1:0]                     angle_o,
    output logic        [     2*N-1:0]                     nonzero_o
);

  `include "tdr_assert.svh"

  localparam int LANES = 2 * N;
  localparam int LANE_LOG2 = $clog2(N);

  // Look-ahead and window limits in symbols
  localparam int LOOK = 128;
  localparam int LOOK_BEATS = LOOK / N;
  localparam int MAX_WINDOW = 256;

  // Widths
  localparam int PREFIX_IN_W = INPUT_W + LANE_LOG2;
  localparam int COMPONENTS = 4;
  localparam int LANE_SUM_W = COMPONENTS * SUM_W;
  localparam int BEAT_SUM_W = N * LANE_SUM_W;

  // The angle registers its input
  localparam int ANGLE_LATENCY = 17;

  // Copies of the gate and the shifter selects, one per group of lanes
  localparam int GROUP = 8;
  localparam int GROUPS = (N + GROUP - 1) / GROUP;

  // Read delays of the two window edges
  localparam int LEAD_MAX = LOOK_BEATS + 1;
  localparam int TRAIL_MAX = LOOK_BEATS + 2 + (MAX_WINDOW / 2 + 1) / N;
  localparam int LEAD_W = $clog2(LEAD_MAX + 1);
  localparam int TRAIL_W = $clog2(TRAIL_MAX + 1);

  // Clocks from the edge delays to the shifter: the history's delay and
  // address registers, its read, read data and output registers, and the
  // edge registers here
  localparam int SHIFT_STAGES = 5;

  typedef struct packed {
    logic signed [SUM_W-1:0] y_im;
    logic signed [SUM_W-1:0] y_re;
    logic signed [SUM_W-1:0] x_im;
    logic signed [SUM_W-1:0] x_re;
  } lane_sum_t;

  // Input registers. The histories take the clear from here.
  logic signed [COMPONENTS-1:0][N-1:0][INPUT_W-1:0] data_q;
  logic [GROUPS-1:0] gate_q;
  logic clear_q;
  logic [WINDOW_W-1:0] window_q;

  always_ff @(posedge clk_i) begin
    data_q <= data_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q   <= '0;
      clear_q  <= 1'b0;
      window_q <= '0;
    end else begin
      gate_q   <= {GROUPS{gate_i}};
      clear_q  <= clear_i;
      window_q <= window_i;
    end
  end

  // Prefix sums within the beat, a Kogge-Stone tree per component with a
  // register after every second level
  localparam int LEVELS = LANE_LOG2;
  localparam int STAGES = (LEVELS + 1) / 2;

  logic signed [COMPONENTS-1:0][LEVELS:0][N-1:0][PREFIX_IN_W-1:0] level;
  logic signed [COMPONENTS-1:0][STAGES:1][N-1:0][PREFIX_IN_W-1:0] stage_q;
  logic signed [COMPONENTS-1:0][N-1:0][PREFIX_IN_W-1:0] prefix;

  for (genvar component = 0; component < COMPONENTS; component++) begin : g_prefix
    for (genvar lane = 0; lane < N; lane++) begin : g_lane
      assign level[component][0][lane] = PREFIX_IN_W'($signed(data_q[component][lane]));
    end

    for (genvar l = 0; l < LEVELS; l++) begin : g_level
      logic signed [N-1:0][PREFIX_IN_W-1:0] source;

      if (l % 2 == 0 && l > 0) begin : g_from_register
        assign source = stage_q[component][l/2];
      end else begin : g_from_level
        assign source = level[component][l];
      end

      for (genvar lane = 0; lane < N; lane++) begin : g_lane
        if (lane >= (1 << l)) begin : g_add
          assign level[component][l+1][lane] = source[lane] + source[lane-(1<<l)];
        end else begin : g_pass
          assign level[component][l+1][lane] = source[lane];
        end
      end
    end

    for (genvar s = 1; s <= STAGES; s++) begin : g_stage
      always_ff @(posedge clk_i) begin
        stage_q[component][s] <= level[component][(2*s>LEVELS)?LEVELS : 2*s];
      end
    end

    assign prefix[component] = stage_q[component][STAGES];
  end

  // Running prefix sums modulo 2^SUM_W, gated beats add nothing. The gate is
  // not cleared here. The beats that still pass the gate after a clear, and
  // the sums taken from the base before its clear, are written before the
  // histories' own clear takes effect, so that they read as zero. Each
  // history registers the sums on the way in.
  logic signed [COMPONENTS-1:0][SUM_W-1:0] base_q;
  lane_sum_t [N-1:0] running;

  for (genvar lane = 0; lane < N; lane++) begin : g_running
    logic signed [COMPONENTS-1:0][SUM_W-1:0] part;
    for (genvar component = 0; component < COMPONENTS; component++) begin : g_component
      assign part[component] = gate_q[lane/GROUP] ? SUM_W'($signed(prefix[component][lane])) : '0;
    end
    assign running[lane].x_re = base_q[0] + part[0];
    assign running[lane].x_im = base_q[1] + part[1];
    assign running[lane].y_re = base_q[2] + part[2];
    assign running[lane].y_im = base_q[3] + part[3];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else if (clear_q) begin
      base_q <= '0;
    end else begin
      base_q <= {running[N-1].y_im, running[N-1].y_re, running[N-1].x_im, running[N-1].x_re};
    end
  end

  // Window of the beat whose edges are read four clocks from now
  logic [WINDOW_W-1:0] window;
  logic [WINDOW_W-1:0] half;
  logic [WINDOW_W-1:0] ahead;
  logic [WINDOW_W-1:0] behind;
  logic [  LEAD_W-1:0] lead_delay_q;
  logic [ TRAIL_W-1:0] trail_delay_q;
  logic [ LANE_LOG2:0] ahead_lane_q;
  logic [ LANE_LOG2:0] behind_lane_q;

  // W symbols cover n - H to n + A, and the trailing read is at n - H - 1. A
  // window of 0 reads as 1.
  assign window = (window_q == '0) ? WINDOW_W'(1) :
      (window_q > WINDOW_W'(MAX_WINDOW)) ? WINDOW_W'(MAX_WINDOW) : window_q;
  assign half = window >> 1;
  assign ahead = window - half - 1'b1;
  assign behind = half + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_delay_q  <= LEAD_W'(LEAD_MAX);
      trail_delay_q <= TRAIL_W'(LOOK_BEATS + 2);
      ahead_lane_q  <= '0;
      behind_lane_q <= '0;
    end else begin
      lead_delay_q  <= LEAD_W'(LEAD_MAX - 32'(ahead >> LANE_LOG2));
      trail_delay_q <= TRAIL_W'(LOOK_BEATS + 2 + 32'(behind >> LANE_LOG2));
      ahead_lane_q  <= (LANE_LOG2 + 1)'(ahead & WINDOW_W'(N - 1));
      behind_lane_q <= (LANE_LOG2 + 1)'(behind & WINDOW_W'(N - 1));
    end
  end

  // The lane shifts wait for the edges, and the last stage is copied for
  // each group of lanes
  logic [SHIFT_STAGES-1:0][LANE_LOG2:0] ahead_shift_q;
  logic [SHIFT_STAGES-1:0][LANE_LOG2:0] behind_shift_q;
  logic [GROUPS-1:0][LANE_LOG2:0] ahead_select_q;
  logic [GROUPS-1:0][LANE_LOG2:0] behind_select_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_shift_q   <= '0;
      behind_shift_q  <= {SHIFT_STAGES{(LANE_LOG2 + 1)'(N)}};
      ahead_select_q  <= '0;
      behind_select_q <= {GROUPS{(LANE_LOG2 + 1)'(N)}};
    end else begin
      ahead_shift_q   <= {ahead_shift_q[SHIFT_STAGES-2:0], ahead_lane_q};
      behind_shift_q  <= {behind_shift_q[SHIFT_STAGES-2:0], (LANE_LOG2 + 1)'(N) - behind_lane_q};
      ahead_select_q  <= {GROUPS{ahead_shift_q[SHIFT_STAGES-1]}};
      behind_select_q <= {GROUPS{behind_shift_q[SHIFT_STAGES-1]}};
    end
  end

  // Window edges, registered as they leave the histories
  logic [BEAT_SUM_W-1:0] lead_newer;
  logic [BEAT_SUM_W-1:0] lead_older;
  logic [BEAT_SUM_W-1:0] trail_newer;
  logic [BEAT_SUM_W-1:0] trail_older;
  lane_sum_t [2*N-1:0] lead_pair_q;
  lane_sum_t [2*N-1:0] trail_pair_q;

  tdr_cpe_history #(
      .WIDTH    (BEAT_SUM_W),
      .MAX_DELAY(LEAD_MAX),
      .GROUPS   (GROUPS)
  ) u_lead (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_q),
      .data_i (running),
      .delay_i(lead_delay_q),
      .newer_o(lead_newer),
      .older_o(lead_older)
  );

  tdr_cpe_history #(
      .WIDTH    (BEAT_SUM_W),
      .MAX_DELAY(TRAIL_MAX),
      .GROUPS   (GROUPS)
  ) u_trail (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_q),
      .data_i (running),
      .delay_i(trail_delay_q),
      .newer_o(trail_newer),
      .older_o(trail_older)
  );

  always_ff @(posedge clk_i) begin
    lead_pair_q  <= {lead_newer, lead_older};
    trail_pair_q <= {trail_newer, trail_older};
  end

  // Lane shifters written as selects of constant lanes, so no read can leave
  // the pair
  lane_sum_t [N-1:0] lead_q;
  lane_sum_t [N-1:0] trail_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < N; lane++) begin
      for (int shift = 0; shift < N; shift++) begin
        if (ahead_select_q[lane/GROUP] == (LANE_LOG2 + 1)'(shift)) begin
          lead_q[lane] <= lead_pair_q[lane+shift];
        end
        if (behind_select_q[lane/GROUP] == (LANE_LOG2 + 1)'(shift + 1)) begin
          trail_q[lane] <= trail_pair_q[lane+shift+1];
        end
      end
    end
  end

  // Window sums and their angles
  logic [LANES-1:0] nonzero;
  logic [ANGLE_LATENCY-1:0][LANES-1:0] nonzero_q;

  for (genvar lane = 0; lane < N; lane++) begin : g_angle
    logic signed [SUM_W-1:0] x_re;
    logic signed [SUM_W-1:0] x_im;
    logic signed [SUM_W-1:0] y_re;
    logic signed [SUM_W-1:0] y_im;

    assign x_re = lead_q[lane].x_re - trail_q[lane].x_re;
    assign x_im = lead_q[lane].x_im - trail_q[lane].x_im;
    assign y_re = lead_q[lane].y_re - trail_q[lane].y_re;
    assign y_im = lead_q[lane].y_im - trail_q[lane].y_im;
    assign nonzero[lane] = x_re != '0 || x_im != '0;
    assign nonzero[N+lane] = y_re != '0 || y_im != '0;

    tdr_cpe_angle #(
        .WIDTH         (SUM_W),
        .INPUT_REGISTER(1'b1)
    ) u_x (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (x_re),
        .im_i   (x_im),
        .angle_o(angle_o[lane])
    );

    tdr_cpe_angle #(
        .WIDTH         (SUM_W),
        .INPUT_REGISTER(1'b1)
    ) u_y (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (y_re),
        .im_i   (y_im),
        .angle_o(angle_o[N+lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonzero_q <= '0;
    end else begin
      nonzero_q <= {nonzero_q[ANGLE_LATENCY-2:0], nonzero};
    end
  end

  assign nonzero_o = nonzero_q[ANGLE_LATENCY-1];

  // The edges are read at most a pair apart
  for (genvar group = 0; group < GROUPS; group++) begin : g_check
    `TDR_ASSERT(a_shift_range,
                ahead_select_q[group] < (LANE_LOG2 + 1)'(N) &&
                behind_select_q[group] <= (LANE_LOG2 + 1)'(N) &&
                behind_select_q[group] > '0,
                clk_i, rst_ni)
  end

endmodule
