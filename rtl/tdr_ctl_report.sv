// Framer report to tracker candidate, with the slip history
//
// A report names a start in an output beat that ctl processed K clocks ago.
// We turn it into a symbol index, count the recent slips after that index and
// hand the tracker the implied next start as a countdown from the beat it
// compares in, REPORT_STAGES clocks after the report. Slips of the beats in
// between are added as they pass, so no correction is lost.
module tdr_ctl_report
  import tdr_pkg::*;
  import tdr_ctl_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic                          clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          clear_i,
    input  logic                          beat_valid_i,
    input  logic        [    COUNT_W-1:0] beat_index_i,
    input  slip_t                         slip_i,
    input  logic                          frame_valid_i,
    input  logic        [FRAME_NUM_W-1:0] frame_number_i,
    input  lane_t                         frame_lane_i,
    input  logic        [           15:0] report_delay_i,
    input  logic        [    DELAY_W-1:0] pol_delay_i,
    input  logic        [FRAME_LEN_W-1:0] frame_len_i,
    output logic                          valid_o,
    output logic signed [    TRACK_W-1:0] count_x_o,
    output logic signed [            1:0] delta_o,
    output logic        [FRAME_NUM_W-1:0] number_o,
    output logic                          ambiguous_o,
    output logic                          anchor_load_o,
    output logic signed [    TRACK_W-1:0] anchor_x_o,
    output logic signed [    TRACK_W-1:0] anchor_y_o,
    output logic signed [    TRACK_W-1:0] anchor_next_x_o,
    output logic signed [    TRACK_W-1:0] anchor_next_y_o,
    output logic        [FRAME_NUM_W-1:0] anchor_number_o
);

  `include "tdr_assert.svh"

  localparam int N = SYM_PER_CLK;
  localparam int LANE_BITS = $clog2(SYM_PER_CLK);
  // Clocks from side_o to the output stream
  localparam int IN_LATENCY = fe_latency(N) + cdc_latency(N) + tr_latency(N) + ctl_latency(N);
  localparam int OUT_LATENCY = total_latency(N) - IN_LATENCY;
  localparam int CORR_W = 5;
  localparam logic signed [TRACK_W-1:0] BEAT = TRACK_W'(N);
  localparam int HIST_PTR_W = $clog2(SLIP_HISTORY);
  localparam int AGE_BIT = COUNT_W - 2;

  typedef struct packed {
    logic valid;
    logic drop;
    logic [COUNT_W-1:0] index;
  } history_t;

  // Report offsets, K beats and K + REPORT_STAGES beats in symbols
  logic [TRACK_W-1:0] back_d;
  logic [TRACK_W-1:0] back_q;
  logic [TRACK_W-1:0] far_d;
  logic [TRACK_W-1:0] far_q;

  assign back_d = TRACK_W'({report_delay_i, LANE_BITS'(0)}) + TRACK_W'((OUT_LATENCY + 1) * N);
  assign far_d  = back_d + TRACK_W'(REPORT_STAGES * N);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_q <= '0;
      far_q  <= '0;
    end else begin
      back_q <= back_d;
      far_q  <= far_d;
    end
  end

  // Slip history. An entry leaves at the second crossing of a multiple of
  // 2^AGE_BIT after it was written, so no entry is 2^(COUNT_W-1) symbols
  // old, where the modular test below would take it for a recent slip.
  history_t [SLIP_HISTORY-1:0] history_q;
  logic [SLIP_HISTORY-1:0] aged_q;
  logic [HIST_PTR_W-1:0] history_ptr_q;
  logic epoch_q;
  logic age_tick;

  assign age_tick = (beat_index_i[AGE_BIT] != epoch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
      aged_q <= '0;
      history_ptr_q <= '0;
      epoch_q <= 1'b0;
    end else if (clear_i) begin
      history_q <= '0;
      aged_q <= '0;
      history_ptr_q <= '0;
      epoch_q <= 1'b0;
    end else begin
      epoch_q <= beat_index_i[AGE_BIT];
      if (age_tick) begin
        for (int k = 0; k < SLIP_HISTORY; k++) begin
          if (aged_q[k]) begin
            history_q[k].valid <= 1'b0;
          end
          aged_q[k] <= history_q[k].valid;
        end
      end
      if (beat_valid_i && slip_i.valid) begin
        history_q[history_ptr_q] <= '{
            valid: 1'b1,
            drop: slip_i.drop,
            index: beat_index_i | COUNT_W'(slip_i.lane)
        };
        aged_q[history_ptr_q] <= 1'b0;
        history_ptr_q <= history_ptr_q + HIST_PTR_W'(1);
      end
    end
  end

  // Slip of the current beat as a signed step
  logic signed [CORR_W-1:0] slip_step;

  always_comb begin
    slip_step = '0;
    if (beat_valid_i && slip_i.valid) begin
      slip_step = slip_i.drop ? -CORR_W'(1) : CORR_W'(1);
    end
  end

  // Stage A: start index of the report
  logic a_valid_q;
  logic [FRAME_NUM_W-1:0] a_number_q;
  lane_t a_lane_q;
  logic [COUNT_W-1:0] a_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q  <= 1'b0;
      a_number_q <= '0;
      a_lane_q   <= '0;
      a_index_q  <= '0;
    end else if (clear_i) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= frame_valid_i;
      if (frame_valid_i) begin
        a_number_q <= frame_number_i;
        a_lane_q   <= frame_lane_i;
        a_index_q  <= (beat_index_i - COUNT_W'(back_q)) | COUNT_W'(frame_lane_i);
      end
    end
  end

  // Stage B: which recorded slips lie after the reported start. A drop on
  // the start itself makes the report ambiguous, because the frame may have
  // lost its first symbol there.
  logic [SLIP_HISTORY-1:0] after;
  logic [SLIP_HISTORY-1:0] drop_at_start;
  logic [COUNT_W-1:0] distance[SLIP_HISTORY];

  always_comb begin
    for (int k = 0; k < SLIP_HISTORY; k++) begin
      distance[k] = history_q[k].index - a_index_q;
      after[k] = history_q[k].valid && !distance[k][COUNT_W-1] && (distance[k] != '0);
      drop_at_start[k] = history_q[k].valid && history_q[k].drop && (distance[k] == '0);
    end
  end

  logic b_valid_q;
  logic b_ambiguous_q;
  logic [FRAME_NUM_W-1:0] b_number_q;
  logic [SLIP_HISTORY-1:0] b_insert_q;
  logic [SLIP_HISTORY-1:0] b_drop_q;
  logic signed [CORR_W-1:0] b_slip_q;
  logic signed [TRACK_W-1:0] b_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_ambiguous_q <= 1'b0;
      b_number_q <= '0;
      b_insert_q <= '0;
      b_drop_q <= '0;
      b_slip_q <= '0;
      b_base_q <= '0;
    end else if (clear_i) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
      if (a_valid_q) begin
        b_number_q <= a_number_q + FRAME_NUM_W'(1);
        b_ambiguous_q <= |drop_at_start;
        for (int k = 0; k < SLIP_HISTORY; k++) begin
          b_insert_q[k] <= after[k] && !history_q[k].drop;
          b_drop_q[k]   <= after[k] && history_q[k].drop;
        end
        b_slip_q <= slip_step;
        b_base_q <= TRACK_W'(frame_len_i) + TRACK_W'(a_lane_q) - $signed(far_q);
      end
    end
  end

  // Stage C: net correction
  logic signed [CORR_W-1:0] b_correction;

  always_comb begin
    b_correction = b_slip_q + slip_step;
    for (int k = 0; k < SLIP_HISTORY; k++) begin
      b_correction = b_correction + CORR_W'(b_insert_q[k]) - CORR_W'(b_drop_q[k]);
    end
  end

  logic c_valid_q;
  logic c_ambiguous_q;
  logic [FRAME_NUM_W-1:0] c_number_q;
  logic signed [CORR_W-1:0] c_correction_q;
  logic signed [TRACK_W-1:0] c_base_q;
  logic signed [TRACK_W-1:0] c_base_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_ambiguous_q <= 1'b0;
      c_number_q <= '0;
      c_correction_q <= '0;
      c_base_q <= '0;
      c_base_y_q <= '0;
    end else if (clear_i) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
      if (b_valid_q) begin
        c_number_q <= b_number_q;
        c_ambiguous_q <= b_ambiguous_q;
        c_correction_q <= b_correction;
        c_base_q <= b_base_q;
        c_base_y_q <= b_base_q + TRACK_W'(pol_delay_i);
      end
    end
  end

  // Stage D: candidate countdowns for the beat of the next clock, without
  // that clock's own slip, which is kept as a delta the way the trackers
  // keep theirs
  logic signed [1:0] slip_delta;

  always_comb begin
    slip_delta = 2'sd0;
    if (beat_valid_i && slip_i.valid) begin
      slip_delta = slip_i.drop ? -2'sd1 : 2'sd1;
    end
  end

  logic d_valid_q;
  logic d_ambiguous_q;
  logic [FRAME_NUM_W-1:0] d_number_q;
  // The trackers get their own copy of the number, loaded in every clock, so
  // that the compare's copy does not carry their load. Only its value in the
  // compare clock is ever used.
  logic [FRAME_NUM_W-1:0] d_anchor_number_q;
  logic signed [TRACK_W-1:0] d_count_x_q;
  logic signed [TRACK_W-1:0] d_count_y_q;
  logic signed [1:0] d_delta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      d_ambiguous_q <= 1'b0;
      d_number_q <= '0;
      d_count_x_q <= '0;
      d_count_y_q <= '0;
      d_delta_q <= '0;
    end else if (clear_i) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
      if (c_valid_q) begin
        d_number_q <= c_number_q;
        d_ambiguous_q <= c_ambiguous_q;
        d_count_x_q <= c_base_q + TRACK_W'(c_correction_q);
        d_count_y_q <= c_base_y_q + TRACK_W'(c_correction_q);
        d_delta_q <= slip_delta;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_anchor_number_q <= '0;
    end else begin
      d_anchor_number_q <= c_number_q;
    end
  end

  assign valid_o = d_valid_q;
  assign count_x_o = d_count_x_q;
  assign delta_o = d_delta_q;
  assign number_o = d_number_q;
  assign ambiguous_o = d_ambiguous_q;

  // Stage E: the candidate moved on by the beat of the compare clock, for the
  // trackers to take in the next clock if the compare asks for it. Each
  // tracker registers its own copy, to keep the fan-out inside it. The count
  // after the anchored beat is formed here too, once for each value of the
  // late slip of the compare beat, so that the trackers' own adder never
  // waits for the anchor select.
  logic signed [TRACK_W-1:0] e_base_x;
  logic signed [TRACK_W-1:0] e_base_y;
  logic signed [TRACK_W-1:0] e_next_x [3];
  logic signed [TRACK_W-1:0] e_next_y [3];
  logic signed [TRACK_W-1:0] e_pick_x;
  logic signed [TRACK_W-1:0] e_pick_y;

  assign e_base_x = d_count_x_q + TRACK_W'(d_delta_q) - BEAT;
  assign e_base_y = d_count_y_q + TRACK_W'(d_delta_q) - BEAT;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      e_next_x[k] = e_base_x - BEAT + TRACK_W'(k - 1);
      e_next_y[k] = e_base_y - BEAT + TRACK_W'(k - 1);
    end
  end

  always_comb begin
    unique case (slip_delta)
      -2'sd1: begin
        e_pick_x = e_next_x[0];
        e_pick_y = e_next_y[0];
      end
      2'sd1: begin
        e_pick_x = e_next_x[2];
        e_pick_y = e_next_y[2];
      end
      default: begin
        e_pick_x = e_next_x[1];
        e_pick_y = e_next_y[1];
      end
    endcase
  end

  assign anchor_load_o = d_valid_q;
  assign anchor_x_o = e_base_x;
  assign anchor_y_o = e_base_y;
  assign anchor_next_x_o = e_pick_x;
  assign anchor_next_y_o = e_pick_y;
  assign anchor_number_o = d_anchor_number_q;

  `TDR_ASSERT_KNOWN(report_known, frame_valid_i, clk_i, rst_ni)
  if (N < (1 << LANE_W)) begin : g_lane_check
    `TDR_ASSERT(report_lane_in_beat, frame_valid_i |-> (frame_lane_i < lane_t'(N)), clk_i, rst_ni)
  end
  // Every entry is younger than half the index range
  logic [SLIP_HISTORY-1:0] history_young;

  always_comb begin
    for (int k = 0; k < SLIP_HISTORY; k++) begin
      history_young[k] = !history_q[k].valid
          || ((beat_index_i - history_q[k].index) < (COUNT_W'(1) << (COUNT_W - 1)));
    end
  end

  `TDR_ASSERT(history_is_young, &history_young, clk_i, rst_ni)
  `TDR_ASSERT(history_index_aligned, beat_valid_i |-> (beat_index_i[LANE_BITS-1:0] == '0), clk_i,
              rst_ni)

endmodule
