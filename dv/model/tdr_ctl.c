/* Model of the control unit (tdr_ctl) */
#include "tdr_model_int.h"

#define CTL_INDEX_MASK ((UINT64_C(1) << 48) - 1)
#define CTL_HALF_INDEX (UINT64_C(1) << 47)
#define CTL_SLIPS 8
#define CTL_REPORT_STAGES 4
#define CTL_TIMER_MASK 0xffffffu
#define CTL_SINCE_MAX ((1u << 17) - 1)

typedef struct {
  int valid;
  uint64_t index;
  int drop;
} ctl_slip_t;

typedef struct {
  int valid;
  int64_t countdown;
  unsigned number;
  uint32_t length;
  /* Only the candidate: taken from a report with a drop on its start */
  int ambiguous;
} ctl_tracker_t;

typedef struct {
  int valid;
  uint64_t start;
  unsigned number;
  /* Slips after the start: the history in the clock after the report, then
     every slip of the next three beats */
  int64_t inserts;
  int64_t drops;
  int ambiguous;
} ctl_report_t;

struct tdr_ctl {
  int n;
  int out_latency;
  int total_latency;

  tdr_ctl_out_t out;
  tdr_acq_t acq;
  uint64_t count;
  ctl_tracker_t x;
  ctl_tracker_t y;
  /* A disagreeing report waits here for a second one to confirm it */
  ctl_tracker_t candidate;
  ctl_slip_t slips[CTL_SLIPS];
  ctl_report_t report[CTL_REPORT_STAGES];
  /* Clocks in ACQ_SEARCH since entry or the last report, less one */
  uint32_t search_timer;
  /* Clocks since the state was last ACQ_RESET or ACQ_TIMING, saturating */
  uint32_t since_timing;
  int anchored;
  /* Format of the last forced or loaded set, which the units run outside ACQ_UP */
  tdr_format_t active_format;
  /* foe was seen unlocked since the last ACQ_RESET, so a lock is fresh */
  int foe_unlocked;
  /* Clocks with cpe locked in ACQ_CARRIER or ACQ_SEARCH since the last flip, up to H */
  uint32_t pair_timer;
  /* Clocks in ACQ_EQUALIZE, ACQ_CARRIER and ACQ_SEARCH before this one, and
     the initial set that eq takes at the next escape */
  uint64_t acquire_timer;
  int eq_start;
  /* An escape has acted in this acquisition, and eq was seen not converged
     since the state last left ACQ_TIMING, so its flag is fresh */
  int escaped_before;
  int eq_unconverged;

  /* Generations */
  tdr_gen_cfg_t pending;
  tdr_gen_cfg_t active;
  int arm_pending;
  unsigned arm_frame;
  int in_flight;
  int flight_ending;
  int y_pending;
  unsigned y_frame;
  /* The shadow set is taken at the edge that ends cycle 0 */
  int reset_load;
};

static void ctl_clear_stream(tdr_ctl_t *ctl)
{
  uint32_t length_x = ctl->x.length;
  uint32_t length_y = ctl->y.length;
  ctl->count = 0;
  memset(&ctl->x, 0, sizeof(ctl->x));
  memset(&ctl->y, 0, sizeof(ctl->y));
  memset(&ctl->candidate, 0, sizeof(ctl->candidate));
  ctl->x.length = length_x;
  ctl->y.length = length_y;
  memset(ctl->slips, 0, sizeof(ctl->slips));
  memset(ctl->report, 0, sizeof(ctl->report));
  tdr_side_clear(&ctl->out.side);
}

void tdr_ctl_reset(tdr_ctl_t *ctl, const tdr_gen_cfg_t *shadow)
{
  memset(&ctl->out, 0, sizeof(ctl->out));
  ctl->acq = TDR_ACQ_RESET;
  ctl->x.length = shadow->frame_len;
  ctl->y.length = shadow->frame_len;
  ctl_clear_stream(ctl);
  ctl->search_timer = 0;
  ctl->since_timing = 0;
  ctl->anchored = 0;
  ctl->active_format = TDR_FMT_PM_QPSK;
  ctl->foe_unlocked = 0;
  ctl->pair_timer = 0;
  ctl->acquire_timer = 0;
  ctl->eq_start = TDR_START_DIRECT;
  ctl->escaped_before = 0;
  ctl->eq_unconverged = 0;
  memset(&ctl->pending, 0, sizeof(ctl->pending));
  memset(&ctl->active, 0, sizeof(ctl->active));
  ctl->arm_pending = 0;
  ctl->arm_frame = 0;
  ctl->in_flight = 0;
  ctl->flight_ending = -1;
  ctl->y_pending = 0;
  ctl->reset_load = 1;
}

tdr_ctl_t *tdr_ctl_new(int sym_per_clk, const tdr_gen_cfg_t *shadow)
{
  tdr_ctl_t *ctl = calloc(1, sizeof(*ctl));
  int n = sym_per_clk;
  ctl->n = n;
  ctl->out_latency = tdr_eq_latency(n) + tdr_pal_latency(n) + tdr_foe_latency(n) +
                     tdr_cpe_latency(n) + tdr_det_latency(n) + tdr_dif_latency(n);
  ctl->total_latency = tdr_total_latency(n);
  tdr_ctl_reset(ctl, shadow);
  return ctl;
}

void tdr_ctl_free(tdr_ctl_t *ctl) { free(ctl); }

const tdr_ctl_out_t *tdr_ctl_output(const tdr_ctl_t *ctl) { return &ctl->out; }

void tdr_ctl_state(const tdr_ctl_t *ctl, tdr_model_ctl_state_t *state)
{
  state->x_number = ctl->x.number;
  state->x_countdown = ctl->x.countdown;
  state->arm_pending = ctl->arm_pending;
  state->in_flight = ctl->in_flight;
}

/* Steps 1 to 5 for one valid beat; returns the lane of a mark or -1 */
static int ctl_track(ctl_tracker_t *tracker, const tdr_slip_t *slip, int n, int marks)
{
  int lane = -1;
  if (!tracker->valid) {
    return -1;
  }
  int64_t mark = tracker->countdown;
  if (slip->valid) {
    int64_t distance = tracker->countdown - slip->lane;
    if (!slip->drop && distance >= 0) {
      mark++;
    } else if (slip->drop && distance > 0) {
      mark--;
    }
  }
  if (mark >= 0 && mark < n) {
    if (marks) {
      lane = (int)mark;
    }
    tracker->number = (tracker->number + 1) & 0xffff;
    tracker->countdown += tracker->length;
  } else if (tracker->countdown < 0) {
    tracker->number = (tracker->number + 1) & 0xffff;
    tracker->countdown += tracker->length;
  }
  if (slip->valid) {
    tracker->countdown += slip->drop ? -1 : 1;
  }
  tracker->countdown -= n;
  return lane;
}

/* A report agrees with a prediction of the same start and number, or one symbol earlier if ambiguous */
static int ctl_agrees(const ctl_tracker_t *tracker, int64_t countdown, unsigned number, int ambiguous)
{
  if (!tracker->valid || tracker->number != number) {
    return 0;
  }
  return tracker->countdown == countdown || (ambiguous && tracker->countdown == countdown - 1);
}

/*
 * A report agrees with the candidate by the ambiguity of both. The start that
 * a confirmation anchors is returned in confirmed.
 */
static int ctl_candidate_agrees(const ctl_tracker_t *candidate, int64_t countdown, unsigned number,
                                int ambiguous, int64_t *confirmed)
{
  if (!candidate->valid || candidate->number != number) {
    return 0;
  }
  int64_t offset = candidate->countdown - countdown;
  *confirmed = countdown;
  if (ambiguous && candidate->ambiguous) {
    return 0;
  }
  if (ambiguous) {
    if (offset == -1) {
      *confirmed = countdown - 1;
    }
    return offset == 0 || offset == -1;
  }
  if (candidate->ambiguous) {
    return offset == 0 || offset == 1;
  }
  return offset == 0;
}

static int ctl_after(uint64_t index, uint64_t start)
{
  uint64_t distance = (index - start) & CTL_INDEX_MASK;
  return distance >= 1 && distance < CTL_HALF_INDEX;
}

void tdr_ctl_step(tdr_ctl_t *ctl, const tdr_ctl_in_t *in)
{
  int n = ctl->n;
  tdr_ctl_out_t next;
  memset(&next, 0, sizeof(next));
  next.cfg_pend = ctl->out.cfg_pend;
  next.pol_swap = ctl->out.pol_swap;

  int valid = in->tr_valid && !ctl->out.clear;
  uint64_t index = ctl->count;
  tdr_slip_t slip = in->slip;
  if (!valid) {
    memset(&slip, 0, sizeof(slip));
  }
  tdr_acq_t state = ctl->acq;

  /* Commands: only the first of restart, load-now, disarm and arm acts */
  int restart = in->cmd.soft_restart;
  int load_now = !restart && in->cmd.load_now;
  int disarm = !restart && !load_now && in->cmd.disarm;
  int arm = !restart && !load_now && !disarm && in->cmd.arm;

  /* Flight of the token ends when it leaves dif */
  if (in->det_side.commit_x.valid && ctl->in_flight) {
    ctl->flight_ending = tdr_dif_latency(n);
  }
  if (ctl->flight_ending == 0) {
    ctl->in_flight = 0;
  }
  if (ctl->flight_ending >= 0) {
    ctl->flight_ending--;
  }
  /* commit_done shows in the clock in which the flight ends */
  next.commit_done = ctl->flight_ending == 0;

  /* Report compare stage: the report of clock t-4 against the prediction */
  int reanchor = 0;
  int report_seen = 0;
  int take_candidate = 0;
  int drop_candidate = 0;
  int search_anchor = 0;
  int ambiguous = 0;
  /* The report of the last clock looks into the history, which holds the
     slips of the beats up to that clock. A drop on its start leaves the
     frame's first symbol open. */
  ctl_report_t *fresh = &ctl->report[0];
  if (fresh->valid) {
    for (int i = 0; i < CTL_SLIPS; i++) {
      if (!ctl->slips[i].valid) {
        continue;
      }
      if (ctl_after(ctl->slips[i].index, fresh->start)) {
        if (ctl->slips[i].drop) {
          fresh->drops++;
        } else {
          fresh->inserts++;
        }
      }
      if (ctl->slips[i].drop && ctl->slips[i].index == fresh->start) {
        fresh->ambiguous = 1;
      }
    }
  }

  ctl_report_t *due = &ctl->report[CTL_REPORT_STAGES - 1];
  int64_t report_countdown = 0;
  unsigned report_number = 0;
  if (due->valid && (state == TDR_ACQ_SEARCH || state == TDR_ACQ_UP)) {
    report_seen = 1;
    uint64_t implied =
        (due->start + ctl->x.length + (uint64_t)due->inserts - (uint64_t)due->drops) & CTL_INDEX_MASK;
    report_countdown = (int64_t)((implied - index) & CTL_INDEX_MASK);
    if (report_countdown >= (int64_t)CTL_HALF_INDEX) {
      report_countdown -= (int64_t)(CTL_INDEX_MASK + 1);
    }
    report_number = (due->number + 1) & 0xffff;

    ambiguous = due->ambiguous;
    /* A report may name a beat processed before tr locked, if timing was lost lately */
    uint32_t window = in->link.report_delay + (uint32_t)ctl->out_latency + 1 + CTL_REPORT_STAGES;
    int stale = ctl->since_timing < window;
    int64_t confirmed = report_countdown;
    int agrees_x = ctl_agrees(&ctl->x, report_countdown, report_number, ambiguous);
    int agrees_candidate =
        ctl_candidate_agrees(&ctl->candidate, report_countdown, report_number, ambiguous, &confirmed);
    next.report = 1;
    if (state == TDR_ACQ_UP) {
      next.report_mismatch = !agrees_x;
      if (agrees_x) {
        drop_candidate = 1;
      } else if (agrees_candidate) {
        reanchor = 1;
        drop_candidate = 1;
        report_countdown = confirmed;
      } else {
        take_candidate = 1;
      }
    } else {
      search_anchor = !ambiguous && !stale;
    }
  }

  /* Acquisition sequencer: the first override that applies acts */
  uint32_t pair_limit = (uint32_t)ctl->total_latency + 512;
  tdr_acq_t acq = state;
  int flip = 0;
  int track_state = state == TDR_ACQ_EQUALIZE || state == TDR_ACQ_CARRIER ||
                    state == TDR_ACQ_SEARCH || state == TDR_ACQ_UP;
  int acquiring = state == TDR_ACQ_EQUALIZE || state == TDR_ACQ_CARRIER || state == TDR_ACQ_SEARCH;
  /* An acquisition still down after 16 search timeouts restarts eq */
  uint64_t escape_unit = in->link.flip_timeout < 1024u ? 1024u : in->link.flip_timeout;
  uint64_t escape_limit = escape_unit * 16u;
  int escaped = 0;
  int escape = acquiring && in->link.flip_timeout != 0 && ctl->acquire_timer + 1 == escape_limit &&
               !search_anchor;
  if (restart) {
    acq = TDR_ACQ_RESET;
  } else if (in->fe_los && state != TDR_ACQ_RESET) {
    acq = TDR_ACQ_RESET;
  } else if (in->tr_track_lost && track_state) {
    acq = TDR_ACQ_TIMING;
  } else if (escape) {
    acq = TDR_ACQ_TIMING;
    escaped = 1;
  } else if (in->eq_singular &&
             (state == TDR_ACQ_CARRIER || state == TDR_ACQ_SEARCH || state == TDR_ACQ_UP)) {
    acq = TDR_ACQ_CARRIER;
  } else if (state == TDR_ACQ_SEARCH && !report_seen && in->link.flip_timeout != 0 &&
             (ctl->search_timer & CTL_TIMER_MASK) == ((in->link.flip_timeout - 1) & CTL_TIMER_MASK) &&
             !(ctl->active_format == TDR_FMT_PS_QPSK && in->link.pol_delay != 0)) {
    acq = TDR_ACQ_CARRIER;
    flip = 1;
  } else if (in->pal_lead_swap && (state == TDR_ACQ_CARRIER || state == TDR_ACQ_SEARCH)) {
    acq = TDR_ACQ_CARRIER;
    flip = 1;
  } else if (in->cpe_pair_random && ctl->active_format == TDR_FMT_SP_128QAM && in->link.pol_delay != 0 &&
             ctl->pair_timer == pair_limit && (state == TDR_ACQ_CARRIER || state == TDR_ACQ_SEARCH)) {
    acq = TDR_ACQ_CARRIER;
    flip = 1;
  } else {
    switch (state) {
      case TDR_ACQ_RESET:
        /* A valid beat, so the clock that carries clear_o never leaves */
        if (valid && !in->fe_los) {
          acq = TDR_ACQ_TIMING;
          next.acquire = 1;
        }
        break;
      case TDR_ACQ_TIMING:
        acq = (in->tr_locked && !in->tr_track_lost) ? TDR_ACQ_EQUALIZE : acq;
        break;
      case TDR_ACQ_EQUALIZE: {
        /* After an escape the flag may still show the taps that stalled */
        int converged = in->eq_converged && (!ctl->escaped_before || ctl->eq_unconverged);
        acq = (converged || (in->foe_locked && ctl->foe_unlocked)) ? TDR_ACQ_CARRIER : acq;
        break;
      }
      case TDR_ACQ_CARRIER:
        acq = (in->foe_locked && ctl->foe_unlocked && in->cpe_locked) ? TDR_ACQ_SEARCH : acq;
        break;
      case TDR_ACQ_SEARCH:
        acq = search_anchor ? TDR_ACQ_UP : acq;
        break;
      default:
        break;
    }
  }
  if (flip || !in->cpe_locked || (state != TDR_ACQ_CARRIER && state != TDR_ACQ_SEARCH)) {
    ctl->pair_timer = 0;
  } else if (ctl->pair_timer < pair_limit) {
    ctl->pair_timer++;
  }
  if (flip) {
    next.pol_swap ^= 1;
    next.assign_flip = 1;
  }
  ctl->search_timer =
      (state == TDR_ACQ_SEARCH && acq == TDR_ACQ_SEARCH && !report_seen) ? ctl->search_timer + 1 : 0;
  int acquiring_next = acq == TDR_ACQ_EQUALIZE || acq == TDR_ACQ_CARRIER || acq == TDR_ACQ_SEARCH;
  ctl->acquire_timer = acquiring && acquiring_next ? ctl->acquire_timer + 1 : 0;

  /* The start code goes beside the sideband of this beat, then moves on at an escape */
  next.eq_start = restart ? TDR_START_DIRECT : ctl->eq_start;
  if (escaped) {
    ctl->escaped_before = 1;
  } else if (acq == TDR_ACQ_UP || acq == TDR_ACQ_RESET) {
    ctl->escaped_before = 0;
  }
  if (acq == TDR_ACQ_RESET) {
    ctl->eq_start = TDR_START_DIRECT;
  } else if (escaped) {
    ctl->eq_start = ctl->eq_start == TDR_START_LINEAR     ? TDR_START_CIRCULAR
                    : ctl->eq_start == TDR_START_CIRCULAR ? TDR_START_DIRECT
                                                          : TDR_START_LINEAR;
  }
  int link_up = state == TDR_ACQ_UP && acq == TDR_ACQ_UP;
  int leaves_up = state == TDR_ACQ_UP && acq != TDR_ACQ_UP;
  int los_exit = in->fe_los && state != TDR_ACQ_RESET;

  /*
   * A report that anchors the trackers leaves this beat to the old
   * prediction. The implied starts are moved on by this beat and its slip and
   * taken at the start of the next clock, and arms are refused in both clocks.
   */
  int anchor = search_anchor || reanchor;
  ctl_tracker_t anchor_x = ctl->x;
  ctl_tracker_t anchor_y = ctl->y;
  if (anchor) {
    anchor_x.valid = 1;
    anchor_x.countdown = report_countdown;
    anchor_x.number = report_number;
    anchor_y = anchor_x;
    anchor_y.length = ctl->y.length;
    anchor_y.countdown = report_countdown + in->link.pol_delay;
  }
  int arm_blocked = anchor || ctl->anchored;
  ctl->anchored = anchor;

  /* A new candidate is anchored as x would be, and the held one is stepped */
  ctl_tracker_t candidate = ctl->candidate;
  if (take_candidate) {
    candidate = ctl->x;
    candidate.valid = 1;
    candidate.countdown = report_countdown;
    candidate.number = report_number;
    candidate.ambiguous = ambiguous;
  }
  candidate.length = ctl->x.length;

  /* The armed frame starts in this beat, so the token is inserted now */
  int inserting = 0;
  if (valid && state == TDR_ACQ_UP && ctl->arm_pending && ctl->x.valid &&
      ctl->x.number == ctl->arm_frame) {
    ctl_tracker_t probe = ctl->x;
    inserting = ctl_track(&probe, &slip, n, 1) >= 0;
  }

  /* Arm decision on the prediction held at the start of the clock */
  int cancel_now = 0;
  if (arm) {
    int format_ok = in->shadow.format <= TDR_FMT_PPM_QPSK &&
                    !(in->shadow.format == TDR_FMT_PS_QPSK && in->link.pol_delay == 0);
    unsigned ahead = (in->cmd.arm_frame - ctl->x.number) & 0xffff;
    if (!link_up || !format_ok || ctl->in_flight || inserting || arm_blocked) {
      next.arm_refused = 1;
    } else if (ahead >= 0x8000 ||
               (ahead == 0 && ctl->x.countdown < (int64_t)n * ctl->total_latency)) {
      next.arm_late = 1;
    } else {
      ctl->pending = in->shadow;
      ctl->arm_frame = in->cmd.arm_frame & 0xffff;
      ctl->arm_pending = 1;
      next.cfg_pend = in->shadow;
      next.arm_accepted = 1;
    }
  }
  if (ctl->arm_pending && !next.arm_accepted &&
      (disarm || restart || leaves_up || los_exit || reanchor)) {
    cancel_now = 1;
    ctl->arm_pending = 0;
    next.arm_cancelled = 1;
  }

  /* Sideband of this beat */
  tdr_side_t side;
  tdr_side_clear(&side);
  side.valid = valid;
  side.acq = state;
  if (valid) {
    side.slip.valid = slip.valid;
    side.slip.lane = slip.lane;
    side.slip_drop = slip.drop;

    /*
     * The frame that follows a start takes its generation's length, so the
     * token beat switches the length before the tracker adds it.
     */
    ctl_track(&candidate, &slip, n, 0);

    int marks = state == TDR_ACQ_UP;
    int token = marks && ctl->arm_pending && !cancel_now && !next.arm_accepted && ctl->x.valid &&
                ctl->x.number == ctl->arm_frame;
    uint32_t length_x = ctl->x.length;
    if (token) {
      ctl->x.length = ctl->pending.frame_len;
    }
    int lane_x = ctl_track(&ctl->x, &slip, n, marks);
    if (lane_x >= 0 && token) {
      side.commit_x.valid = 1;
      side.commit_x.lane = lane_x;
      ctl->arm_pending = 0;
      ctl->in_flight = 1;
      ctl->y_pending = 1;
      ctl->y_frame = ctl->arm_frame;
      next.cfg_load = 1;
      next.committed = 1;
    } else if (token) {
      ctl->x.length = length_x;
    }
    if (lane_x >= 0) {
      side.frame_x.valid = 1;
      side.frame_x.lane = lane_x;
    }

    int token_y = marks && ctl->y_pending && ctl->y.valid && ctl->y.number == ctl->y_frame;
    uint32_t length_y = ctl->y.length;
    if (token_y) {
      ctl->y.length = ctl->pending.frame_len;
    }
    int lane_y = ctl_track(&ctl->y, &slip, n, marks);
    if (lane_y >= 0) {
      side.frame_y.valid = 1;
      side.frame_y.lane = lane_y;
      if (token_y) {
        side.commit_y = side.frame_y;
        ctl->y_pending = 0;
      }
    } else if (token_y) {
      ctl->y.length = length_y;
    }

    if (anchor) {
      ctl_track(&anchor_x, &slip, n, 0);
      ctl_track(&anchor_y, &slip, n, 0);
    }

    /* Slip history */
    if (slip.valid) {
      memmove(&ctl->slips[1], &ctl->slips[0], sizeof(ctl_slip_t) * (CTL_SLIPS - 1));
      ctl->slips[0].valid = 1;
      ctl->slips[0].index = (index + (uint64_t)slip.lane) & CTL_INDEX_MASK;
      ctl->slips[0].drop = slip.drop;
    }
    ctl->count = (ctl->count + (uint64_t)n) & CTL_INDEX_MASK;
  }

  if (anchor) {
    anchor_x.length = ctl->x.length;
    anchor_y.length = ctl->y.length;
    ctl->x = anchor_x;
    ctl->y = anchor_y;
  }
  ctl->candidate = candidate;
  if (drop_candidate || restart || acq != TDR_ACQ_UP) {
    ctl->candidate.valid = 0;
  }

  /* The trackers hold no prediction outside link-up and search */
  if (acq != TDR_ACQ_UP && acq != TDR_ACQ_SEARCH) {
    ctl->x.valid = 0;
    ctl->y.valid = 0;
  }

  /* The slip of this beat counts for the reports of the three clocks before */
  if (slip.valid) {
    for (int k = 0; k < CTL_REPORT_STAGES - 1; k++) {
      if (ctl->report[k].valid) {
        ctl->report[k].drops += slip.drop ? 1 : 0;
        ctl->report[k].inserts += slip.drop ? 0 : 1;
      }
    }
  }

  /* Report stages: a report of this clock is compared four clocks on */
  memmove(&ctl->report[1], &ctl->report[0], sizeof(ctl_report_t) * (CTL_REPORT_STAGES - 1));
  memset(&ctl->report[0], 0, sizeof(ctl_report_t));
  if (in->frame_valid) {
    int64_t back = (int64_t)n * (in->link.report_delay + ctl->out_latency + 1);
    ctl->report[0].valid = 1;
    ctl->report[0].start = (index - (uint64_t)back + (uint64_t)in->frame_lane) & CTL_INDEX_MASK;
    ctl->report[0].number = in->frame_number & 0xffff;
  }

  /* Forces */
  if (ctl->reset_load) {
    next.cfg_pend = in->shadow;
    ctl->pending = in->shadow;
    ctl->active = in->shadow;
    ctl->x.length = in->shadow.frame_len;
    ctl->y.length = in->shadow.frame_len;
    next.cfg_force = 1;
    ctl->reset_load = 0;
  }
  if (load_now) {
    if (state == TDR_ACQ_UP || ctl->in_flight) {
      next.arm_refused = 1;
    } else {
      next.cfg_pend = in->shadow;
      ctl->pending = in->shadow;
      ctl->x.length = in->shadow.frame_len;
      ctl->y.length = in->shadow.frame_len;
      next.cfg_force = 1;
      next.load_done = 1;
    }
  }
  if (leaves_up) {
    ctl->y_pending = 0;
  }
  /* A flight ended by the force gives no commit_done, even with the token already in dif */
  if (leaves_up && ctl->in_flight) {
    ctl->in_flight = 0;
    ctl->flight_ending = -1;
    next.commit_done = 0;
    ctl->y_pending = 0;
    next.cfg_pend = ctl->pending;
    next.cfg_force = 1;
    ctl->x.length = ctl->pending.frame_len;
    ctl->y.length = ctl->pending.frame_len;
  }

  if (next.cfg_force || next.cfg_load) {
    ctl->active_format = next.cfg_pend.format;
  }
  if (state == TDR_ACQ_RESET || state == TDR_ACQ_TIMING) {
    ctl->foe_unlocked = 0;
    ctl->eq_unconverged = 0;
  } else {
    ctl->foe_unlocked |= !in->foe_locked;
    ctl->eq_unconverged |= !in->eq_converged;
  }

  next.los = in->fe_los;
  next.overrun = in->dif_overrun;
  next.side = side;
  next.sym_count = index;
  next.track_lost = in->tr_track_lost;
  ctl->since_timing = (state == TDR_ACQ_RESET || state == TDR_ACQ_TIMING)
                          ? 0
                          : (ctl->since_timing < CTL_SINCE_MAX ? ctl->since_timing + 1 : CTL_SINCE_MAX);
  if (restart) {
    ctl_clear_stream(ctl);
    tdr_side_clear(&next.side);
    next.sym_count = 0;
    next.clear = 1;
  }
  ctl->acq = acq;
  next.acq = acq;
  next.link_up = acq == TDR_ACQ_UP;
  next.in_flight = ctl->in_flight;
  next.arm_pending = ctl->arm_pending;
  ctl->out = next;
}
