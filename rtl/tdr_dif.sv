// Differential decoder and output stream
//
// Each lane is differenced against the quadrants of the nearest earlier lane
// that updates the references, looking back at most three lanes and across
// the beat boundary through the last three lanes of the previous valid beat.
// PPM lanes that do not complete a pair are skipped. The y reference is kept
// in the frame of cpe's joint turn and turned by the turn of the lane it
// decodes. The decided bits, the
// reliability and the sideband tags are then packed into the AXI4-Stream beat.
module tdr_dif
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   clear_i,
    input  decision_t [           SYM_PER_CLK-1:0] dec_i,
    input  logic      [           SYM_PER_CLK-1:0] erase_i,
    input  logic      [           SYM_PER_CLK-1:0] turn_i,
    input  side_t                                  side_i,
    input  format_e                                format_pend_i,
    input  logic                                   cfg_force_i,
    output logic                                   axis_valid_o,
    output logic      [SYM_PER_CLK*AXIS_SYM_W-1:0] axis_data_o,
    output logic      [           AXIS_USER_W-1:0] axis_user_o,
    output dif_stat_t                              stat_o
);

  `include "tdr_assert.svh"

  localparam int N = SYM_PER_CLK;
  localparam int LOOKBACK = 3;
  localparam int QUADRANT_W = 2;

  typedef logic [QUADRANT_W-1:0] quadrant_t;

  function automatic quadrant_t quadrant(logic sign_re, logic sign_im);
    return {sign_im, sign_re ^ sign_im};
  endfunction

  function automatic logic [1:0] gray(quadrant_t change);
    return {change[1], change[1] ^ change[0]};
  endfunction

  // Upper bit of (to - from) mod 4
  function automatic logic half_turns(quadrant_t to, quadrant_t from);
    return to[1] ^ from[1] ^ (!to[0] && from[0]);
  endfunction

  // Per-lane generation, of which dif needs only the formats
  /* verilator lint_off UNUSEDSIGNAL */
  mark_t           bound;
  /* verilator lint_on UNUSEDSIGNAL */
  format_e [N-1:0] lane_format;

  tdr_lane_format #(
      .SYM_PER_CLK(N)
  ) u_lane_format (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .format_pend_i(format_pend_i),
      .force_i      (cfg_force_i),
      .commit_i     (side_i.commit_x),
      .format_o     (lane_format),
      .bound_o      (bound)
  );

  // Input registers
  decision_t [N-1:0] dec_q;
  format_e   [N-1:0] format_q;
  logic      [N-1:0] turn_q;
  logic      [N-1:0] erase_q;
  side_t             side_q;

  always_ff @(posedge clk_i) begin
    dec_q <= dec_i;
    format_q <= lane_format;
    turn_q <= turn_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_q <= '0;
      side_q  <= '0;
    end else if (clear_i) begin
      erase_q <= '0;
      side_q  <= '0;
    end else begin
      erase_q <= erase_i;
      side_q  <= side_i;
    end
  end

  // Quadrants and updaters, the carried lanes of the previous beat first. The
  // stream keeps y in the frame of the joint turn, so that a change of the
  // turn moves the reference with the symbol.
  quadrant_t [  LOOKBACK-1:0] carry_x_q;
  quadrant_t [  LOOKBACK-1:0] carry_y_q;
  logic      [  LOOKBACK-1:0] carry_update_q;

  quadrant_t [         N-1:0] current_y;
  quadrant_t [N+LOOKBACK-1:0] stream_x;
  quadrant_t [N+LOOKBACK-1:0] stream_y;
  logic      [N+LOOKBACK-1:0] stream_update;

  always_comb begin
    for (int i = 0; i < LOOKBACK; i++) begin
      stream_x[i] = carry_x_q[i];
      stream_y[i] = carry_y_q[i];
      stream_update[i] = carry_update_q[i];
    end
    for (int k = 0; k < N; k++) begin
      current_y[k] = quadrant(dec_q[k].label[4], dec_q[k].label[5]);
      stream_x[LOOKBACK+k] = quadrant(dec_q[k].label[0], dec_q[k].label[1]);
      stream_y[LOOKBACK+k] = current_y[k] - quadrant_t'(turn_q[k]);
      stream_update[LOOKBACK+k] = (format_q[k] != FMT_PPM_QPSK) || dec_q[k].label[3];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_x_q <= '0;
      carry_y_q <= '0;
      carry_update_q <= '1;
    end else if (clear_i) begin
      carry_x_q <= '0;
      carry_y_q <= '0;
      carry_update_q <= '1;
    end else if (side_q.valid) begin
      for (int i = 0; i < LOOKBACK; i++) begin
        carry_x_q[i] <= stream_x[N+i];
        carry_y_q[i] <= stream_y[N+i];
        carry_update_q[i] <= stream_update[N+i];
      end
    end
  end

  // Demapping
  logic [N-1:0][BITS_W-1:0] bits;

  always_comb begin
    for (int k = 0; k < N; k++) begin
      quadrant_t reference_x;
      quadrant_t reference_y;
      quadrant_t change_x;
      quadrant_t change_y;
      logic [1:0] inner_x;
      logic [1:0] inner_y;
      logic [1:0] magnitude_x;
      logic [1:0] magnitude_y;
      logic [1:0] slot;
      logic complete;
      logic polarization;

      // Nearest updater among the three lanes before, y turned into the frame
      // of this lane
      if (stream_update[LOOKBACK+k-1]) begin
        reference_x = stream_x[LOOKBACK+k-1];
        reference_y = stream_y[LOOKBACK+k-1];
      end else if (stream_update[LOOKBACK+k-2]) begin
        reference_x = stream_x[LOOKBACK+k-2];
        reference_y = stream_y[LOOKBACK+k-2];
      end else begin
        reference_x = stream_x[LOOKBACK+k-3];
        reference_y = stream_y[LOOKBACK+k-3];
      end
      reference_y = reference_y + quadrant_t'(turn_q[k]);

      magnitude_x = dec_q[k].label[3:2];
      magnitude_y = dec_q[k].label[7:6];
      slot = {dec_q[k].label[6], dec_q[k].label[2]};
      complete = dec_q[k].label[3];
      change_x = stream_x[LOOKBACK+k] - reference_x;
      change_y = current_y[k] - reference_y;
      // Position in the quadrant, swapped in odd quadrants
      inner_x = stream_x[LOOKBACK+k][0] ? {magnitude_x[0], magnitude_x[1]} : magnitude_x;
      inner_y = current_y[k][0] ? {magnitude_y[0], magnitude_y[1]} : magnitude_y;
      polarization = half_turns(current_y[k], stream_x[LOOKBACK+k]) ^
          half_turns(reference_y, reference_x);

      unique case (format_q[k])
        FMT_PM_16QAM: bits[k] = {inner_y, gray(change_y), inner_x, gray(change_x)};
        FMT_SP_128QAM: bits[k] = {1'b0, inner_y[0], gray(change_y), inner_x, gray(change_x)};
        FMT_PS_QPSK: bits[k] = {5'b0, polarization, gray(change_x)};
        FMT_PPM_QPSK: begin
          if (complete) begin
            bits[k] = {2'b0, slot[1], gray(change_y), slot[0], gray(change_x)};
          end else begin
            bits[k] = '0;
          end
        end
        default: bits[k] = {4'b0, gray(change_y), gray(change_x)};
      endcase
    end
  end

  // Decode registers
  logic    [N-1:0][       BITS_W-1:0] bits_q;
  logic    [N-1:0][RELIABILITY_W-1:0] reliability_q;
  format_e                            last_format_q;
  logic    [N-1:0]                    erase_late_q;
  // pal clears the y marks, so they are never read here
  /* verilator lint_off UNUSEDSIGNAL */
  side_t                              side_late_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    bits_q <= bits;
    last_format_q <= format_q[N-1];
    for (int k = 0; k < N; k++) begin
      reliability_q[k] <= dec_q[k].reliability;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_late_q <= '0;
      side_late_q  <= '0;
    end else if (clear_i) begin
      erase_late_q <= '0;
      side_late_q  <= '0;
    end else begin
      erase_late_q <= erase_q;
      side_late_q  <= side_q;
    end
  end

  // Output beat
  logic                                   locked;
  logic [          N-1:0][AXIS_SYM_W-1:0] symbols;
  logic [AXIS_USER_W-1:0]                 user;

  assign locked = side_late_q.acq == ACQ_UP;

  always_comb begin
    for (int k = 0; k < N; k++) begin
      symbols[k] = {
        side_late_q.slip.valid && (int'(side_late_q.slip.lane) == k),
        side_late_q.commit_x.valid && (int'(side_late_q.commit_x.lane) == k),
        erase_late_q[k],
        side_late_q.frame_x.valid && (int'(side_late_q.frame_x.lane) == k),
        locked ? reliability_q[k] : '0,
        bits_q[k]
      };
    end
    user = {
      last_format_q,
      (side_late_q.acq == ACQ_SEARCH) || locked,
      !locked,
      side_late_q.slip.valid && side_late_q.slip_drop
    };
  end

  always_ff @(posedge clk_i) begin
    axis_data_o <= symbols;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axis_valid_o <= 1'b0;
      axis_user_o  <= '0;
      stat_o       <= '0;
    end else if (clear_i) begin
      axis_valid_o <= 1'b0;
      axis_user_o  <= '0;
      stat_o       <= '0;
    end else begin
      axis_valid_o <= side_late_q.valid;
      axis_user_o <= user;
      stat_o <= '{
          overrun: side_late_q.valid && user[0],
          erased: side_late_q.valid && (|erase_late_q)
      };
    end
  end

  // Assertions
  `TDR_ASSERT_KNOWN(a_valid_known, axis_valid_o, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(a_user_known, axis_valid_o ? axis_user_o : '0, clk_i, rst_ni)
  `TDR_ASSERT_NEVER(a_stat_without_beat, (stat_o.overrun || stat_o.erased) && !axis_valid_o, clk_i,
                    rst_ni)

  for (genvar k = 0; k < N; k++) begin : g_assert
    `TDR_ASSERT_NEVER(
        a_reliability_unlocked,
        axis_valid_o && axis_user_o[1] && (axis_data_o[AXIS_SYM_W*k+8+:RELIABILITY_W] != '0), clk_i,
        rst_ni)
  end

endmodule
