// Frame start prediction for one polarization
//
// We hold the next predicted start as a signed countdown from lane 0 of the
// beat being processed, split into a count and the previous beat's slip (-1,
// 0 or +1, or -2 right after an early anchor) still to be added. After a start
// the frame length is added one beat later, when the next start is surely far,
// so this beat's slip never reaches the adder. An anchor replaces the
// prediction before the beat is applied.
module tdr_ctl_track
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
    input  slip_t                         slip_i,
    input  logic                          enable_i,
    input  logic                          take_i,
    input  logic                          take_early_i,
    input  logic                          anchor_load_i,
    input  logic signed [    TRACK_W-1:0] anchor_count_i,
    input  logic signed [    TRACK_W-1:0] anchor_next_i,
    input  logic        [FRAME_NUM_W-1:0] anchor_number_i,
    input  logic signed [    TRACK_W-1:0] length_i,
    output mark_t                         mark_o,
    output logic        [FRAME_NUM_W-1:0] start_number_o,
    output logic signed [    TRACK_W-1:0] count_o,
    output logic signed [            1:0] delta_o,
    output logic                          after_start_o,
    output logic        [FRAME_NUM_W-1:0] number_o,
    output logic        [FRAME_NUM_W-1:0] number_next_o
);

  `include "tdr_assert.svh"

  localparam int N = SYM_PER_CLK;
  localparam int LANE_BITS = $clog2(SYM_PER_CLK);
  localparam logic signed [TRACK_W-1:0] BACK = -TRACK_W'(N);

  // The slip of the beat in this clock as a step
  logic signed [1:0] beat_slip;

  assign beat_slip = !(beat_valid_i && slip_i.valid) ? 2'sd0 : (slip_i.drop ? -2'sd1 : 2'sd1);

  // Each tracker holds its own copy of the anchor and its strobe, one clock
  // after the compare asks for it, to keep their fan-out local
  logic anchor_q;
  logic early_q;
  logic signed [TRACK_W-1:0] stage_count_q;
  logic signed [TRACK_W-1:0] stage_next_q;
  logic signed [1:0] stage_delta_q;
  logic [FRAME_NUM_W-1:0] stage_number_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_q <= 1'b0;
      early_q <= 1'b0;
      stage_count_q <= '0;
      stage_next_q <= '0;
      stage_delta_q <= '0;
      stage_number_q <= '0;
    end else begin
      anchor_q <= take_i;
      early_q  <= take_i && take_early_i;
      if (anchor_load_i) begin
        stage_count_q  <= anchor_count_i;
        stage_next_q   <= anchor_next_i;
        stage_delta_q  <= beat_slip;
        stage_number_q <= anchor_number_i;
      end
    end
  end

  logic signed [TRACK_W-1:0] count_d;
  logic signed [TRACK_W-1:0] count_q;
  logic signed [1:0] delta_d;
  logic signed [1:0] delta_q;
  logic [FRAME_NUM_W-1:0] number_d;
  logic [FRAME_NUM_W-1:0] number_q;
  logic after_start_d;
  logic after_start_q;
  logic signed [TRACK_W-1:0] length_d;
  logic signed [TRACK_W-1:0] length_q;

  // Where a prediction lies in the beat, from compares of the count alone
  typedef struct packed {
    logic negative;
    logic beyond;
    logic last;
    logic next_beat;
    logic [LANE_BITS-1:0] lane;
  } place_t;


  function automatic place_t locate(logic signed [TRACK_W-1:0] count, logic signed [1:0] delta,
                                    logic after_start);
    place_t place;
    logic   at_or_above_minus_one;
    logic   at_or_above_zero;
    logic   at_or_above_one;
    logic   at_or_above_last;
    logic   at_or_above_beat;
    logic   at_or_above_beyond;
    logic   at_or_above_two;
    logic   at_or_above_further;
    logic   equal_further;
    logic   equal_last_less;
    logic   equal_last;
    logic   equal_beat;
    logic   equal_beyond;

    at_or_above_minus_one = (count >= -TRACK_W'(1));
    at_or_above_zero = !count[TRACK_W-1];
    at_or_above_one = (count >= TRACK_W'(1));
    at_or_above_last = (count >= TRACK_W'(N - 1));
    at_or_above_beat = (count >= TRACK_W'(N));
    at_or_above_beyond = (count >= TRACK_W'(N + 1));
    at_or_above_two = (count >= TRACK_W'(2));
    at_or_above_further = (count >= TRACK_W'(N + 2));
    equal_further = (count == TRACK_W'(N + 2));
    equal_last_less = (count == TRACK_W'(N - 2));
    equal_last = (count == TRACK_W'(N - 1));
    equal_beat = (count == TRACK_W'(N));
    equal_beyond = (count == TRACK_W'(N + 1));

    unique case (delta)
      2'sd1: begin
        place.negative = !at_or_above_minus_one;
        place.beyond = at_or_above_last;
        place.last = equal_last_less;
        place.next_beat = equal_last;
      end
      -2'sd1: begin
        place.negative = !at_or_above_one;
        place.beyond = at_or_above_beyond;
        place.last = equal_beat;
        place.next_beat = equal_beyond;
      end
      -2'sd2: begin
        place.negative = !at_or_above_two;
        place.beyond = at_or_above_further;
        place.last = equal_beyond;
        place.next_beat = equal_further;
      end
      default: begin
        place.negative = !at_or_above_zero;
        place.beyond = at_or_above_beat;
        place.last = equal_last;
        place.next_beat = equal_beat;
      end
    endcase
    if (after_start) begin
      place.negative = 1'b0;
      place.beyond = 1'b1;
      place.last = 1'b0;
      place.next_beat = 1'b0;
    end
    place.lane = count[LANE_BITS-1:0] + LANE_BITS'(delta);
    return place;
  endfunction

  // The held and the anchored prediction are placed side by side, and the
  // anchor only picks the result, because its fan-out would otherwise sit in
  // front of the compares.
  place_t held_place;
  place_t anchor_place;
  place_t place;
  logic [FRAME_NUM_W-1:0] base_number;
  logic base_negative;
  logic base_beyond;
  logic base_last;
  logic base_next_beat;
  logic [LANE_BITS-1:0] base_lane;

  assign held_place = locate(count_q, delta_q, after_start_q);
  assign anchor_place = locate(stage_count_q, stage_delta_q, 1'b0);
  assign place = anchor_q ? anchor_place : held_place;
  assign base_number = anchor_q ? stage_number_q : number_q;

  // The following number is formed ahead, so that a start only picks it
  logic [FRAME_NUM_W-1:0] following_number;

  assign following_number = base_number + FRAME_NUM_W'(1);
  assign base_negative = place.negative;
  assign base_beyond = place.beyond;
  assign base_last = place.last;
  assign base_next_beat = place.next_beat;
  assign base_lane = place.lane;

  // Slip correction of the mark: an insert moves a start at or after it, a
  // drop one after it. A start on the dropped symbol keeps its lane.
  logic [LANE_BITS-1:0] slip_lane;
  logic slip_insert;
  logic slip_drop;
  logic insert_hit;
  logic drop_hit;
  logic due;
  logic [LANE_BITS-1:0] mark_lane;

  assign slip_lane   = slip_i.lane[LANE_BITS-1:0];
  assign slip_insert = slip_i.valid && !slip_i.drop;
  assign slip_drop   = slip_i.valid && slip_i.drop;

  always_comb begin
    insert_hit = 1'b0;
    drop_hit   = 1'b0;
    if (!base_negative) begin
      insert_hit = slip_insert && (base_beyond || (base_lane >= slip_lane));
      drop_hit   = slip_drop && (base_beyond || (base_lane > slip_lane));
    end
  end

  // Start in this beat after the correction, or already missed
  assign due = base_negative
            || (!base_beyond && !(base_last && insert_hit))
            || (base_next_beat && drop_hit);

  always_comb begin
    mark_lane = base_lane;
    if (insert_hit) begin
      mark_lane = base_lane + LANE_BITS'(1);
    end else if (drop_hit) begin
      mark_lane = base_lane - LANE_BITS'(1);
    end
  end

  // Next count: count + delta - N, and the length of the frame that started
  // in the previous beat. This beat's slip becomes the next delta, because
  // the next start always lies after it. Only registers reach the adder.
  logic signed [TRACK_W-1:0] added_length;
  logic signed [TRACK_W-1:0] held_sum;
  logic signed [TRACK_W-1:0] sum;

  assign added_length = after_start_q ? length_q : '0;
  assign held_sum = count_q + added_length + BACK + TRACK_W'(delta_q);
  assign sum = anchor_q ? stage_next_q : held_sum;

  // An early anchor lies one symbol before the anchor count. We take the step
  // through the pending slip, which may then hold -2, because a fresh anchor
  // is always several beats ahead and the placement of this beat cannot see
  // the difference.
  logic signed [1:0] early_step;

  assign early_step = (anchor_q && early_q) ? -2'sd1 : 2'sd0;

  always_comb begin
    count_d = count_q;
    delta_d = delta_q;
    number_d = number_q;
    after_start_d = after_start_q;
    length_d = length_q;
    if (beat_valid_i) begin
      count_d = sum;
      delta_d = (slip_insert ? 2'sd1 : (slip_drop ? -2'sd1 : 2'sd0)) + early_step;
      number_d = due ? following_number : base_number;
      after_start_d = due;
      length_d = length_i;
    end else if (anchor_q) begin
      count_d = stage_count_q;
      delta_d = stage_delta_q + early_step;
      number_d = stage_number_q;
      after_start_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      delta_q <= '0;
      number_q <= '0;
      after_start_q <= 1'b0;
      length_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
      delta_q <= '0;
      number_q <= '0;
      after_start_q <= 1'b0;
      length_q <= '0;
    end else begin
      count_q <= count_d;
      delta_q <= delta_d;
      number_q <= number_d;
      after_start_q <= after_start_d;
      length_q <= length_d;
    end
  end

  // Marks carry lane 0 when not set
  assign mark_o.valid = beat_valid_i && enable_i && due && !base_negative;
  assign mark_o.lane = mark_o.valid ? lane_t'(mark_lane) : '0;
  assign start_number_o = base_number;
  assign count_o = count_q;
  assign delta_o = delta_q;
  assign after_start_o = after_start_q;
  assign number_o = number_q;
  // The parent keeps its own copy of the number for its status port
  assign number_next_o = clear_i ? '0 : number_d;

  if (N < (1 << LANE_W)) begin : g_lane_check
    `TDR_ASSERT(slip_lane_in_beat, slip_i.valid |-> (slip_i.lane < lane_t'(N)), clk_i, rst_ni)
  end
  // Only an early anchor leaves two symbols pending
  logic two_pending;

  assign two_pending = (anchor_q && early_q) || ((delta_q == -2'sd2) && !beat_valid_i && !anchor_q);

  `TDR_ASSERT(delta_is_one_slip, (delta_q == -2'sd2) |-> $past(two_pending), clk_i, rst_ni)

  `TDR_ASSERT(early_anchor_ahead, (anchor_q && early_q) |-> anchor_place.beyond, clk_i, rst_ni)

  // The next start must lie beyond the beat that adds the length
  `TDR_ASSERT(length_covers_beats, (beat_valid_i && due) |-> (length_i > TRACK_W'(3 * N)), clk_i,
              rst_ni)

endmodule
