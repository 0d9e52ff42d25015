/* DPI-C side of the tdr_pal unit testbench: slip stimulus, model and checker */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tdr_model_int.h"

#define RESET_CYCLES 4
#define REPORT_LIMIT 10
#define SIDE_FIELDS 12
#define STAT_FIELDS 3
#define GROUPS 60
/* Symbols between slip groups, so that no pair reaches two groups */
#define GROUP_SPACING 160
#define STIM_RING 4096
#define OFFSET_REACH 4

typedef struct {
  const char *name;
  tdr_format_t format;
  unsigned pol_delay;
  int pol_swap;
  /* Symbols from the first slip of a group to the second */
  int gap;
  /*
   * Drop (1) or insert (0) of each slip. A first of -1 alternates from group
   * to group, a second of -1 every two groups and -2 takes the other kind.
   */
  int first_drop;
  int second_drop;
  /* An offset of this size must appear in the model's output */
  int reach;
  /* PPM pair phase hold, 0 for none. With a hold the data are slot pairs
     whose phase moves now and then without a mark, so pal must correct it. */
  unsigned ppm_hold;
} pal_test_t;

static const pal_test_t pal_tests[] = {
    {"drops", TDR_FMT_PS_QPSK, 32, 0, 8, 1, 1, 2},
    {"inserts", TDR_FMT_SP_128QAM, 32, 0, 8, 0, 0, 2},
    {"drop_insert", TDR_FMT_PS_QPSK, 32, 1, 8, -1, -2, 1},
    {"far", TDR_FMT_SP_128QAM, 32, 0, 40, -1, -1, 1},
    {"short", TDR_FMT_PS_QPSK, 8, 1, 8, -1, -1, 1},
    {"pair_phase", TDR_FMT_PPM_QPSK, 8, 0, 8, -1, -1, 1, 16},
};

/* Beats between moves of the stimulus pair phase, and the chance of a slot
   with the wrong power */
#define PAIR_MOVE_MIN 100
#define PAIR_MOVE_SPAN 100
#define PAIR_NOISE 6

static struct {
  int n;
  int latency;
  pal_test_t test;
  tdr_pal_t *model;
  tdr_rng_t rng;
  int64_t cycle;
  int64_t clock;
  long beats;
  int reset_left;
  /* Slip mark of every beat after reset: lane or -1, and its direction */
  int *slip_lane;
  int *slip_drop;
  /* Lagging stream by position, to find the offset the model read at */
  tdr_cplx_t lag[STIM_RING];
  int64_t stored;
  tdr_pal_out_t expected;
  int have_expected;
  long checked;
  long mismatched;
  long compares;
  long valid_beats;
  long slips[2];
  long offsets[2 * OFFSET_REACH + 1];
  long unmatched;
  int reported;
  /* Slot pairs of the PPM stimulus: phase, next move, and the power of the
     second slot of the open pair in x and y */
  int pair_phase;
  int64_t pair_move;
  int second_powered[2];
  long fixes;
} tb;

int unit_pal_init(int sym_per_clk, int seed, const char *test, int latency)
{
  memset(&tb, 0, sizeof(tb));
  const pal_test_t *found = NULL;
  for (size_t i = 0; i < sizeof(pal_tests) / sizeof(pal_tests[0]); i++) {
    if (strcmp(test, pal_tests[i].name) == 0) {
      found = &pal_tests[i];
    }
  }
  if (found == NULL) {
    return 1;
  }
  if (latency != tdr_pal_latency(sym_per_clk)) {
    printf("unit pal: package latency %d, the model's is %d\n", latency, tdr_pal_latency(sym_per_clk));
    return 1;
  }
  tb.test = *found;
  tb.n = sym_per_clk;
  tb.latency = latency;
  tb.model = tdr_pal_new(sym_per_clk);
  tdr_rng_seed(&tb.rng, (uint64_t)seed * 6151u + 11u);
  tb.reset_left = RESET_CYCLES;

  /* Slip schedule, two marks per group with the second in a later beat */
  int n = tb.n;
  int gap = tb.test.gap;
  int spacing = (GROUP_SPACING + gap + n - 1) / n;
  tb.beats = 8 + (long)GROUPS * (spacing + gap / n + 5) + spacing;
  tb.slip_lane = malloc(sizeof(int) * (size_t)tb.beats);
  tb.slip_drop = malloc(sizeof(int) * (size_t)tb.beats);
  for (long b = 0; b < tb.beats; b++) {
    tb.slip_lane[b] = -1;
    tb.slip_drop[b] = 0;
  }
  long beat = 8;
  for (int group = 0; group < GROUPS; group++) {
    int lane = gap < n ? n - gap + (int)(tdr_rng_next(&tb.rng) % (uint32_t)gap)
                       : (int)(tdr_rng_next(&tb.rng) % (uint32_t)n);
    int64_t first = (int64_t)n * beat + lane;
    int64_t second = first + gap;
    int first_drop = tb.test.first_drop >= 0 ? tb.test.first_drop : group & 1;
    int second_drop = tb.test.second_drop >= 0 ? tb.test.second_drop : (group >> 1) & 1;
    if (tb.test.second_drop == -2) {
      second_drop = !first_drop;
    }
    tb.slip_lane[first / n] = (int)(first % n);
    tb.slip_drop[first / n] = first_drop;
    tb.slip_lane[second / n] = (int)(second % n);
    tb.slip_drop[second / n] = second_drop;
    beat = second / n + spacing + (long)(tdr_rng_next(&tb.rng) % 4u);
  }
  printf("unit pal: test %s, N = %d, seed %d, D = %u, format %d, swap %d, slips %d symbols apart, "
         "%ld beats\n",
         test, n, seed, tb.test.pol_delay, (int)tb.test.format, tb.test.pol_swap, gap, tb.beats);
  return 0;
}

static int pal_chance(int one_in) { return (int)(tdr_rng_next(&tb.rng) % (uint32_t)one_in) == 0; }

static int pal_random_lane(void) { return (int)(tdr_rng_next(&tb.rng) % (uint32_t)tb.n); }

static int16_t pal_random_component(void) { return (int16_t)((int)(tdr_rng_next(&tb.rng) % 4096u) - 2048); }

/* PPM slot at position: powered well above the threshold of 256, or near 0 */
static tdr_cplx_t pal_ppm_slot(int64_t position, int stream)
{
  if (position >= tb.pair_move) {
    tb.pair_phase ^= 1;
    tb.pair_move = position + (int64_t)tb.n * (PAIR_MOVE_MIN + (int64_t)(tdr_rng_next(&tb.rng) % PAIR_MOVE_SPAN));
  }
  int powered;
  if (((position + tb.pair_phase) & 1) == 0) {
    powered = pal_chance(2);
    tb.second_powered[stream] = !powered;
  } else {
    powered = tb.second_powered[stream];
  }
  if (pal_chance(PAIR_NOISE)) {
    powered = !powered;
  }
  int size = powered ? 300 + (int)(tdr_rng_next(&tb.rng) % 1200u) : (int)(tdr_rng_next(&tb.rng) % 100u);
  int other = powered ? 300 + (int)(tdr_rng_next(&tb.rng) % 1200u) : (int)(tdr_rng_next(&tb.rng) % 100u);
  tdr_cplx_t slot = {(tdr_num_t)(pal_chance(2) ? size : -size), (tdr_num_t)(pal_chance(2) ? other : -other)};
  return slot;
}

static void pal_pack_side(const tdr_side_t *side, int *fields)
{
  fields[0] = side->valid;
  fields[1] = side->commit_x.valid;
  fields[2] = side->commit_x.lane;
  fields[3] = side->commit_y.valid;
  fields[4] = side->commit_y.lane;
  fields[5] = side->frame_x.valid;
  fields[6] = side->frame_x.lane;
  fields[7] = side->frame_y.valid;
  fields[8] = side->frame_y.lane;
  fields[9] = side->slip.valid;
  fields[10] = side->slip.lane;
  fields[11] = side->slip_drop | (side->pair_phase << 1) | ((int)side->acq << 2);
}

int unit_pal_drive(int *rst_n, int *clear, int *x_re, int *x_im, int *y_re, int *y_im, int *erase,
                   int *side, int *format, int *ppm_hold, int *force_load, int *pol_delay,
                   int *pol_swap)
{
  static tdr_pal_in_t in;
  memset(&in, 0, sizeof(in));
  tdr_gen_cfg_default(&in.pend.cfg);

  /* Run on until the last beat has left */
  if (tb.cycle >= RESET_CYCLES + tb.beats + tb.latency + 2) {
    return 0;
  }

  int in_reset = tb.reset_left > 0;
  if (in_reset) {
    tb.reset_left--;
  }

  if (!in_reset) {
    int64_t age = tb.clock;
    int n = tb.n;
    in.pend.force = age == 0;
    in.data.side.acq = TDR_ACQ_UP;
    in.data.side.valid = age >= 2 && age < tb.beats;
    for (int k = 0; k < n; k++) {
      if (tb.test.ppm_hold != 0) {
        in.data.x[k] = pal_ppm_slot((int64_t)n * age + k, 0);
        in.data.y[k] = pal_ppm_slot((int64_t)n * age + k, 1);
      } else {
        in.data.x[k].re = pal_random_component();
        in.data.x[k].im = pal_random_component();
        in.data.y[k].re = pal_random_component();
        in.data.y[k].im = pal_random_component();
      }
      if (pal_chance(60)) {
        in.data.erase |= 1ull << k;
      }
      tb.lag[(n * age + k) % STIM_RING] = tb.test.pol_swap ? in.data.x[k] : in.data.y[k];
    }
    tb.stored = n * (age + 1);

    /* Tags that pal must pass or clear, on beats without a slip */
    int lane = age < tb.beats ? tb.slip_lane[age] : -1;
    if (lane < 0 && in.data.side.valid && pal_chance(50)) {
      in.data.side.valid = 0;
    }
    if (pal_chance(20)) {
      in.data.side.frame_x.valid = 1;
      in.data.side.frame_x.lane = pal_random_lane();
    }
    if (pal_chance(20)) {
      in.data.side.frame_y.valid = 1;
      in.data.side.frame_y.lane = pal_random_lane();
    }
    if (pal_chance(20)) {
      in.data.side.commit_y.valid = 1;
      in.data.side.commit_y.lane = pal_random_lane();
    }

    /* tr erases the symbol it inserts */
    if (lane >= 0) {
      in.data.side.slip.valid = 1;
      in.data.side.slip.lane = lane;
      in.data.side.slip_drop = tb.slip_drop[age];
      if (!tb.slip_drop[age]) {
        in.data.erase |= 1ull << lane;
      }
      tb.slips[tb.slip_drop[age]] += in.data.side.valid;
    }
    tb.clock++;
  }

  in.pend.format = tb.test.format;
  in.pend.cfg.format = tb.test.format;
  in.pend.cfg.pal.ppm_hold = tb.test.ppm_hold;
  tdr_link_cfg_default(&in.link);
  in.link.pol_delay = tb.test.pol_delay;
  in.pol_swap = tb.test.pol_swap;

  *rst_n = !in_reset;
  *clear = in.clear;
  for (int k = 0; k < tb.n; k++) {
    x_re[k] = (int)in.data.x[k].re;
    x_im[k] = (int)in.data.x[k].im;
    y_re[k] = (int)in.data.y[k].re;
    y_im[k] = (int)in.data.y[k].im;
    erase[k] = (int)((in.data.erase >> k) & 1);
  }
  pal_pack_side(&in.data.side, side);
  *format = (int)in.pend.format;
  *ppm_hold = (int)in.pend.cfg.pal.ppm_hold;
  *force_load = in.pend.force;
  *pol_delay = (int)in.link.pol_delay;
  *pol_swap = in.pol_swap;

  if (in_reset) {
    tdr_pal_reset(tb.model);
    tb.have_expected = 0;
  } else {
    tdr_pal_step(tb.model, &in, &tb.expected);
    tb.have_expected = 1;
  }
  tb.cycle++;
  return 1;
}

static void pal_report(const char *field, int index, long expected, long seen)
{
  if (tb.reported < REPORT_LIMIT) {
    printf("unit pal: cycle %ld %s[%d] expected %ld seen %ld\n", (long)tb.cycle, field, index, expected,
           seen);
  }
  tb.reported++;
}

static int pal_same(tdr_cplx_t a, tdr_cplx_t b) { return a.re == b.re && a.im == b.im; }

/* Offset at which the model read the y half of pair position, from the stored lagging stream */
static void pal_offset_seen(int64_t position, tdr_cplx_t y)
{
  int64_t base = position + tb.test.pol_delay;
  for (int o = -OFFSET_REACH; o <= OFFSET_REACH; o++) {
    int64_t read = base + o;
    if (read >= 0 && read < tb.stored && read > tb.stored - STIM_RING && pal_same(tb.lag[read % STIM_RING], y)) {
      tb.offsets[o + OFFSET_REACH]++;
      return;
    }
  }
  tb.unmatched++;
}

void unit_pal_check(const int *x_re, const int *x_im, const int *y_re, const int *y_im, const int *erase,
                    const int *side, const int *stat)
{
  if (!tb.have_expected) {
    return;
  }
  const tdr_pal_out_t *e = &tb.expected;
  int bad = 0;

  /* Before the first beat after reset leaves, only side.valid is defined */
  int settled = tb.cycle - RESET_CYCLES - tb.latency >= 0;
  int want_side[SIDE_FIELDS];
  pal_pack_side(&e->data.side, want_side);
  static const char *side_names[SIDE_FIELDS] = {
      "side.valid",         "side.commit_x.valid", "side.commit_x.lane", "side.commit_y.valid",
      "side.commit_y.lane", "side.frame_x.valid",  "side.frame_x.lane",  "side.frame_y.valid",
      "side.frame_y.lane",  "side.slip.valid",     "side.slip.lane",     "side.slip_drop+pair+acq"};
  for (int i = 0; i < (settled ? SIDE_FIELDS : 1); i++) {
    tb.compares++;
    if (side[i] != want_side[i]) {
      pal_report(side_names[i], 0, want_side[i], side[i]);
      bad = 1;
    }
  }

  for (int k = 0; k < (settled ? tb.n : 0); k++) {
    int want_erase = (int)((e->data.erase >> k) & 1);
    tb.compares++;
    if (erase[k] != want_erase) {
      pal_report("erase", k, want_erase, erase[k]);
      bad = 1;
    }
  }

  if (e->data.side.valid) {
    tb.valid_beats++;
    int64_t beat = tb.cycle - RESET_CYCLES - tb.latency;
    for (int k = 0; k < tb.n; k++) {
      long want[4] = {(long)e->data.x[k].re, (long)e->data.x[k].im, (long)e->data.y[k].re,
                      (long)e->data.y[k].im};
      long seen[4] = {x_re[k], x_im[k], y_re[k], y_im[k]};
      static const char *names[4] = {"x.re", "x.im", "y.re", "y.im"};
      for (int part = 0; part < 4; part++) {
        tb.compares++;
        if (want[part] != seen[part]) {
          pal_report(names[part], k, want[part], seen[part]);
          bad = 1;
        }
      }
      pal_offset_seen((int64_t)tb.n * beat + k, e->data.y[k]);
    }
  }

  tb.fixes += e->ppm_fix;
  long want_stat[STAT_FIELDS] = {e->lead_swap, e->ppm_fix, e->ppm_phase};
  static const char *stat_names[STAT_FIELDS] = {"stat.lead_swap", "stat.ppm_fix", "stat.ppm_phase"};
  for (int i = 0; i < STAT_FIELDS; i++) {
    tb.compares++;
    if (stat[i] != want_stat[i]) {
      pal_report(stat_names[i], 0, want_stat[i], stat[i]);
      bad = 1;
    }
  }

  tb.checked++;
  tb.mismatched += bad;
}

int unit_pal_finish(void)
{
  long matched = tb.checked - tb.mismatched;
  printf("unit pal: %s: %ld beats matched, %ld mismatched (%ld valid, %ld field checks, %ld drops, "
         "%ld inserts)\n",
         tb.test.name, matched, tb.mismatched, tb.valid_beats, tb.compares, tb.slips[1], tb.slips[0]);
  printf("unit pal: model read offsets");
  for (int o = -OFFSET_REACH; o <= OFFSET_REACH; o++) {
    printf(" %+d:%ld", o, tb.offsets[o + OFFSET_REACH]);
  }
  printf(", %ld pairs not found\n", tb.unmatched);

  int failed = tb.mismatched != 0 || tb.valid_beats == 0;
  if (tb.slips[0] + tb.slips[1] != 2 * GROUPS) {
    printf("unit pal: %ld slips marked on valid beats, %d scheduled\n", tb.slips[0] + tb.slips[1],
           2 * GROUPS);
    failed = 1;
  }
  /* The schedule must have moved pairs as far as the test intends */
  int reach = tb.test.reach;
  if (tb.offsets[OFFSET_REACH + reach] + tb.offsets[OFFSET_REACH - reach] == 0) {
    printf("unit pal: no pair was read at an offset of %d\n", reach);
    failed = 1;
  }
  /* Every move of the stimulus phase needs a correction */
  if (tb.test.ppm_hold != 0) {
    printf("unit pal: %ld pair phase corrections\n", tb.fixes);
    failed |= tb.fixes < 2;
  }
  tdr_pal_free(tb.model);
  free(tb.slip_lane);
  free(tb.slip_drop);
  return failed;
}
