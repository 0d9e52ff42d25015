// Brute-force reference for one 4D decision
module tdr_det_d4_check #(
    parameter int WIDTH = 12,
    parameter int THRESHOLD = 229,
    parameter int AMPLITUDE = 256,
    localparam int COMPONENTS = 4,
    localparam int MARGIN_W = WIDTH + 2
) (
    input  logic [COMPONENTS-1:0][WIDTH-1:0] value_i,
    input  logic                             qam_i,
    input  logic                             even_i,
    input  logic [COMPONENTS-1:0]            sign_i,
    input  logic [COMPONENTS-1:0]            outer_i,
    input  logic [  MARGIN_W-1:0]            margin_i,
    output logic                             parity_ok_o,
    output logic                             point_ok_o,
    output logic                             nearest_ok_o,
    output logic                             minimum_ok_o,
    output logic                             rule_ok_o,
    output logic                             margin_ok_o,
    output logic                             cost_tie_o,
    output logic                             level_tie_o
);

  localparam int LEVELS = 4;
  localparam int POINTS = 1 << (2 * COMPONENTS);
  localparam int DIST_W = 2 * WIDTH + 8;
  localparam int SCALED_W = DIST_W + MARGIN_W;

  typedef logic signed [DIST_W-1:0] dist_t;
  typedef logic [DIST_W-1:0] cost_t;
  typedef logic [SCALED_W-1:0] scaled_t;

  // Level index {sign, outer}, in the order a tie prefers: larger magnitude,
  // then positive
  localparam logic [1:0] PREFERENCE[LEVELS] = '{2'b01, 2'b11, 2'b00, 2'b10};

  function automatic int level(int index, bit qam);
    int magnitude;
    if (!qam) begin
      magnitude = 2 * AMPLITUDE;
    end else if (index % 2 == 1) begin
      magnitude = 3 * THRESHOLD;
    end else begin
      magnitude = THRESHOLD;
    end
    return (index >= 2) ? -magnitude : magnitude;
  endfunction

  function automatic dist_t smaller(dist_t a, dist_t b);
    return (a < b) ? a : b;
  endfunction

  // Squared distance of each component to each level. We compare 2v with the
  // doubled levels so that b = THRESHOLD/2 stays an integer, and leave out the
  // 4v^2 term, which every point shares, so that the solver only meets
  // products with constants.
  dist_t [COMPONENTS-1:0][LEVELS-1:0] part;

  always_comb begin
    for (int c = 0; c < COMPONENTS; c++) begin
      dist_t value;
      value = dist_t'($signed(value_i[c]));
      for (int l = 0; l < LEVELS; l++) begin
        if (qam_i) begin
          part[c][l] = dist_t'(level(l, 1'b1) * level(l, 1'b1)) -
              dist_t'(4 * level(l, 1'b1)) * value;
        end else begin
          part[c][l] = dist_t'(level(l, 1'b0) * level(l, 1'b0)) -
              dist_t'(4 * level(l, 1'b0)) * value;
        end
      end
    end
  end

  // Decision against every point
  dist_t decided;

  always_comb begin
    decided = '0;
    for (int c = 0; c < COMPONENTS; c++) begin
      decided = decided + part[c][{sign_i[c], outer_i[c]}];
    end

    nearest_ok_o = 1'b1;
    for (int p = 0; p < POINTS; p++) begin
      logic  [COMPONENTS-1:0] sign;
      logic  [COMPONENTS-1:0] outer;
      dist_t                  distance;
      sign = p[COMPONENTS-1:0];
      outer = p[2*COMPONENTS-1:COMPONENTS];
      distance = '0;
      for (int c = 0; c < COMPONENTS; c++) begin
        distance = distance + part[c][{sign[c], outer[c]}];
      end
      if ((qam_i || (outer == '0)) && !(even_i && ^(sign ^ outer)) && (distance < decided)) begin
        nearest_ok_o = 1'b0;
      end
    end

    parity_ok_o = !even_i || !(^(sign_i ^ outer_i));
    point_ok_o  = qam_i || (outer_i == '0);
  end

  // Smallest distance over each parity class, one component at a time
  dist_t [1:0] best;

  always_comb begin
    best = '{default: '0};
    for (int c = 0; c < COMPONENTS; c++) begin
      dist_t [1:0] level_best;
      dist_t [1:0] next;
      logic  [1:0] found;
      found = '0;
      level_best = '{default: '0};
      for (int l = 0; l < LEVELS; l++) begin
        if ((qam_i || !l[0]) && (!found[^l[1:0]] || (part[c][l] < level_best[^l[1:0]]))) begin
          level_best[^l[1:0]] = part[c][l];
          found[^l[1:0]] = 1'b1;
        end
      end
      if (c == 0) begin
        next = level_best;
      end else begin
        next[0] = smaller(best[0] + level_best[0], best[1] + level_best[1]);
        next[1] = smaller(best[0] + level_best[1], best[1] + level_best[0]);
      end
      best = next;
    end
    minimum_ok_o = decided <= (even_i ? best[0] : smaller(best[0], best[1]));
  end

  // Reference by the documented rule, rebuilt from distances rather than
  // margins so that it shares no logic with the design
  logic  [COMPONENTS-1:0][1:0] nearest;
  logic  [COMPONENTS-1:0][1:0] second;
  cost_t [COMPONENTS-1:0]      cost;

  always_comb begin
    level_tie_o = 1'b0;
    for (int c = 0; c < COMPONENTS; c++) begin
      logic found;
      nearest[c] = 2'b00;
      second[c]  = 2'b10;
      found      = 1'b0;
      for (int l = 0; l < LEVELS; l++) begin
        if ((qam_i || !PREFERENCE[l][0])
            && (!found || (part[c][PREFERENCE[l]] < part[c][nearest[c]]))) begin
          nearest[c] = PREFERENCE[l];
          found      = 1'b1;
        end
      end
      found = 1'b0;
      for (int l = 0; l < LEVELS; l++) begin
        if ((qam_i || !PREFERENCE[l][0]) && (^PREFERENCE[l] != ^nearest[c])
            && (!found || (part[c][PREFERENCE[l]] < part[c][second[c]]))) begin
          second[c] = PREFERENCE[l];
          found     = 1'b1;
        end
      end
      cost[c] = cost_t'(part[c][second[c]] - part[c][nearest[c]]);

      // Another level as near as the chosen one, for coverage
      for (int l = 0; l < LEVELS; l++) begin
        if ((qam_i || !l[0]) && (l[1:0] != nearest[c]) && (part[c][l] == part[c][nearest[c]])) begin
          level_tie_o = 1'b1;
        end
        if ((qam_i || !l[0]) && (l[1:0] != second[c]) && (^l[1:0] != ^nearest[c])
            && (part[c][l] == part[c][second[c]])) begin
          level_tie_o = 1'b1;
        end
      end
    end
  end

  logic    [COMPONENTS-1:0][1:0] reference;
  logic                          odd;
  int                            weakest;
  cost_t                         first_cost;
  cost_t                         second_cost;
  scaled_t                       expected;
  scaled_t                       scaled;

  always_comb begin
    odd = 1'b0;
    for (int c = 0; c < COMPONENTS; c++) begin
      odd = odd ^ (^nearest[c]);
    end

    weakest = 0;
    for (int c = 1; c < COMPONENTS; c++) begin
      if (cost[c] < cost[weakest]) begin
        weakest = c;
      end
    end
    second_cost = '1;
    cost_tie_o  = 1'b0;
    for (int c = 0; c < COMPONENTS; c++) begin
      if ((c != weakest) && (cost[c] < second_cost)) begin
        second_cost = cost[c];
      end
    end
    first_cost = cost[weakest];
    cost_tie_o = even_i && odd && (second_cost == first_cost);

    reference  = nearest;
    if (even_i && odd) begin
      reference[weakest] = second[weakest];
    end
    rule_ok_o = 1'b1;
    for (int c = 0; c < COMPONENTS; c++) begin
      if ({sign_i[c], outer_i[c]} != reference[c]) begin
        rule_ok_o = 1'b0;
      end
    end

    // Every cost is the margin times 8*THRESHOLD (16*AMPLITUDE in QPSK)
    if (!even_i) begin
      expected = scaled_t'(first_cost);
    end else if (odd) begin
      expected = scaled_t'(cost_t'(second_cost - first_cost));
    end else begin
      expected = scaled_t'(first_cost) + scaled_t'(second_cost);
    end
    if (qam_i) begin
      scaled = scaled_t'(margin_i) * scaled_t'(8 * THRESHOLD);
    end else begin
      scaled = scaled_t'(margin_i) * scaled_t'(16 * AMPLITUDE);
    end
    margin_ok_o = scaled == expected;
  end

endmodule
