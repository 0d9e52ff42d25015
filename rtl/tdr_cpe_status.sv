// Unwrap slips of each beat, lined up with the clock before the beat leaves
//
// The unwrap's slip flags of every lane are registered, merged per
// polarization and delayed so that they leave a clock before their beat
// leaves cpe. The valid bit, the clear and the lock count are applied at
// cpe's outputs, where the clear of the clock before can still reach them.
module tdr_cpe_status #(
    parameter int N = 8,
    parameter int SLIP_STAGES = 4
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic [2*N-1:0] slip_i,
    output logic [    1:0] slip_o
);

  `include "tdr_assert.svh"

  if (SLIP_STAGES < 2) begin : g_too_short
    $error("tdr_cpe_status needs SLIP_STAGES of at least 2");
  end

  logic [2*N-1:0] slip_lanes_q;
  logic [SLIP_STAGES-2:0][1:0] slip_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slip_lanes_q <= '0;
      slip_pipe_q  <= '0;
    end else begin
      slip_lanes_q   <= slip_i;
      slip_pipe_q[0] <= {|slip_lanes_q[2*N-1:N], |slip_lanes_q[N-1:0]};
      for (int stage = 1; stage < SLIP_STAGES - 1; stage++) begin
        slip_pipe_q[stage] <= slip_pipe_q[stage-1];
      end
    end
  end

  assign slip_o = slip_pipe_q[SLIP_STAGES-2];

  `TDR_ASSERT(a_known_slip, !$isunknown(slip_o), clk_i, rst_ni)

endmodule
