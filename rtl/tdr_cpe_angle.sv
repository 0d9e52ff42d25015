// Angle of a complex value by a pipelined vectoring CORDIC
//
// The value is first folded into the right half-plane, then each stage turns
// it towards the real axis by atan(2^-i) and keeps the sum of the turns. The
// angle carries three guard bits and is rounded to a phase_t at the end.
module tdr_cpe_angle
  import tdr_pkg::*;
#(
    parameter int WIDTH = 21,
    // 1 registers the value before the fold, one clock more
    parameter bit INPUT_REGISTER = 1'b0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic signed [WIDTH-1:0] re_i,
    input  logic signed [WIDTH-1:0] im_i,
    output phase_t                  angle_o
);

  `include "tdr_assert.svh"

  localparam int ITERATIONS = 14;
  localparam int STAGES = ITERATIONS + 1;
  localparam int GUARD_W = 3;
  localparam int ANGLE_W = PHASE_W + GUARD_W;
  localparam int VECTOR_W = WIDTH + 2;
  localparam logic [ANGLE_W-1:0] HALF_TURN = 1 << (ANGLE_W - 1);
  localparam logic [ANGLE_W-1:0] ROUND_HALF = 1 << (GUARD_W - 1);

  // round(atan(2^-i) * 2^19 / (2*pi))
  function automatic logic [ANGLE_W-1:0] turn(int index);
    unique case (index)
      0: return 65536;
      1: return 38688;
      2: return 20442;
      3: return 10377;
      4: return 5208;
      5: return 2607;
      6: return 1304;
      7: return 652;
      8: return 326;
      9: return 163;
      10: return 81;
      11: return 41;
      12: return 20;
      default: return 10;
    endcase
  endfunction

  typedef struct packed {
    logic signed [VECTOR_W-1:0] re;
    logic signed [VECTOR_W-1:0] im;
    logic [ANGLE_W-1:0] angle;
  } vector_t;

  logic signed [WIDTH-1:0] re;
  logic signed [WIDTH-1:0] im;
  vector_t [STAGES-1:0] stage_d;
  vector_t [STAGES-1:0] stage_q;
  phase_t angle_d;
  phase_t angle_q;

  if (INPUT_REGISTER) begin : g_input_register
    logic signed [WIDTH-1:0] re_q;
    logic signed [WIDTH-1:0] im_q;
    always_ff @(posedge clk_i) begin
      re_q <= re_i;
      im_q <= im_i;
    end
    assign re = re_q;
    assign im = im_q;
  end else begin : g_input_wire
    assign re = re_i;
    assign im = im_i;
  end

  // Fold into the right half-plane
  always_comb begin
    if (re < 0) begin
      stage_d[0].re = -VECTOR_W'(re);
      stage_d[0].im = -VECTOR_W'(im);
      stage_d[0].angle = HALF_TURN;
    end else begin
      stage_d[0].re = VECTOR_W'(re);
      stage_d[0].im = VECTOR_W'(im);
      stage_d[0].angle = '0;
    end
  end

  // Micro-rotations
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iteration
    always_comb begin
      if (stage_q[i].im >= 0) begin
        stage_d[i+1].re = stage_q[i].re + (stage_q[i].im >>> i);
        stage_d[i+1].im = stage_q[i].im - (stage_q[i].re >>> i);
        stage_d[i+1].angle = stage_q[i].angle + turn(i);
      end else begin
        stage_d[i+1].re = stage_q[i].re - (stage_q[i].im >>> i);
        stage_d[i+1].im = stage_q[i].im + (stage_q[i].re >>> i);
        stage_d[i+1].angle = stage_q[i].angle - turn(i);
      end
    end
  end

  assign angle_d = PHASE_W'((stage_q[STAGES-1].angle + ROUND_HALF) >> GUARD_W);

  // Data pipeline, no reset: the caller qualifies the result
  always_ff @(posedge clk_i) begin
    stage_q <= stage_d;
    angle_q <= angle_d;
  end

  assign angle_o = angle_q;

  // Folding leaves the vector in the right half-plane
  `TDR_ASSERT(a_folded, $isunknown(stage_q[0]) || stage_q[0].re >= 0, clk_i, rst_ni)

endmodule
