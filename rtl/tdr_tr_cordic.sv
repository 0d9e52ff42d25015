// Vectoring CORDIC: angle of a vector as a phase, one step per clock
module tdr_tr_cordic
  import tdr_pkg::*;
#(
    parameter int IN_W = 22
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,
    input logic flush_i,
    input logic valid_i,
    input logic signed [IN_W-1:0] re_i,
    input logic signed [IN_W-1:0] im_i,
    output logic valid_o,
    output phase_t angle_o
);

  `include "tdr_assert.svh"

  localparam int STEPS = 14;
  localparam int WORK_W = IN_W + 2;
  localparam phase_t HALF_TURN = phase_t'(32768);

  typedef logic signed [WORK_W-1:0] work_t;

  // atan(2^-k) in phase units, 2^16 per turn
  localparam phase_t [STEPS-1:0] ARCTAN = {
    16'd1,
    16'd3,
    16'd5,
    16'd10,
    16'd20,
    16'd41,
    16'd81,
    16'd163,
    16'd326,
    16'd651,
    16'd1297,
    16'd2555,
    16'd4836,
    16'd8192
  };

  work_t  [STEPS:0] x_q;
  work_t  [STEPS:0] y_q;
  phase_t [STEPS:0] z_q;
  logic   [STEPS:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_q <= '0;
      y_q <= '0;
      z_q <= '0;
      valid_q <= '0;
    end else if (clear_i || flush_i) begin
      x_q <= '0;
      y_q <= '0;
      z_q <= '0;
      valid_q <= '0;
    end else begin
      // Turn the left half-plane over so the steps can reach every angle
      valid_q[0] <= valid_i;
      if (re_i < 0) begin
        x_q[0] <= -WORK_W'(re_i);
        y_q[0] <= -WORK_W'(im_i);
        z_q[0] <= HALF_TURN;
      end else begin
        x_q[0] <= WORK_W'(re_i);
        y_q[0] <= WORK_W'(im_i);
        z_q[0] <= '0;
      end

      for (int k = 0; k < STEPS; k++) begin
        valid_q[k+1] <= valid_q[k];
        if (y_q[k] < 0) begin
          x_q[k+1] <= x_q[k] - (y_q[k] >>> k);
          y_q[k+1] <= y_q[k] + (x_q[k] >>> k);
          z_q[k+1] <= z_q[k] - ARCTAN[k];
        end else begin
          x_q[k+1] <= x_q[k] + (y_q[k] >>> k);
          y_q[k+1] <= y_q[k] - (x_q[k] >>> k);
          z_q[k+1] <= z_q[k] + ARCTAN[k];
        end
      end
    end
  end

  assign valid_o = valid_q[STEPS];
  assign angle_o = z_q[STEPS];

  `TDR_ASSERT_NEVER(x_positive, valid_q[1] && (x_q[1] < 0), clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(valid_known, valid_o, clk_i, rst_ni)

endmodule
