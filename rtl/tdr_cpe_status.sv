// Slip pulses and lock flag of cpe
//
// Unwrap slips of each polarization wait for their beat to leave, and a
// change of the joint lock adds a slip of y. The lock flag counts valid beats
// in a row without an unwrap slip. The pair test's level passes through.
module tdr_cpe_status
  import tdr_pkg::*;
#(
    parameter int N = 8,
    parameter int SLIP_STAGES = 4
) (
    input  logic                clk_i,
    // Assertions sample the reset in their disable condition, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                clear_i,
    input  logic      [2*N-1:0] slip_i,
    input  logic      [  N-1:0] turn_change_i,
    input  logic                valid_i,
    input  logic                pair_random_i,
    output cpe_stat_t           stat_o
);

  `include "tdr_assert.svh"

  localparam int LOCK_BEATS = 256;
  localparam int LOCK_W = $clog2(LOCK_BEATS + 1);

  logic [2*N-1:0] slip_lanes_q;
  logic [SLIP_STAGES-2:0][1:0] slip_pipe_q;
  logic turn_slip_q;
  logic [1:0] slip_out;
  logic carrier_slip;
  logic [LOCK_W-1:0] lock_count_q;

  // A change of the joint lock counts as a slip of y but leaves the lock
  // alone. On a wrong polarization assignment the pairs are 2D apart and the
  // joint lock changes every few symbols, and the lock must still rise so
  // that the search can time out and flip the assignment.
  assign slip_out = slip_pipe_q[SLIP_STAGES-2] | {turn_slip_q, 1'b0};
  assign carrier_slip = |slip_pipe_q[SLIP_STAGES-2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slip_lanes_q <= '0;
      slip_pipe_q  <= '0;
      turn_slip_q  <= 1'b0;
      lock_count_q <= '0;
    end else begin
      // The lanes are registered before they are merged, so the unwrap's
      // slip flags reach a register without logic
      slip_lanes_q   <= slip_i;
      slip_pipe_q[0] <= {|slip_lanes_q[2*N-1:N], |slip_lanes_q[N-1:0]};
      for (int stage = 1; stage < SLIP_STAGES - 1; stage++) begin
        slip_pipe_q[stage] <= slip_pipe_q[stage-1];
      end
      turn_slip_q <= |turn_change_i;
      if (clear_i) begin
        lock_count_q <= '0;
      end else if (valid_i) begin
        if (carrier_slip) begin
          lock_count_q <= '0;
        end else if (lock_count_q != LOCK_W'(LOCK_BEATS)) begin
          lock_count_q <= lock_count_q + 1'b1;
        end
      end
    end
  end

  assign stat_o = '{
          locked: lock_count_q == LOCK_W'(LOCK_BEATS),
          slip_x: valid_i && slip_out[0],
          slip_y: valid_i && slip_out[1],
          pair_random: pair_random_i
      };

  `TDR_ASSERT(a_lock_count, lock_count_q <= LOCK_W'(LOCK_BEATS), clk_i, rst_ni)

endmodule
