// Full-width D4 decision against brute force, with the proof's properties as SVA
module tb;
  import tdr_pkg::*;

  `include "tdr_assert.svh"

  localparam int WIDTH = SYM_W;
  localparam int THRESHOLD = 229;
  localparam int COMPONENTS = 4;
  localparam int MAGNITUDE_W = WIDTH + 1;
  localparam int MARGIN_W = WIDTH + 2;
  localparam int LATENCY = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Stimulus
  logic [COMPONENTS-1:0][     WIDTH-1:0]            value;
  logic                                             qam;
  logic                                             even;

  logic [   LATENCY-1:0][COMPONENTS-1:0][WIDTH-1:0] value_q;
  logic [   LATENCY-1:0]                            qam_q;
  logic [   LATENCY-1:0]                            even_q;

  always_ff @(posedge clk) begin
    value_q <= {value_q[LATENCY-2:0], value};
    qam_q   <= {qam_q[LATENCY-2:0], qam};
    even_q  <= {even_q[LATENCY-2:0], even};
  end

  logic [1:0] filled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else if (filled_q != 2'(LATENCY)) begin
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
      .clk_i         (clk),
      .value_i       (value),
      .qam_i         (qam),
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
      .AMPLITUDE(QPSK_AMPLITUDE)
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

  logic magnitude_ok;
  logic rounded_sign_ok;
  logic filled;

  always_comb begin
    magnitude_ok = 1'b1;
    rounded_sign_ok = 1'b1;
    for (int c = 0; c < COMPONENTS; c++) begin
      logic signed [WIDTH:0] wide;
      wide = {value[c][WIDTH-1], value[c]};
      if (magnitude[c] != MAGNITUDE_W'(wide < 0 ? -wide : wide)) begin
        magnitude_ok = 1'b0;
      end
      if (rounded_sign[c] != value_q[0][c][WIDTH-1]) begin
        rounded_sign_ok = 1'b0;
      end
    end
  end

  assign filled = filled_q == 2'(LATENCY);

  // Properties
  `TDR_ASSERT(a_even_parity, !filled || parity_ok, clk, rst_n)
  `TDR_ASSERT(a_on_lattice, !filled || point_ok, clk, rst_n)
  `TDR_ASSERT(a_nearest, !filled || nearest_ok, clk, rst_n)
  `TDR_ASSERT(a_minimum, !filled || minimum_ok, clk, rst_n)
  `TDR_ASSERT(a_tie_rule, !filled || rule_ok, clk, rst_n)
  `TDR_ASSERT(a_margin, !filled || margin_ok, clk, rst_n)
  `TDR_ASSERT(a_rounded_sign, !filled || rounded_sign_ok, clk, rst_n)
  `TDR_ASSERT(a_magnitude, magnitude_ok, clk, rst_n)
  `TDR_COVER(c_cost_tie, filled && cost_tie && qam_q[LATENCY-1], clk, rst_n)
  `TDR_COVER(c_level_tie, filled && level_tie && even_q[LATENCY-1], clk, rst_n)

  // Draws, weighted towards the levels, the thresholds and equal margins
  function automatic logic [WIDTH-1:0] draw(logic [WIDTH-1:0] first, logic qam_format);
    int pick;
    int center;
    int noise;
    pick = $urandom_range(99);
    if (pick < 25) begin
      return WIDTH'($urandom);
    end
    if (pick < 55) begin
      if (!qam_format) begin
        center = QPSK_AMPLITUDE;
      end else begin
        center = ($urandom_range(1) == 1) ? 114 : 343;
      end
      noise = int'($urandom_range(120)) - 60;
      return WIDTH'(($urandom_range(1) == 1 ? center : -center) + noise);
    end
    if (pick < 75) begin
      center = ($urandom_range(2) == 0) ? 0 : THRESHOLD;
      noise  = int'($urandom_range(4)) - 2;
      return WIDTH'(($urandom_range(1) == 1 ? center : -center) + noise);
    end
    if (pick < 95) begin
      return ($urandom_range(1) == 1) ? first : -first;
    end
    case ($urandom_range(
        3
    ))
      0: return WIDTH'(-(1 << (WIDTH - 1)));
      1: return WIDTH'((1 << (WIDTH - 1)) - 1);
      2: return WIDTH'(-(1 << (WIDTH - 1)) + 1);
      default: return '0;
    endcase
  endfunction

  task automatic drive();
    logic [WIDTH-1:0] first;
    qam = $urandom_range(3) != 0;
    even = $urandom_range(3) != 0;
    first = draw(WIDTH'(THRESHOLD), qam);
    value[0] = first;
    for (int c = 1; c < COMPONENTS; c++) begin
      value[c] = draw(first, qam);
    end
  endtask

  // Run
  int symbols = 1000000;
  int checked;
  int cost_ties;
  int level_ties;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked    <= 0;
      cost_ties  <= 0;
      level_ties <= 0;
    end else if (filled) begin
      checked <= checked + 1;
      cost_ties <= cost_ties + int'(cost_tie && qam_q[LATENCY-1]);
      level_ties <= level_ties + int'(level_tie && even_q[LATENCY-1]);
    end
  end

  initial begin
    int seed;
    seed = 1;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    void'($value$plusargs("symbols=%d", symbols));
    drive();
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    while (checked < symbols) begin
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    $display("det_d4: %0d symbols checked, %0d parity ties, %0d level ties", checked, cost_ties,
             level_ties);
    if (cost_ties == 0 || level_ties == 0) begin
      $error("det_d4: a tie case was never drawn");
    end
    $finish;
  end

endmodule
