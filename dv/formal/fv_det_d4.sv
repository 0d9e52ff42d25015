// Proof top for tdr_det_d4 at reduced width
module fv_det_d4 #(
    parameter int WIDTH = 6,
    parameter int THRESHOLD = 7,
    parameter int AMPLITUDE = 8,
    localparam int COMPONENTS = 4,
    localparam int MAGNITUDE_W = WIDTH + 1,
    localparam int MARGIN_W = WIDTH + 2
) (
    input logic                             clk_i,
    input logic [COMPONENTS-1:0][WIDTH-1:0] value_i,
    input logic                             qam_i,
    input logic                             even_i
);

  localparam int LATENCY = 2;

  // Inputs of the symbol now on the decision outputs
  logic [LATENCY-1:0][COMPONENTS-1:0][WIDTH-1:0] value_q;
  logic [LATENCY-1:0]                            qam_q;
  logic [LATENCY-1:0]                            even_q;

  always_ff @(posedge clk_i) begin
    value_q <= {value_q[LATENCY-2:0], value_i};
    qam_q   <= {qam_q[LATENCY-2:0], qam_i};
    even_q  <= {even_q[LATENCY-2:0], even_i};
  end

  // The pipeline holds no reset, so the checks start once it has filled.
  // The count is a proof-only register and takes its start value from here.
  logic [1:0] filled_q;

  initial filled_q = '0;

  always @(posedge clk_i) begin
    if (filled_q != 2'(LATENCY)) begin
      filled_q <= filled_q + 2'd1;
    end
  end

  logic [COMPONENTS-1:0][MAGNITUDE_W-1:0] magnitude;
  logic [COMPONENTS-1:0]                  rounded_sign;
  logic [COMPONENTS-1:0]                  sign;
  logic [COMPONENTS-1:0]                  outer;
  logic [  MARGIN_W-1:0]                  margin;

  tdr_det_d4 #(
      .WIDTH    (WIDTH),
      .THRESHOLD(THRESHOLD)
  ) u_dut (
      .clk_i         (clk_i),
      .value_i       (value_i),
      .qam_i         (qam_i),
      .even_i        (even_q[LATENCY-1]),
      .magnitude_o   (magnitude),
      .rounded_sign_o(rounded_sign),
      .sign_o        (sign),
      .outer_o       (outer),
      .margin_o      (margin)
  );

  logic parity_ok;
  logic point_ok;
  logic nearest_ok;
  logic minimum_ok;
  logic rule_ok;
  logic margin_ok;
  logic cost_tie;
  logic level_tie;

  tdr_det_d4_check #(
      .WIDTH    (WIDTH),
      .THRESHOLD(THRESHOLD),
      .AMPLITUDE(AMPLITUDE)
  ) u_check (
      .value_i     (value_q[LATENCY-1]),
      .qam_i       (qam_q[LATENCY-1]),
      .even_i      (even_q[LATENCY-1]),
      .sign_i      (sign),
      .outer_i     (outer),
      .margin_i    (margin),
      .parity_ok_o (parity_ok),
      .point_ok_o  (point_ok),
      .nearest_ok_o(nearest_ok),
      .minimum_ok_o(minimum_ok),
      .rule_ok_o   (rule_ok),
      .margin_ok_o (margin_ok),
      .cost_tie_o  (cost_tie),
      .level_tie_o (level_tie)
  );

  // Side outputs of the early stages
  logic magnitude_ok;
  logic rounded_sign_ok;

  always_comb begin
    magnitude_ok = 1'b1;
    rounded_sign_ok = 1'b1;
    for (int c = 0; c < COMPONENTS; c++) begin
      logic signed [WIDTH:0] wide;
      wide = {value_i[c][WIDTH-1], value_i[c]};
      if (magnitude[c] != MAGNITUDE_W'(wide < 0 ? -wide : wide)) begin
        magnitude_ok = 1'b0;
      end
      if (rounded_sign[c] != value_q[0][c][WIDTH-1]) begin
        rounded_sign_ok = 1'b0;
      end
    end
  end

  // Properties
  // Unclocked checks see the outputs of the same step, so depth 3 (steps 0
  // to 2) reaches the first filled step.
  always_comb begin
    if (filled_q == 2'(LATENCY)) begin
      a_even_parity : assert (parity_ok);
      a_on_lattice : assert (point_ok);
      a_nearest : assert (nearest_ok);
      a_minimum : assert (minimum_ok);
      a_tie_rule : assert (rule_ok);
      a_margin : assert (margin_ok);
      a_rounded_sign : assert (rounded_sign_ok);
      c_cost_tie : cover (cost_tie && qam_q[LATENCY-1]);
      c_level_tie : cover (level_tie && even_q[LATENCY-1] && qam_q[LATENCY-1]);
    end
    a_magnitude : assert (magnitude_ok);
  end

endmodule
