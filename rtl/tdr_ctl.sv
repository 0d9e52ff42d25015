// Control unit: sideband tagging, generations, frame tracking and acquisition
//
// Every beat leaving tr is tagged here one clock later with the commit token,
// the frame marks of both polarizations, the slip mark and the acquisition
// state. Two trackers predict the x and y frame starts from the framer's
// reports and tr's slips, and a third holds a report that disagreed until a
// second one confirms it. The commit token rides on the x start of the armed
// frame. The acquisition sequencer walks the units' lock flags up to
// link-up and owns the polarization assignment.
module tdr_ctl
  import tdr_pkg::*;
  import tdr_ctl_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic                                           clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                           tr_valid_i,
    input  slip_t                                          slip_i,
    output side_t                                          side_o,
    input  logic                                           frame_valid_i,
    input  logic        [                 FRAME_NUM_W-1:0] frame_number_i,
    input  lane_t                                          frame_lane_i,
    input  fe_stat_t                                       fe_stat_i,
    input  tr_stat_t                                       tr_stat_i,
    input  eq_stat_t                                       eq_stat_i,
    input  pal_stat_t                                      pal_stat_i,
    input  foe_stat_t                                      foe_stat_i,
    input  cpe_stat_t                                      cpe_stat_i,
    input  dif_stat_t                                      dif_stat_i,
    input  side_t                                          det_side_i,
    input  cfg_t                                           shadow_i,
    input  link_cfg_t                                      link_i,
    input  ctl_cmd_t                                       cmd_i,
    output cfg_t                                           cfg_pend_o,
    output logic                                           cfg_force_o,
    output logic                                           cfg_load_o,
    output logic                                           clear_o,
    output logic        [fe_clear_copies(SYM_PER_CLK)-1:0] fe_clear_o,
    output logic                                           acquire_o,
    output logic                                           pol_swap_o,
    output eq_start_e                                      eq_start_o,
    output logic        [                     COUNT_W-1:0] sym_count_o,
    output ctl_status_t                                    status_o
);

  `include "tdr_assert.svh"

  localparam int N = SYM_PER_CLK;
  localparam int FLIP_W = $bits(link_i.flip_timeout);
  // An acquisition may take sixteen search timeouts before eq restarts
  localparam int ESCAPE_SHIFT = 4;
  localparam int ESCAPE_W = FLIP_W + ESCAPE_SHIFT;
  // Floor of the escape's timeout unit, so a short search timeout still
  // leaves an acquisition time to reach ACQ_SEARCH
  localparam int unsigned ESCAPE_FLOOR = 1024;
  localparam int IN_LATENCY = fe_latency(N) + cdc_latency(N) + tr_latency(N) + ctl_latency(N);
  localparam int TO_DET = total_latency(N) - IN_LATENCY - dif_latency(N);
  localparam logic signed [TRACK_W-1:0] LATE_LIMIT = TRACK_W'(N * total_latency(N));
  // Two of cpe's pair-test blocks after the flipped pairs reach it
  localparam int PAIR_HOLD = total_latency(N) + 512;
  localparam int PAIR_TIMER_W = $clog2(PAIR_HOLD + 1);
  // Clocks from a reported beat's processing to its compare, K + REPORT_STAGES
  localparam int REACH_W = 17;
  localparam int REACH_FIXED = total_latency(N) - IN_LATENCY + 1 + REPORT_STAGES;

  // Stream state
  logic clear_q;
  logic restart;
  logic beat_valid;
  logic [COUNT_W-1:0] next_index_q;
  logic [COUNT_W-1:0] count_q;

  assign restart = cmd_i.soft_restart;
  assign beat_valid = tr_valid_i && !clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q <= '0;
      count_q <= '0;
    end else if (restart) begin
      next_index_q <= '0;
      count_q <= '0;
    end else begin
      count_q <= next_index_q;
      if (beat_valid) begin
        next_index_q <= next_index_q + COUNT_W'(N);
      end
    end
  end

  // Framer reports
  logic report_valid;
  logic signed [TRACK_W-1:0] report_count_x;
  logic signed [1:0] report_delta;
  logic anchor_load;
  logic signed [TRACK_W-1:0] anchor_count_x;
  logic signed [TRACK_W-1:0] anchor_count_y;
  logic signed [TRACK_W-1:0] anchor_next_x;
  logic signed [TRACK_W-1:0] anchor_next_y;
  logic [FRAME_NUM_W-1:0] anchor_number;
  logic [FRAME_NUM_W-1:0] report_number;
  logic report_ambiguous;
  logic anchor_early;
  logic [FRAME_LEN_W-1:0] x_len_q;

  tdr_ctl_report #(
      .SYM_PER_CLK(N)
  ) u_report (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (restart),
      .beat_valid_i   (beat_valid),
      .beat_index_i   (next_index_q),
      .slip_i         (slip_i),
      .frame_valid_i  (frame_valid_i),
      .frame_number_i (frame_number_i),
      .frame_lane_i   (frame_lane_i),
      .report_delay_i (link_i.report_delay),
      .pol_delay_i    (link_i.pol_delay),
      .frame_len_i    (x_len_q),
      .valid_o        (report_valid),
      .count_x_o      (report_count_x),
      .delta_o        (report_delta),
      .number_o       (report_number),
      .ambiguous_o    (report_ambiguous),
      .anchor_load_o  (anchor_load),
      .anchor_x_o     (anchor_count_x),
      .anchor_y_o     (anchor_count_y),
      .anchor_next_x_o(anchor_next_x),
      .anchor_next_y_o(anchor_next_y),
      .anchor_number_o(anchor_number)
  );

  // Acquisition state
  acq_e acq_d;
  acq_e acq_q;
  logic [FLIP_W-1:0] flip_timer_q;
  logic pol_swap_q;
  logic acquire_d;
  logic acquire_q;
  logic flip;
  logic timeout;
  logic lead_tested;
  logic foe_unlocked_q;
  logic foe_fresh;
  logic flip_enable_q;
  logic [FLIP_W-1:0] flip_limit_q;
  logic lead_swap;
  logic pair_swap;
  logic [PAIR_TIMER_W-1:0] pair_timer_q;
  logic pair_tested;
  logic singular;
  logic escape;
  logic escape_taken;
  logic escaped_q;
  logic eq_unconverged_q;
  logic eq_converged;
  logic acquiring;
  logic acquiring_next;
  logic [ESCAPE_W-1:0] escape_timer_q;
  logic [ESCAPE_W-1:0] escape_limit_q;
  logic [FLIP_W-1:0] escape_unit;
  eq_start_e start_q;
  eq_start_e start_next;
  logic link_up;
  logic leaving_up;
  logic track_lost;

  // Tracker state seen by the arm and report logic
  mark_t x_mark;
  mark_t y_mark;
  logic [FRAME_NUM_W-1:0] x_start_number;
  logic [FRAME_NUM_W-1:0] y_start_number;
  logic signed [TRACK_W-1:0] x_count;
  logic signed [1:0] x_delta;
  logic signed [1:0] unused_y_delta;
  logic x_after_start;
  logic unused_y_after_start;
  logic [FRAME_NUM_W-1:0] x_number;
  logic signed [TRACK_W-1:0] unused_y_count;
  logic [FRAME_NUM_W-1:0] unused_y_number;
  logic [FRAME_NUM_W-1:0] x_number_next;
  logic [FRAME_NUM_W-1:0] unused_y_number_next;
  logic x_agree;
  logic mismatch;
  logic confirm;
  logic anchor;
  logic anchor_q;
  logic take;

  // Candidate prediction from a report that disagreed, never marked
  logic candidate_valid_q;
  logic candidate_ambiguous_q;
  logic candidate_take;
  logic signed [TRACK_W-1:0] candidate_count;
  logic signed [1:0] candidate_delta;
  logic candidate_after_start;
  logic [FRAME_NUM_W-1:0] candidate_number;
  logic candidate_agree;
  logic candidate_equal;
  logic candidate_earlier;
  logic candidate_later;
  mark_t unused_candidate_mark;
  logic [FRAME_NUM_W-1:0] unused_candidate_start;
  logic [FRAME_NUM_W-1:0] unused_candidate_number_next;

  // Both sides are a count plus a pending slip, so the report agrees with a
  // prediction that lies offset symbols after the implied start when
  // implied - prediction - (prediction slip - implied slip - offset) is zero.
  // We test that sum for zero without carries (one carry-save level, then
  // the zero test of two addends), because a subtractor here sits in front
  // of the whole arm and insertion logic. The beat after a start holds its
  // count without the frame length, and a report cannot agree there within
  // the limits.
  typedef struct packed {
    logic signed [TRACK_W-1:0] count;
    logic signed [1:0] delta;
    logic after_start;
    logic [FRAME_NUM_W-1:0] number;
  } prediction_t;

  typedef struct packed {
    logic signed [TRACK_W-1:0] count;
    logic signed [1:0] delta;
    logic [FRAME_NUM_W-1:0] number;
  } implied_t;

  function automatic logic agrees(prediction_t prediction, implied_t implied,
                                  logic signed [1:0] offset);
    logic [TRACK_W-1:0] first;
    logic [TRACK_W-1:0] second;
    logic [TRACK_W-1:0] step;
    logic [TRACK_W-1:0] sum;
    logic [TRACK_W-1:0] carry;
    first = implied.count;
    second = ~prediction.count;
    step = TRACK_W'(1) - TRACK_W'(prediction.delta) + TRACK_W'(implied.delta) + TRACK_W'(offset);
    sum = first ^ second ^ step;
    carry = ((first & second) | (first & step) | (second & step)) << 1;
    return !prediction.after_start && (implied.number == prediction.number)
        && ((sum ^ carry) == ((sum | carry) << 1));
  endfunction

  implied_t implied;
  prediction_t x_prediction;
  prediction_t candidate_prediction;

  assign implied = '{count: report_count_x, delta: report_delta, number: report_number};
  assign x_prediction = '{
          count: x_count,
          delta: x_delta,
          after_start: x_after_start,
          number: x_number
      };
  assign candidate_prediction = '{
          count: candidate_count,
          delta: candidate_delta,
          after_start: candidate_after_start,
          number: candidate_number
      };

  assign link_up = (acq_q == ACQ_UP);

  // An ambiguous report also agrees with a prediction one symbol earlier
  logic x_equal;
  logic x_earlier;

  assign x_equal = agrees(x_prediction, implied, 2'sd0);
  assign x_earlier = agrees(x_prediction, implied, -2'sd1);
  assign x_agree = x_equal || (report_ambiguous && x_earlier);

  // A candidate taken from an ambiguous report may be one symbol late. Two
  // ambiguous sides never agree, so the confirmed start is always exact.
  assign candidate_equal = agrees(candidate_prediction, implied, 2'sd0);
  assign candidate_earlier = agrees(candidate_prediction, implied, -2'sd1);
  assign candidate_later = agrees(candidate_prediction, implied, 2'sd1);
  assign anchor_early = candidate_valid_q && report_ambiguous && !candidate_ambiguous_q
                     && candidate_earlier;
  assign candidate_agree = candidate_valid_q
                        && ((candidate_equal && !(report_ambiguous && candidate_ambiguous_q))
                            || (report_ambiguous && !candidate_ambiguous_q && candidate_earlier)
                            || (candidate_ambiguous_q && !report_ambiguous && candidate_later));
  assign mismatch = report_valid && link_up && !x_agree;
  assign confirm = mismatch && candidate_agree;

  // A search report must be exact and must name a beat after the timing lock
  logic [REACH_W-1:0] report_reach_q;
  logic [REACH_W-1:0] since_timing_q;
  logic report_current;
  logic search_anchor;

  assign report_current = (since_timing_q >= report_reach_q);
  assign search_anchor = report_valid && (acq_q == ACQ_SEARCH) && !report_ambiguous
                      && report_current;
  assign anchor = search_anchor || confirm;
  assign take = anchor && !restart;

  // The trackers and the candidate take the report one clock after the compare
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_q <= 1'b0;
    end else begin
      anchor_q <= take;
    end
  end

  // Loss of signal does not clear foe. It drops its lock once the beats of
  // the outage reach it, and a lock counts only after that drop.
  assign foe_fresh = foe_stat_i.locked && foe_unlocked_q;

  // After an escape eq's flag still shows the stalled taps for a few clocks
  assign eq_converged = eq_stat_i.converged && (!escaped_q || eq_unconverged_q);

  // pal's lead test owns the assignment of a delayed PS-QPSK link
  assign timeout = (acq_q == ACQ_SEARCH) && !report_valid && flip_enable_q
                && (flip_timer_q == flip_limit_q) && !lead_tested;
  assign lead_swap = pal_stat_i.lead_swap && ((acq_q == ACQ_CARRIER) || (acq_q == ACQ_SEARCH));
  // cpe's random-pair cue owns a wrong assignment of a delayed 128-SP-QAM link
  assign pair_swap = cpe_stat_i.pair_random && pair_tested
                  && (pair_timer_q == PAIR_TIMER_W'(PAIR_HOLD))
                  && ((acq_q == ACQ_CARRIER) || (acq_q == ACQ_SEARCH));
  assign singular = eq_stat_i.singular
                 && ((acq_q == ACQ_CARRIER) || (acq_q == ACQ_SEARCH) || (acq_q == ACQ_UP));
  // A lost track sends every state past ACQ_TIMING back there, without a clear
  assign track_lost = tr_stat_i.track_lost && (acq_q != ACQ_RESET) && (acq_q != ACQ_TIMING);

  // An acquisition that stays down too long goes back through ACQ_TIMING, which
  // makes eq restart from an initial set and foe count its lock again
  assign acquiring = (acq_q == ACQ_EQUALIZE) || (acq_q == ACQ_CARRIER) || (acq_q == ACQ_SEARCH);
  assign acquiring_next = (acq_d == ACQ_EQUALIZE) || (acq_d == ACQ_CARRIER)
                       || (acq_d == ACQ_SEARCH);
  always_comb begin
    unique case (start_q)
      START_DIRECT: start_next = START_LINEAR;
      START_LINEAR: start_next = START_CIRCULAR;
      default: start_next = START_DIRECT;
    endcase
  end

  assign escape_unit = (link_i.flip_timeout < FLIP_W'(ESCAPE_FLOOR)) ? FLIP_W'(ESCAPE_FLOOR) :
      link_i.flip_timeout;
  assign escape = acquiring && flip_enable_q && (escape_timer_q == escape_limit_q)
               && !search_anchor;

  always_comb begin
    acq_d = acq_q;
    flip = 1'b0;
    escape_taken = 1'b0;
    acquire_d = 1'b0;
    if (restart) begin
      acq_d = ACQ_RESET;
    end else if (fe_stat_i.los && (acq_q != ACQ_RESET)) begin
      acq_d = ACQ_RESET;
    end else if (track_lost) begin
      acq_d = ACQ_TIMING;
    end else if (escape) begin
      acq_d = ACQ_TIMING;
      escape_taken = 1'b1;
    end else if (singular) begin
      acq_d = ACQ_CARRIER;
    end else if (timeout || lead_swap || pair_swap) begin
      acq_d = ACQ_CARRIER;
      flip  = 1'b1;
    end else begin
      unique case (acq_q)
        ACQ_RESET: begin
          if (beat_valid && !fe_stat_i.los) begin
            acq_d = ACQ_TIMING;
            acquire_d = 1'b1;
          end
        end
        ACQ_TIMING: begin
          if (tr_stat_i.locked && !tr_stat_i.track_lost) begin
            acq_d = ACQ_EQUALIZE;
          end
        end
        ACQ_EQUALIZE: begin
          if (eq_converged || foe_fresh) begin
            acq_d = ACQ_CARRIER;
          end
        end
        ACQ_CARRIER: begin
          if (foe_fresh && cpe_stat_i.locked) begin
            acq_d = ACQ_SEARCH;
          end
        end
        ACQ_SEARCH: begin
          if (search_anchor) begin
            acq_d = ACQ_UP;
          end
        end
        ACQ_UP: begin
        end
        default: begin
          acq_d = ACQ_RESET;
        end
      endcase
    end
  end

  assign leaving_up = link_up && (acq_d != ACQ_UP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_q <= ACQ_RESET;
      flip_timer_q <= '0;
      pair_timer_q <= '0;
      flip_enable_q <= 1'b0;
      flip_limit_q <= '0;
      escape_timer_q <= '0;
      escape_limit_q <= '0;
      start_q <= START_DIRECT;
      pol_swap_q <= 1'b0;
      acquire_q <= 1'b0;
      foe_unlocked_q <= 1'b0;
      escaped_q <= 1'b0;
      eq_unconverged_q <= 1'b0;
      report_reach_q <= '0;
      since_timing_q <= '0;
    end else begin
      report_reach_q <= REACH_W'(link_i.report_delay) + REACH_W'(REACH_FIXED);
      if ((acq_q == ACQ_RESET) || (acq_q == ACQ_TIMING)) begin
        since_timing_q <= '0;
      end else if (since_timing_q != '1) begin
        since_timing_q <= since_timing_q + REACH_W'(1);
      end
      // A lock counts only after it fell past the last clock of ACQ_TIMING
      if ((acq_q == ACQ_RESET) || (acq_q == ACQ_TIMING)) begin
        foe_unlocked_q <= 1'b0;
      end else if (!foe_stat_i.locked) begin
        foe_unlocked_q <= 1'b1;
      end
      if ((acq_q == ACQ_RESET) || (acq_q == ACQ_TIMING)) begin
        eq_unconverged_q <= 1'b0;
      end else if (!eq_stat_i.converged) begin
        eq_unconverged_q <= 1'b1;
      end
      if (escape_taken) begin
        escaped_q <= 1'b1;
      end else if ((acq_d == ACQ_UP) || (acq_d == ACQ_RESET)) begin
        escaped_q <= 1'b0;
      end
      flip_enable_q  <= (link_i.flip_timeout != '0);
      flip_limit_q   <= link_i.flip_timeout - FLIP_W'(1);
      escape_limit_q <= {escape_unit, ESCAPE_SHIFT'(0)} - ESCAPE_W'(1);
      if (acquiring && acquiring_next) begin
        escape_timer_q <= escape_timer_q + ESCAPE_W'(1);
      end else begin
        escape_timer_q <= '0;
      end
      if (acq_d == ACQ_RESET) begin
        start_q <= START_DIRECT;
      end else if (escape_taken) begin
        start_q <= start_next;
      end
      acq_q <= acq_d;
      acquire_q <= acquire_d;
      if (flip) begin
        pol_swap_q <= !pol_swap_q;
      end
      if ((acq_q == ACQ_SEARCH) && (acq_d == ACQ_SEARCH) && !report_valid) begin
        flip_timer_q <= flip_timer_q + FLIP_W'(1);
      end else begin
        flip_timer_q <= '0;
      end
      if (flip || !cpe_stat_i.locked || ((acq_q != ACQ_CARRIER) && (acq_q != ACQ_SEARCH))) begin
        pair_timer_q <= '0;
      end else if (pair_timer_q != PAIR_TIMER_W'(PAIR_HOLD)) begin
        pair_timer_q <= pair_timer_q + PAIR_TIMER_W'(1);
      end
    end
  end

  // A candidate lives only while the link stays up
  assign candidate_take = mismatch && !confirm && !restart && (acq_d == ACQ_UP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q <= 1'b0;
      candidate_ambiguous_q <= 1'b0;
    end else begin
      if (restart || (acq_d != ACQ_UP)) begin
        candidate_valid_q <= 1'b0;
        candidate_ambiguous_q <= 1'b0;
      end else if (report_valid && link_up) begin
        candidate_valid_q <= mismatch && !confirm;
        candidate_ambiguous_q <= mismatch && !confirm && report_ambiguous;
      end
    end
  end

  // Arm, insertion and flight
  arm_e arm_d;
  arm_e arm_q;
  cfg_t pend_d;
  cfg_t pend_q;
  logic [FRAME_NUM_W-1:0] pend_frame_q;
  logic init_q;
  logic format_ok;
  logic [FRAME_NUM_W-1:0] arm_distance;
  logic arm_refuse;
  logic arm_near;
  logic arm_late;
  logic arm_accept;
  logic load_accept;
  logic load_refuse;
  logic cancel_cause;
  logic cancel;
  logic x_commit_frame;
  logic insert;
  logic y_commit_armed;
  logic y_commit_frame;
  logic y_insert;
  logic y_pending_q;
  logic det_token;
  logic token_left;
  logic flight_force;
  logic force_d;

  always_comb begin
    unique case (shadow_i.format)
      FMT_PM_QPSK, FMT_PM_16QAM, FMT_SP_128QAM, FMT_PPM_QPSK: format_ok = 1'b1;
      FMT_PS_QPSK: format_ok = (link_i.pol_delay != '0);
      default: format_ok = 1'b0;
    endcase
  end

  assign cancel_cause = cmd_i.disarm || leaving_up || confirm;
  assign cancel = (arm_q == ARM_PENDING) && cancel_cause;
  // The length choice ignores a cancel by loss of link or re-anchor, which
  // restarts the tracker anyway, to keep those paths off the tracker adder
  assign x_commit_frame = (arm_q == ARM_PENDING) && !cmd_i.disarm
                       && (x_start_number == pend_frame_q);
  assign insert = x_commit_frame && x_mark.valid && !cancel_cause;

  assign arm_distance = cmd_i.arm_frame - x_number;
  assign arm_refuse = cmd_i.arm
                   && (!link_up || leaving_up || !format_ok || (arm_q == ARM_FLIGHT) || insert
                       || anchor || anchor_q);
  assign arm_near = (arm_distance == '0) && !x_after_start
                 && ((x_count + TRACK_W'(x_delta)) < LATE_LIMIT);
  assign arm_late = cmd_i.arm && !arm_refuse && (arm_distance[FRAME_NUM_W-1] || arm_near);
  assign arm_accept = cmd_i.arm && !arm_refuse && !arm_late;

  assign load_accept = cmd_i.load_now && !link_up;
  assign load_refuse = cmd_i.load_now && link_up;

  // The y boundary of the armed frame follows D symbols after the x boundary
  assign y_commit_armed = y_pending_q || x_commit_frame;
  assign y_commit_frame = y_commit_armed && (y_start_number == pend_frame_q);
  assign y_insert = y_mark.valid && (y_start_number == pend_frame_q) && (y_pending_q || insert);

  assign det_token = (arm_q == ARM_FLIGHT) && det_side_i.valid && det_side_i.commit_x.valid;
  assign flight_force = (arm_q == ARM_FLIGHT) && leaving_up;

  tdr_delay #(
      .WIDTH(1),
      .DEPTH(dif_latency(N) - 1)
  ) u_leave_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(det_token),
      .data_o(token_left)
  );

  always_comb begin
    arm_d = arm_q;
    unique case (arm_q)
      ARM_IDLE: begin
        if (arm_accept) begin
          arm_d = ARM_PENDING;
        end
      end
      ARM_PENDING: begin
        if (cancel) begin
          arm_d = ARM_IDLE;
        end else if (insert) begin
          arm_d = ARM_FLIGHT;
        end
      end
      ARM_FLIGHT: begin
        if (flight_force || token_left) begin
          arm_d = ARM_IDLE;
        end
      end
      default: begin
        arm_d = ARM_IDLE;
      end
    endcase
  end

  always_comb begin
    pend_d = pend_q;
    if (init_q || arm_accept || load_accept) begin
      pend_d = shadow_i;
    end
  end

  assign force_d = init_q || load_accept || flight_force;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q <= ARM_IDLE;
      pend_q <= '0;
      pend_frame_q <= '0;
      init_q <= 1'b1;
      y_pending_q <= 1'b0;
    end else begin
      arm_q  <= arm_d;
      pend_q <= pend_d;
      init_q <= 1'b0;
      if (arm_accept) begin
        pend_frame_q <= cmd_i.arm_frame;
      end
      if (restart || leaving_up || y_insert) begin
        y_pending_q <= 1'b0;
      end else if (insert) begin
        y_pending_q <= 1'b1;
      end
    end
  end

  // Format of the generation that the units run outside a flight
  format_e active_format_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_format_q <= FMT_PM_QPSK;
    end else begin
      if (force_d) begin
        active_format_q <= pend_d.format;
      end else if (insert) begin
        active_format_q <= pend_q.format;
      end
    end
  end

  assign lead_tested = (active_format_q == FMT_PS_QPSK) && (link_i.pol_delay != '0);
  assign pair_tested = (active_format_q == FMT_SP_128QAM) && (link_i.pol_delay != '0);

  // Frame lengths in force for each tracker
  logic [FRAME_LEN_W-1:0] y_len_q;
  logic [FRAME_LEN_W-1:0] x_len_d;
  logic [FRAME_LEN_W-1:0] y_len_d;

  always_comb begin
    x_len_d = x_len_q;
    y_len_d = y_len_q;
    if (force_d) begin
      x_len_d = pend_d.frame_len;
      y_len_d = pend_d.frame_len;
    end else begin
      if (insert) begin
        x_len_d = pend_q.frame_len;
      end
      if (y_insert) begin
        y_len_d = pend_q.frame_len;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_len_q <= '0;
      y_len_q <= '0;
    end else begin
      x_len_q <= x_len_d;
      y_len_q <= y_len_d;
    end
  end

  // Frame trackers, with the pending length after the armed frame's start
  logic signed [TRACK_W-1:0] x_length;
  logic signed [TRACK_W-1:0] y_length;

  assign x_length = TRACK_W'(x_commit_frame ? pend_q.frame_len : x_len_q);
  assign y_length = TRACK_W'(y_commit_frame ? pend_q.frame_len : y_len_q);

  tdr_ctl_track #(
      .SYM_PER_CLK(N)
  ) u_track_x (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (restart),
      .beat_valid_i   (beat_valid),
      .slip_i         (slip_i),
      .enable_i       (link_up),
      .take_i         (take),
      .take_early_i   (anchor_early),
      .anchor_load_i  (anchor_load),
      .anchor_count_i (anchor_count_x),
      .anchor_next_i  (anchor_next_x),
      .anchor_number_i(anchor_number),
      .length_i       (x_length),
      .mark_o         (x_mark),
      .start_number_o (x_start_number),
      .count_o        (x_count),
      .delta_o        (x_delta),
      .after_start_o  (x_after_start),
      .number_o       (x_number),
      .number_next_o  (x_number_next)
  );

  tdr_ctl_track #(
      .SYM_PER_CLK(N)
  ) u_track_y (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (restart),
      .beat_valid_i   (beat_valid),
      .slip_i         (slip_i),
      .enable_i       (link_up),
      .take_i         (take),
      .take_early_i   (anchor_early),
      .anchor_load_i  (anchor_load),
      .anchor_count_i (anchor_count_y),
      .anchor_next_i  (anchor_next_y),
      .anchor_number_i(anchor_number),
      .length_i       (y_length),
      .mark_o         (y_mark),
      .start_number_o (y_start_number),
      .count_o        (unused_y_count),
      .delta_o        (unused_y_delta),
      .after_start_o  (unused_y_after_start),
      .number_o       (unused_y_number),
      .number_next_o  (unused_y_number_next)
  );

  tdr_ctl_track #(
      .SYM_PER_CLK(N)
  ) u_track_candidate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (restart),
      .beat_valid_i   (beat_valid),
      .slip_i         (slip_i),
      .enable_i       (1'b0),
      .take_i         (candidate_take),
      .take_early_i   (1'b0),
      .anchor_load_i  (anchor_load),
      .anchor_count_i (anchor_count_x),
      .anchor_next_i  (anchor_next_x),
      .anchor_number_i(report_number),
      .length_i       (TRACK_W'(x_len_q)),
      .mark_o         (unused_candidate_mark),
      .start_number_o (unused_candidate_start),
      .count_o        (candidate_count),
      .delta_o        (candidate_delta),
      .after_start_o  (candidate_after_start),
      .number_o       (candidate_number),
      .number_next_o  (unused_candidate_number_next)
  );

  // Sideband of the beat
  side_t side_d;
  side_t side_q;
  eq_start_e start_side_q;

  always_comb begin
    side_d = SIDE_IDLE;
    side_d.acq = acq_q;
    if (beat_valid) begin
      side_d.valid   = 1'b1;
      side_d.frame_x = x_mark;
      side_d.frame_y = y_mark;
      if (insert) begin
        side_d.commit_x = x_mark;
      end
      if (y_insert) begin
        side_d.commit_y = y_mark;
      end
      if (slip_i.valid) begin
        side_d.slip = '{valid: 1'b1, lane: slip_i.lane};
        side_d.slip_drop = slip_i.drop;
      end
    end
  end

  // fe's clear. Each group of fe's samples takes its own copy of clear_q,
  // loaded from the same command, because one net could not reach every
  // register of fe in the clock of the clear. The attribute keeps synthesis
  // from joining the copies.
  localparam int FE_CLEARS = fe_clear_copies(N);

  (* keep *) logic [FE_CLEARS-1:0] fe_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_clear_q <= '0;
    end else begin
      fe_clear_q <= {FE_CLEARS{restart}};
    end
  end

  // Outputs and status
  logic force_q;
  logic load_q;
  logic [COUNT_W-1:0] commit_index_q;
  lane_t commit_lane_q;
  logic los_q;
  logic track_lost_q;
  logic arm_accepted_q;
  logic arm_refused_q;
  logic arm_late_q;
  logic arm_cancelled_q;
  logic committed_q;
  logic commit_done_q;
  logic load_done_q;
  logic report_q;
  logic mismatch_q;
  logic flip_q;
  logic overrun_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= SIDE_IDLE;
      start_side_q <= START_DIRECT;
      clear_q <= 1'b0;
      force_q <= 1'b0;
      load_q <= 1'b0;
      commit_index_q <= '0;
      commit_lane_q <= '0;
      los_q <= 1'b0;
      track_lost_q <= 1'b0;
      arm_accepted_q <= 1'b0;
      arm_refused_q <= 1'b0;
      arm_late_q <= 1'b0;
      arm_cancelled_q <= 1'b0;
      committed_q <= 1'b0;
      commit_done_q <= 1'b0;
      load_done_q <= 1'b0;
      report_q <= 1'b0;
      mismatch_q <= 1'b0;
      flip_q <= 1'b0;
      overrun_q <= 1'b0;
    end else begin
      side_q <= restart ? SIDE_IDLE : side_d;
      start_side_q <= restart ? START_DIRECT : start_q;
      clear_q <= restart;
      force_q <= force_d;
      load_q <= insert;
      if (insert) begin
        commit_index_q <= next_index_q | COUNT_W'(x_mark.lane);
        commit_lane_q  <= x_mark.lane;
      end
      los_q <= fe_stat_i.los;
      track_lost_q <= tr_stat_i.track_lost;
      arm_accepted_q <= arm_accept;
      arm_refused_q <= arm_refuse || load_refuse;
      arm_late_q <= arm_late;
      arm_cancelled_q <= cancel;
      committed_q <= insert;
      commit_done_q <= (arm_q == ARM_FLIGHT) && token_left && !flight_force;
      load_done_q <= load_accept;
      report_q <= report_valid && ((acq_q == ACQ_SEARCH) || link_up);
      mismatch_q <= mismatch;
      flip_q <= flip;
      overrun_q <= dif_stat_i.overrun;
    end
  end

  assign side_o = side_q;
  assign cfg_pend_o = pend_q;
  assign cfg_force_o = force_q;
  assign cfg_load_o = load_q;
  assign clear_o = clear_q;
  assign fe_clear_o = fe_clear_q;
  assign acquire_o = acquire_q;
  assign pol_swap_o = pol_swap_q;
  assign eq_start_o = start_side_q;
  assign sym_count_o = count_q;

  // Status levels. The acquisition and arm states and the x tracker's number
  // fan out into the arm, report and acquisition logic, and a decode of them
  // at the port missed its budget, so the port reads copies of its own,
  // loaded from the same next values. The attribute keeps synthesis from
  // joining each copy with its equal.
  (* keep *) acq_e status_acq_q;
  (* keep *) logic status_link_up_q;
  (* keep *) logic status_arm_pending_q;
  (* keep *) logic status_in_flight_q;
  (* keep *) logic [FRAME_NUM_W-1:0] status_next_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_acq_q <= ACQ_RESET;
      status_link_up_q <= 1'b0;
      status_arm_pending_q <= 1'b0;
      status_in_flight_q <= 1'b0;
      status_next_frame_q <= '0;
    end else begin
      status_acq_q <= acq_d;
      status_link_up_q <= (acq_d == ACQ_UP);
      status_arm_pending_q <= (arm_d == ARM_PENDING);
      status_in_flight_q <= (arm_d == ARM_FLIGHT);
      status_next_frame_q <= x_number_next;
    end
  end

  always_comb begin
    status_o = '0;
    status_o.acq = status_acq_q;
    status_o.link_up = status_link_up_q;
    status_o.los = los_q;
    status_o.track_lost = track_lost_q;
    status_o.arm_pending = status_arm_pending_q;
    status_o.in_flight = status_in_flight_q;
    status_o.pol_swap = pol_swap_q;
    status_o.pend_frame = pend_frame_q;
    status_o.next_frame = status_next_frame_q;
    status_o.commit_index = commit_index_q;
    status_o.commit_lane = commit_lane_q;
    status_o.arm_accepted = arm_accepted_q;
    status_o.arm_refused = arm_refused_q;
    status_o.arm_late = arm_late_q;
    status_o.arm_cancelled = arm_cancelled_q;
    status_o.committed = committed_q;
    status_o.commit_done = commit_done_q;
    status_o.load_done = load_done_q;
    status_o.report = report_q;
    status_o.report_mismatch = mismatch_q;
    status_o.assign_flip = flip_q;
    status_o.overrun = overrun_q;
  end

  // Status fields that ctl does not act on
  logic unused_stat;
  assign unused_stat = ^{fe_stat_i.power, fe_stat_i.gain_xi, fe_stat_i.gain_xq, fe_stat_i.gain_yi,
                         fe_stat_i.gain_yq, tr_stat_i.slip_drop, tr_stat_i.slip_insert,
                         tr_stat_i.timing_error, tr_stat_i.synth_word, tr_stat_i.phase,
                         eq_stat_i.snapshot_done, pal_stat_i.ppm_fix, pal_stat_i.ppm_phase,
                         foe_stat_i.freq, cpe_stat_i.slip_x, cpe_stat_i.slip_y, dif_stat_i.erased,
                         det_side_i.commit_x.lane, det_side_i.commit_y, det_side_i.frame_x,
                         det_side_i.frame_y, det_side_i.slip, det_side_i.slip_drop, det_side_i.pair_phase,
                         det_side_i.acq, frame_number_i, unused_y_count, unused_y_delta, unused_y_after_start,
                         unused_y_number, unused_y_number_next, unused_candidate_mark,
                         unused_candidate_start, unused_candidate_number_next};

  // Commands arrive one at a time
  `TDR_ASSERT(one_command, $onehot0({cmd_i.arm, cmd_i.disarm, cmd_i.load_now, cmd_i.soft_restart}),
              clk_i, rst_ni)

  // Token rides on a frame start and strobes fe and tr
  logic commit_x_on_frame;
  logic commit_y_on_frame;
  logic marks_in_valid;

  assign commit_x_on_frame = side_o.frame_x.valid && (side_o.frame_x.lane == side_o.commit_x.lane);
  assign commit_y_on_frame = side_o.frame_y.valid && (side_o.frame_y.lane == side_o.commit_y.lane);
  assign marks_in_valid = side_o.valid || !(side_o.frame_x.valid || side_o.frame_y.valid
                                            || side_o.slip.valid);

  `TDR_ASSERT(commit_x_with_frame, side_o.commit_x.valid |-> commit_x_on_frame, clk_i, rst_ni)
  `TDR_ASSERT(commit_y_with_frame, side_o.commit_y.valid |-> commit_y_on_frame, clk_i, rst_ni)
  `TDR_ASSERT(load_with_token, cfg_load_o == side_o.commit_x.valid, clk_i, rst_ni)
  `TDR_ASSERT(marks_in_valid_beats, marks_in_valid, clk_i, rst_ni)

  // An arm exists only on a live link
  `TDR_ASSERT(arm_needs_link, (arm_q != ARM_IDLE) |-> link_up, clk_i, rst_ni)
  // A candidate is only ever held on a live link
  `TDR_ASSERT(candidate_needs_link, candidate_valid_q |-> link_up, clk_i, rst_ni)
  `TDR_ASSERT(ambiguous_needs_candidate, candidate_ambiguous_q |-> candidate_valid_q, clk_i, rst_ni)
  // tr never shows a lock while it has lost the track
  `TDR_ASSERT(track_lost_unlocked, tr_stat_i.track_lost |-> !tr_stat_i.locked, clk_i, rst_ni)
  // Only an exact, current report brings the link up from the search
  `TDR_ASSERT(
      search_ends_on_anchor,
      ((acq_q == ACQ_SEARCH) && (acq_d == ACQ_UP)) |-> (anchor && report_current && !report_ambiguous),
      clk_i, rst_ni)
  // An escape restarts eq through ACQ_TIMING with the other initial set
  `TDR_ASSERT(escape_to_timing, escape_taken |=> (acq_q == ACQ_TIMING), clk_i, rst_ni)
  `TDR_ASSERT(escape_moves_start, escape_taken |=> (start_q == $past(start_next)), clk_i, rst_ni)
  `TDR_ASSERT(
      escape_waits_fresh,
      escaped_q && (acq_q == ACQ_EQUALIZE) && (acq_d == ACQ_CARRIER) |-> foe_fresh || eq_unconverged_q,
      clk_i, rst_ni)
  `TDR_ASSERT(escape_keeps_assignment, escape_taken |-> !flip, clk_i, rst_ni)
  `TDR_ASSERT(escape_only_acquiring, escape_taken |-> acquiring && !link_up, clk_i, rst_ni)
  // Reset, a clear and every ACQ_RESET beat start eq from its first set
  `TDR_ASSERT(reset_start_first,
              (clear_o || (side_o.acq == ACQ_RESET)) |-> (eq_start_o == START_DIRECT), clk_i,
              rst_ni)
  `TDR_ASSERT(start_moves_on_escape, (start_q != $past(start_q)) |-> $past
                                     (escape_taken || (acq_d == ACQ_RESET)), clk_i, rst_ni)
  `TDR_ASSERT(start_code_known, start_q inside {START_DIRECT, START_LINEAR, START_CIRCULAR}, clk_i,
              rst_ni)
  `TDR_ASSERT(count_on_beats, side_o.valid |-> (sym_count_o[$clog2(N)-1:0] == '0), clk_i, rst_ni)

  // The status copies follow the registers they copy
  `TDR_ASSERT(status_acq_copy, {status_acq_q, status_link_up_q} == {acq_q, link_up}, clk_i, rst_ni)
  `TDR_ASSERT(
      status_arm_copy,
      {status_arm_pending_q, status_in_flight_q} == {(arm_q == ARM_PENDING), (arm_q == ARM_FLIGHT)},
      clk_i, rst_ni)
  `TDR_ASSERT(status_number_copy, status_next_frame_q == x_number, clk_i, rst_ni)
  `TDR_ASSERT_NEVER(fe_clear_copy, fe_clear_q != {FE_CLEARS{clear_q}}, clk_i, rst_ni)

  `TDR_ASSERT_KNOWN(side_known, side_o, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(control_known, {cfg_force_o, cfg_load_o, clear_o, fe_clear_o, acquire_o,
                                    pol_swap_o, eq_start_o}, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(status_known, status_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // The token must reach det exactly at the pipeline latency
  logic token_due_at_det;

  tdr_delay #(
      .WIDTH(1),
      .DEPTH(TO_DET)
  ) u_token_check (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(load_q),
      .data_o(token_due_at_det)
  );

  `TDR_ASSERT(token_on_time, det_token |-> token_due_at_det, clk_i, rst_ni)
`endif

endmodule
