// Total carrier phase of the equalizer's update lanes, D symbols back for y
//
// The total phase of every lane (foe ramp plus the unwrapped estimate) is kept
// for the last beats, so the update lane can pick the symbol D positions back,
// where pal has put the y half of its pair. In PS-QPSK x is read there too.
// The picked phases wait a fixed number of clocks to meet the equalizer. The
// inputs are registered first, and D passes only that register before the
// pick.
module tdr_cpe_return
  import tdr_pkg::*;
#(
    parameter int N = 8,
    parameter int EXTRA = 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  phase_t [                 N-1:0] ramp_x_i,
    input  phase_t [                 N-1:0] ramp_y_i,
    input  phase_t [               2*N-1:0] phase_i,
    input  logic   [                 N-1:0] pair_switched_i,
    input  logic   [           DELAY_W-1:0] pol_delay_i,
    output phase_t [eq_update_lanes(N)-1:0] phase_x_o,
    output phase_t [eq_update_lanes(N)-1:0] phase_y_o
);

  `include "tdr_assert.svh"

  localparam int UPDATE_LANES = eq_update_lanes(N);
  localparam int Y_BEATS = MAX_POL_DELAY / N + 1;

  // Input registers. D gets a copy per update lane, because it picks among
  // every recent lane.
  phase_t [N-1:0] ramp_x_q;
  phase_t [N-1:0] ramp_y_q;
  phase_t [2*N-1:0] phase_q;
  logic [N-1:0] pair_switched_in_q;
  logic [UPDATE_LANES-1:0][DELAY_W-1:0] pol_delay_q;

  always_ff @(posedge clk_i) begin
    ramp_x_q <= ramp_x_i;
    ramp_y_q <= ramp_y_i;
    phase_q <= phase_i;
    pair_switched_in_q <= pair_switched_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pol_delay_q <= '0;
    end else begin
      pol_delay_q <= {UPDATE_LANES{pol_delay_i}};
    end
  end

  // Total phase per lane, before the joint lock
  phase_t [N-1:0] total_x_q;
  phase_t [N-1:0] total_y_q;
  logic   [N-1:0] pair_switched_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < N; lane++) begin
      total_x_q[lane] <= ramp_x_q[lane] + phase_q[lane];
      total_y_q[lane] <= ramp_y_q[lane] + phase_q[N+lane];
      pair_switched_q[lane] <= pair_switched_in_q[lane];
    end
  end

  // Recent beats, newest at the top, for the lookup D symbols back. In
  // PS-QPSK x is looked up there too, so that both phases of the aligned
  // pair come back together.
  phase_t [Y_BEATS*N-1:0] x_recent_q;
  phase_t [Y_BEATS*N-1:0] y_recent_q;
  phase_t [(Y_BEATS+1)*N-1:0] x_window;
  phase_t [(Y_BEATS+1)*N-1:0] y_window;

  if (Y_BEATS > 1) begin : g_y_shift
    always_ff @(posedge clk_i) begin
      x_recent_q <= {total_x_q, x_recent_q[Y_BEATS*N-1:N]};
      y_recent_q <= {total_y_q, y_recent_q[Y_BEATS*N-1:N]};
    end
  end else begin : g_y_single
    always_ff @(posedge clk_i) begin
      x_recent_q <= total_x_q;
      y_recent_q <= total_y_q;
    end
  end

  assign x_window = {total_x_q, x_recent_q};
  assign y_window = {total_y_q, y_recent_q};

  // Update lanes, with D above the largest delay read as the largest
  phase_t [UPDATE_LANES-1:0] return_x_q;
  phase_t [UPDATE_LANES-1:0] return_y_q;

  always_ff @(posedge clk_i) begin
    for (int update = 0; update < UPDATE_LANES; update++) begin
      logic [DELAY_W-1:0] pol_delay;
      pol_delay = (pol_delay_q[update] > DELAY_W'(MAX_POL_DELAY)) ? DELAY_W'(MAX_POL_DELAY) :
          pol_delay_q[update];
      for (int delay = 0; delay <= MAX_POL_DELAY; delay++) begin
        if (pol_delay == DELAY_W'(delay)) begin
          return_x_q[update] <= pair_switched_q[update*N/UPDATE_LANES] ?
              x_window[Y_BEATS*N+update*N/UPDATE_LANES-delay] :
              total_x_q[update*N/UPDATE_LANES];
          return_y_q[update] <= y_window[Y_BEATS*N+update*N/UPDATE_LANES-delay];
        end
      end
    end
  end

  tdr_delay #(
      .WIDTH(2 * UPDATE_LANES * PHASE_W),
      .DEPTH(EXTRA)
  ) u_return_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({return_x_q, return_y_q}),
      .data_o({phase_x_o, phase_y_o})
  );

  `TDR_ASSERT(a_delay_known, !$isunknown(pol_delay_q), clk_i, rst_ni)

endmodule
