/* DPI side of the top-level testbench: link models, framer and the chain model */
#include <math.h>
#include <stddef.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "tdr_cdc_table.h"
#include "tdr_channel.h"
#include "tdr_model.h"

#define MISMATCH_PRINTS 8
#define TB_BEAT_LOG 16384
#define TB_SLOT_LOG 65536
#define TB_REPORT_FAULTS 8
#define TB_INJECTED_REPORTS 8

typedef struct {
  int sym_per_clk;
  uint64_t seed;
  int started;

  /* Link settings taken at start */
  int format;
  uint32_t frame_len;
  int pol_delay;
  int report_delay;
  int random_jones;
  double jones_theta;
  double jones_phi;
  int slip_length;

  chan_tx_t tx;
  chan_line_t line;
  chan_framer_t framer;

  /* Frame numbers added to the framer's reports: once each for the next
     reports in order, and to every report */
  int report_faults[TB_REPORT_FAULTS];
  int report_fault_count;
  int report_number_offset;

  /* Reports the test drives itself, and a mute for the framer's own */
  struct {
    long long cycle;
    int frame;
    int lane;
  } injected[TB_INJECTED_REPORTS];
  int injected_count;
  int report_mute;

  /* Chain model, stepped with the same ADC beats */
  tdr_model_t *model;
  tdr_model_ctl_t ctl;
  tdr_link_cfg_t link_reg;
  tdr_model_out_t expect;
  int expect_valid;
  int in_reset;
  uint64_t model_beats;
  uint64_t steps_since_reset;
  uint64_t model_mismatches;
  uint64_t side_mismatches;

  /* A slip mark that the test puts on tr's output in one model clock */
  long long mark_cycle;
  int mark_drop;
  int mark_now;

  /* cdc in the model: swaps done since reset, the sticky SWAP_DONE bit, the
     swap_pending level after the last step, and saturated beats since reset
     or CNT_CLEAR */
  uint64_t cdc_swaps;
  int cdc_done;
  int cdc_pending;
  uint64_t cdc_saturated;
  uint64_t cdc_saturated_total;

  /* tr's track-lost flag in the model: rises, clocks high and the first rise */
  uint64_t track_rises;
  uint64_t track_high;
  long long track_first;
  int track_now;
  int8_t adc[4][TDR_MAX_SAMPLES];

  /* Input-to-output latency of each frame start, in symbols: input position
     from the slot time of its first symbol within the ADC beat, output
     position from the beat and lane where the framer found it */
  double in_pos[CHAN_FRAMES];
  uint8_t in_seen[CHAN_FRAMES];
  unsigned in_next;
  uint64_t found_before;
  uint64_t commits_before;
  double latency;
  double latency_min;
  double latency_max;
  uint64_t latency_frames;
  double commit_latency;
  double commit_cycle;
  double commit_lane;

  /* Time of sample 0 and the sample period of every ADC beat by clock, and
     the time of every transmitted symbol, for the timing readout */
  double beat_start[TB_BEAT_LOG];
  double beat_period[TB_BEAT_LOG];
  double slot_time[TB_SLOT_LOG];
  uint64_t slots_logged;
  uint64_t slot_cursor;
} tb_link_t;

static tb_link_t tb;

static void note_frame_inputs(long long cycle, double start_time, double end_time);
static void note_frame_outputs(void);

/* Register reset values, as the model states them */
static void ctl_defaults(void) {
  memset(&tb.ctl, 0, sizeof(tb.ctl));
  tdr_gen_cfg_reset(&tb.ctl.shadow, tb.sym_per_clk);
  tdr_link_cfg_default(&tb.ctl.link);
  tb.link_reg = tb.ctl.link;
}

/* The link starts as the reset registers expect it */
static void defaults(void) {
  ctl_defaults();
  tb.format = (int)tb.ctl.shadow.format;
  tb.frame_len = tb.ctl.shadow.frame_len;
  tb.pol_delay = (int)tb.ctl.link.pol_delay;
  tb.report_delay = (int)tb.ctl.link.report_delay;
  tb.slip_length = 64;
  tb.random_jones = 1;
}

int tb_link_open(int sym_per_clk, long long seed) {
  if (tb.started) {
    chan_tx_free(&tb.tx);
    if (tb.model) tdr_model_free(tb.model);
  }
  memset(&tb, 0, sizeof(tb));
  if (sym_per_clk < 1 || sym_per_clk > CHAN_MAX_SYM_PER_CLK) return -1;
  tb.sym_per_clk = sym_per_clk;
  tb.seed = (uint64_t)seed;
  tb.mark_cycle = -1;
  defaults();

  /* Settings made before start collect in this line */
  chan_line_init(&tb.line, &tb.tx, tb.seed);
  return 0;
}

/* Settings by name; the link ones take effect at start, the line ones at once */
int tb_link_set(const char *name, double value) {
  chan_line_t *line = &tb.line;
  if (!strcmp(name, "format")) tb.format = (int)value;
  else if (!strcmp(name, "frame_len")) tb.frame_len = (uint32_t)value;
  else if (!strcmp(name, "pol_delay")) tb.pol_delay = (int)value;
  else if (!strcmp(name, "report_delay")) tb.report_delay = (int)value;
  else if (!strcmp(name, "random_jones")) tb.random_jones = (int)value;
  else if (!strcmp(name, "jones_theta")) tb.jones_theta = value, tb.random_jones = 0;
  else if (!strcmp(name, "jones_phi")) tb.jones_phi = value, tb.random_jones = 0;
  else if (!strcmp(name, "slip_length")) tb.slip_length = (int)value;
  else if (!strcmp(name, "framer_extra_delay")) tb.framer.extra_delay = (int)value;
  else if (!strcmp(name, "esn0_db")) line->esn0_db = value;
  else if (!strcmp(name, "noise")) line->noise_enable = (int)value;
  else if (!strcmp(name, "rolloff")) line->rolloff = value;
  else if (!strcmp(name, "carrier_offset")) line->carrier_offset = value;
  else if (!strcmp(name, "carrier_target")) line->carrier_target = value;
  else if (!strcmp(name, "carrier_slew")) line->carrier_slew = value;
  else if (!strcmp(name, "linewidth")) line->linewidth = value;
  else if (!strcmp(name, "rate_ppm")) line->rate_ppm = value;
  else if (!strcmp(name, "rate_ramp_ppm")) line->rate_ramp_ppm = value;
  else if (!strcmp(name, "rate_min_ppm")) line->rate_min_ppm = value;
  else if (!strcmp(name, "rate_max_ppm")) line->rate_max_ppm = value;
  else if (!strcmp(name, "rate_target_ppm")) line->rate_target_ppm = value;
  else if (!strcmp(name, "rate_slew_ppm")) line->rate_slew_ppm = value;
  else if (!strcmp(name, "pdl_db")) line->pdl_db = value;
  else if (!strcmp(name, "sop_rate")) line->sop_rate = value;
  else if (!strcmp(name, "sop_start")) line->sop_start = value;
  else if (!strcmp(name, "tx_loss_y_db")) line->tx_loss_y_db = value;
  else if (!strcmp(name, "dispersion")) line->dispersion_ps_nm = value;
  else if (!strcmp(name, "adc_rms")) line->adc_rms = value;
  else if (!strcmp(name, "start_phase")) line->start_phase = value;
  else if (!strcmp(name, "synth_step")) line->synth_step = value;
  else if (!strcmp(name, "synth_center")) line->synth_center = (uint32_t)value;
  else if (!strcmp(name, "synth_latency")) line->synth_latency = (int)value;
  else if (!strcmp(name, "lo_step")) line->lo_step = value;
  else if (!strcmp(name, "lo_latency")) line->lo_latency = (int)value;
  else if (!strcmp(name, "los")) line->los = (int)value;
  else if (!strcmp(name, "los_floor_rms")) line->los_floor_rms = value;
  else if (!strcmp(name, "rotate_y")) line->rotate_quarters_y += (int)value;
  else if (!strcmp(name, "slip")) chan_line_slip(line, (int)value, tb.slip_length);
  else if (!strcmp(name, "latency_reset")) tb.latency_frames = 0;
  else if (!strcmp(name, "report_fault")) {
    if (tb.report_fault_count == TB_REPORT_FAULTS) return -1;
    tb.report_faults[tb.report_fault_count++] = (int)value;
  } else if (!strcmp(name, "report_number_offset")) tb.report_number_offset = (int)value;
  else if (!strcmp(name, "report_mute")) tb.report_mute = (int)value;
  else {
    fprintf(stderr, "tb_link_set: unknown setting %s\n", name);
    return -1;
  }
  chan_line_update(line);
  return 0;
}

int tb_link_start(void) {
  chan_line_t settings = tb.line;
  if (chan_tx_init(&tb.tx, tb.seed, tb.format, tb.frame_len, tb.pol_delay) != 0) {
    fprintf(stderr, "tb_link_start: transmitter refused format %d, frame length %u, D %d\n", tb.format,
            tb.frame_len, tb.pol_delay);
    return -1;
  }
  /* A fresh line keeps the settings, which are the fields ahead of rng */
  chan_line_init(&tb.line, &tb.tx, tb.seed);
  memcpy(&tb.line, &settings, offsetof(chan_line_t, rng));
  tb.line.tx = &tb.tx;
  if (tb.random_jones)
    chan_line_random_jones(&tb.line);
  else
    chan_line_set_jones(&tb.line, tb.jones_theta, tb.jones_phi);
  chan_line_update(&tb.line);

  int extra = tb.framer.extra_delay;
  chan_framer_init(&tb.framer, tb.sym_per_clk, tb.report_delay, &tb.tx);
  tb.framer.extra_delay = extra;

  tb.model = tdr_model_new(tb.sym_per_clk, NULL);
  if (!tb.model) return -1;
  tb.in_reset = 1;
  tb.started = 1;
  return 0;
}

/* The chain model of the link, for checks in other testbench files (NULL before start) */
const tdr_model_t *tb_link_model(void) { return tb.model; }

int tb_link_arm(int frame, int format, int frame_len) {
  return chan_tx_arm(&tb.tx, (uint16_t)frame, format, (uint32_t)frame_len);
}

/* Shadow and link registers as csr presents them to ctl */
int tb_model_shadow(const char *name, long long value) {
  tdr_gen_cfg_t *gen = &tb.ctl.shadow;
  unsigned field = (unsigned)value;
  if (!strcmp(name, "format")) gen->format = (tdr_format_t)value;
  else if (!strcmp(name, "frame_len")) gen->frame_len = (uint32_t)value;
  else if (!strcmp(name, "fe.dc_shift")) gen->fe.dc_shift = field;
  else if (!strcmp(name, "fe.skew_xi")) gen->fe.skew_xi = (int)value;
  else if (!strcmp(name, "fe.skew_xq")) gen->fe.skew_xq = (int)value;
  else if (!strcmp(name, "fe.skew_yi")) gen->fe.skew_yi = (int)value;
  else if (!strcmp(name, "fe.skew_yq")) gen->fe.skew_yq = (int)value;
  else if (!strcmp(name, "fe.agc_target")) gen->fe.agc_target = field;
  else if (!strcmp(name, "fe.agc_shift")) gen->fe.agc_shift = field;
  else if (!strcmp(name, "fe.los_threshold")) gen->fe.los_threshold = field;
  else if (!strcmp(name, "fe.los_hold")) gen->fe.los_hold = field;
  else if (!strcmp(name, "tr.kp_shift")) gen->tr.kp_shift = field;
  else if (!strcmp(name, "tr.ki_shift")) gen->tr.ki_shift = field;
  else if (!strcmp(name, "tr.kc_shift")) gen->tr.kc_shift = field;
  else if (!strcmp(name, "tr.preset_enable")) gen->tr.preset_enable = field;
  else if (!strcmp(name, "eq.mu_shift")) gen->eq.mu_shift = field;
  else if (!strcmp(name, "eq.block_log2")) gen->eq.block_log2 = field;
  else if (!strcmp(name, "eq.radius")) gen->eq.radius = field;
  else if (!strcmp(name, "eq.converge_threshold")) gen->eq.converge_threshold = field;
  else if (!strcmp(name, "pal.ppm_hold")) gen->pal.ppm_hold = field;
  else if (!strcmp(name, "foe.block_log2")) gen->foe.block_log2 = field;
  else if (!strcmp(name, "foe.lo_enable")) gen->foe.lo_enable = field;
  else if (!strcmp(name, "foe.lo_shift")) gen->foe.lo_shift = field;
  else if (!strcmp(name, "foe.lo_slew")) gen->foe.lo_slew = field;
  else if (!strcmp(name, "cpe.window")) gen->cpe.window = field;
  else if (!strcmp(name, "cpe.window_fine")) gen->cpe.window_fine = field;
  else if (!strcmp(name, "cpe.slip_threshold")) gen->cpe.slip_threshold = field;
  else if (!strcmp(name, "pol_delay")) tb.link_reg.pol_delay = field;
  else if (!strcmp(name, "report_delay")) tb.link_reg.report_delay = field;
  else if (!strcmp(name, "flip_timeout")) tb.link_reg.flip_timeout = (uint32_t)value;
  else {
    fprintf(stderr, "tb_model_shadow: unknown field %s\n", name);
    return -1;
  }
  return 0;
}

void tb_model_command(int arm, int arm_frame, int disarm, int load_now, int soft_restart) {
  tb.ctl.cmd.arm = arm;
  tb.ctl.cmd.arm_frame = (unsigned)arm_frame;
  tb.ctl.cmd.disarm = disarm;
  tb.ctl.cmd.load_now = load_now;
  tb.ctl.cmd.soft_restart = soft_restart;
}

void tb_regs_reset(int symbols_per_clock);

/* Interrupt mirror (tb_regs.c), tap snapshot and capture taps (tb_readouts.c) */
void tb_irq_clock(long long cycle, const tdr_model_status_t *status);
void tb_readouts_reset(void);
void tb_readouts_clock(int *snapshot);
void tb_readouts_stepped(long long cycle, int n);

/* Reset of the whole block: the model and the register mirror restart */
void tb_model_reset(int active) {
  if (active) {
    if (tb.model) tdr_model_reset(tb.model);
    ctl_defaults();
    tb_regs_reset(tb.sym_per_clk);
    tb_readouts_reset();
    tb.expect_valid = 0;
    tb.steps_since_reset = 0;
    tb.cdc_swaps = 0;
    tb.cdc_done = 0;
    tb.cdc_pending = 0;
    tb.cdc_saturated = 0;
  }
  tb.in_reset = active;
}

/*
 * cdc's table port as csr drives it in the clock that the model steps next.
 * A write and a swap can meet in one clock, a read comes alone.
 */
void tb_model_cdc_request(int write, int swap, int read_standby, int index, int re, int im) {
  tdr_cdc_req_t *req = &tb.ctl.cmd.cdc_req;
  if (write) {
    req->write = 1;
    req->index = (unsigned)index;
    req->re = re;
    req->im = im;
  } else if (!swap) {
    req->read_standby = read_standby;
    req->index = (unsigned)index;
  }
  if (swap) req->swap = 1;
}

/* Entry of the active (0) or standby (1) table of the model's cdc as {IM, RE} */
uint32_t tb_model_cdc_entry(int standby, int bin) {
  int re = 0;
  int im = 0;
  if (!tb.model || bin >= 4 * tb.sym_per_clk) return 0;
  tdr_model_cdc_entry(tb.model, standby, bin, &re, &im);
  return ((uint32_t)(uint16_t)im << 16) | (uint16_t)re;
}

void tb_model_cdc_clear_done(void) { tb.cdc_done = 0; }

void tb_model_cdc_clear_saturated(void) { tb.cdc_saturated = 0; }

/*
 * Bin of a table from the coefficient function of sw/, for the line's
 * symbol rate, wavelength and roll-off, scaled by gain and held to 16 bits,
 * as the word software writes to CDC_COEF
 */
int tb_cdc_table_word(double dispersion_ps_nm, double gain, int bin) {
  tdr_cdc_coef_t table[TDR_CDC_TABLE_MAX_BINS];
  int bins = tdr_cdc_table(dispersion_ps_nm, CHAN_SYMBOL_RATE, CHAN_WAVELENGTH, tb.line.rolloff, tb.sym_per_clk,
                           table);
  if (bin < 0 || bin >= bins) return 0;
  double re = floor(table[bin].re * gain + 0.5);
  double im = floor(table[bin].im * gain + 0.5);
  re = re > 32767.0 ? 32767.0 : (re < -32768.0 ? -32768.0 : re);
  im = im > 32767.0 ? 32767.0 : (im < -32768.0 ? -32768.0 : im);
  return (int)(((uint32_t)(uint16_t)(int16_t)im << 16) | (uint16_t)(int16_t)re);
}

/* The reach of the coefficient function for the line's symbol rate, wavelength and roll-off */
double tb_cdc_reach_ps_nm(void) {
  return tdr_cdc_reach_ps_nm(tb.sym_per_clk, CHAN_SYMBOL_RATE, CHAN_WAVELENGTH, tb.line.rolloff);
}

/* cdc's events of the step just taken, as csr and mon count them */
static void count_cdc(void) {
  const tdr_cdc_out_t *cdc = tdr_model_cdc_out(tb.model);
  tb.cdc_pending = cdc->swap_pending;
  if (cdc->swap_done) {
    tb.cdc_swaps++;
    tb.cdc_done = 1;
  }
  if (cdc->saturated) {
    tb.cdc_saturated++;
    tb.cdc_saturated_total++;
  }
}

static void pack_lane(const int8_t *lane, svBitVecVal *packed, int samples) {
  for (int i = 0; i < (2 * CHAN_MAX_SYM_PER_CLK * 8) / 32; i++) packed[i] = 0;
  for (int i = 0; i < samples; i++) packed[(i * 8) / 32] |= ((uint32_t)(uint8_t)lane[i]) << ((i * 8) % 32);
}

/* tr's output with the test's slip mark in the clock asked for */
static void mark_standin(void *context, const tdr_tr_in_t *in, tdr_tr_out_t *out) {
  (void)context;
  (void)in;
  if (!tb.mark_now) return;
  out->slip.valid = 1;
  out->slip.drop = tb.mark_drop;
  out->slip.lane = 0;
}

/*
 * A slip mark on tr's slip output after model clock cycle, so that ctl sees
 * it in clock cycle + 1, with no symbol inserted or dropped. The test forces
 * the same mark on the DUT. Returns 0 when armed.
 */
int tb_link_slip_mark(long long cycle, int drop) {
  if (!tb.model) return -1;
  tdr_model_standin_t standin;
  memset(&standin, 0, sizeof(standin));
  standin.tr = mark_standin;
  tdr_model_set_standin(tb.model, &standin);
  tb.mark_cycle = cycle;
  tb.mark_drop = drop;
  return 0;
}

/*
 * One clock of input. The ADC beat goes to the DUT and to the model, which
 * also gets the framer report and commands of the same clock.
 */
void tb_link_adc(long long cycle, int synth_word, int lo_word, int frame_valid, int frame_number,
                 int frame_lane, svBitVecVal *xi, svBitVecVal *xq, svBitVecVal *yi, svBitVecVal *yq) {
  int samples = 2 * tb.sym_per_clk;
  double start_time = tb.line.sample_time;
  chan_line_beat(&tb.line, tb.sym_per_clk, (uint32_t)synth_word, lo_word, tb.adc);
  note_frame_inputs(cycle, start_time, tb.line.sample_time);
  tb.beat_start[(uint64_t)cycle % TB_BEAT_LOG] = start_time;
  tb.beat_period[(uint64_t)cycle % TB_BEAT_LOG] = tb.line.last_sample_period;
  for (; tb.slots_logged < tb.line.slots; tb.slots_logged++)
    tb.slot_time[tb.slots_logged % TB_SLOT_LOG] = tb.line.ring[tb.slots_logged % CHAN_LINE_RING].time;
  pack_lane(tb.adc[0], xi, samples);
  pack_lane(tb.adc[1], xq, samples);
  pack_lane(tb.adc[2], yi, samples);
  pack_lane(tb.adc[3], yq, samples);

  if (tb.in_reset || !tb.model) return;

  /* Units see the link registers through a copy taken while in ACQ_RESET */
  if (!tb.expect_valid || tb.expect.acq == TDR_ACQ_RESET) tb.ctl.link = tb.link_reg;
  tb.ctl.frame_valid = frame_valid;
  tb.ctl.frame_number = (unsigned)frame_number;
  tb.ctl.frame_lane = frame_lane;
  tdr_model_status_t status;
  tdr_model_status(tb.model, &status);
  tb_irq_clock(cycle, &status);
  tb_readouts_clock(&tb.ctl.cmd.snapshot);
  tdr_model_set_ctl(tb.model, &tb.ctl);
  tb.mark_now = cycle == tb.mark_cycle;
  tdr_model_step(tb.model, (const int8_t(*)[TDR_MAX_SAMPLES])tb.adc, &tb.expect);
  if (tb.mark_now) tdr_model_set_standin(tb.model, NULL);
  tb.mark_now = 0;
  tb_readouts_stepped(cycle, tb.sym_per_clk);
  tb.steps_since_reset++;
  tb.expect_valid = 1;
  memset(&tb.ctl.cmd, 0, sizeof(tb.ctl.cmd));
  count_cdc();

  int track = tdr_model_tr_out(tb.model)->track_lost;
  if (track && !tb.track_now) {
    if (tb.track_rises == 0) tb.track_first = cycle;
    tb.track_rises++;
  }
  tb.track_high += (uint64_t)track;
  tb.track_now = track;
}

/*
 * One clock of output: the beat goes to the framer and bit checker, and is
 * compared with the model's beat of the same clock. Returns the number of
 * differing fields.
 */
int tb_link_output(long long cycle, int tvalid, const svBitVecVal *tdata, int tuser, int synth_word,
                   int lo_word) {
  uint16_t lanes[CHAN_MAX_SYM_PER_CLK];
  int n = tb.sym_per_clk;
  for (int lane = 0; lane < n; lane++) lanes[lane] = (uint16_t)((tdata[lane / 2] >> (16 * (lane % 2))) & 0xffffu);
  chan_framer_beat(&tb.framer, (uint64_t)cycle, tvalid, lanes, (unsigned)tuser);
  note_frame_outputs();

  if (!tb.expect_valid) return 0;
  const tdr_model_out_t *e = &tb.expect;
  int diffs = 0;
  if (e->axis.tvalid != tvalid) diffs++;
  if (tvalid) {
    if (e->axis.tuser != (uint8_t)tuser) diffs++;
    for (int lane = 0; lane < n; lane++)
      if (e->axis.tdata[lane] != lanes[lane]) diffs++;
  }
  if ((e->synth_word & 0xffffffu) != ((uint32_t)synth_word & 0xffffffu)) diffs++;
  if ((int16_t)e->lo_offset != (int16_t)lo_word) diffs++;

  tb.model_beats++;
  if (diffs) {
    if (tb.model_mismatches < MISMATCH_PRINTS) {
      printf("model mismatch at cycle %lld (clock %llu out of reset), DUT/model: tvalid %d/%d tuser %02x/%02x "
             "synth %06x/%06x lo %d/%d\n",
             cycle, (unsigned long long)tb.steps_since_reset, tvalid, e->axis.tvalid, tuser, e->axis.tuser,
             synth_word & 0xffffff, e->synth_word & 0xffffffu, (int16_t)lo_word, (int16_t)e->lo_offset);
      for (int lane = 0; lane < n; lane++)
        if (e->axis.tdata[lane] != lanes[lane])
          printf("  lane %d: tdata %04x, model %04x\n", lane, lanes[lane], e->axis.tdata[lane]);
    }
    tb.model_mismatches++;
  }
  return diffs;
}

/* A report of the test's own, driven in the clock given; 0 when queued */
int tb_link_inject_report(long long cycle, int frame, int lane) {
  if (tb.injected_count == TB_INJECTED_REPORTS) return -1;
  tb.injected[tb.injected_count].cycle = cycle;
  tb.injected[tb.injected_count].frame = frame;
  tb.injected[tb.injected_count].lane = lane;
  tb.injected_count++;
  return 0;
}

int tb_link_report(long long cycle, int *frame, int *lane) {
  uint16_t number = 0;
  int where = 0;
  for (int i = 0; i < tb.injected_count; i++) {
    if (tb.injected[i].cycle != cycle) continue;
    *frame = tb.injected[i].frame & 0xffff;
    *lane = tb.injected[i].lane;
    tb.injected[i] = tb.injected[--tb.injected_count];
    return 1;
  }
  if (!chan_framer_report(&tb.framer, (uint64_t)cycle, &number, &where)) return 0;
  if (tb.report_mute) return 0;
  number = (uint16_t)(number + tb.report_number_offset);
  if (tb.report_fault_count > 0) {
    number = (uint16_t)(number + tb.report_faults[0]);
    memmove(tb.report_faults, tb.report_faults + 1, (size_t)(tb.report_fault_count - 1) * sizeof(int));
    tb.report_fault_count--;
  }
  *frame = number;
  *lane = where;
  return 1;
}

void tb_link_reset_counts(void) { chan_framer_reset_counts(&tb.framer); }

/* Output index of symbol error number i since the counts were cleared, or -1
   past the log. The index counts from lane 0 of the beat in clock first_cycle. */
long long tb_link_error_index(int i, long long first_cycle) {
  if (i < 0 || (uint64_t)i >= tb.framer.symbol_errors || i >= CHAN_ERROR_LOG) return -1;
  return ((long long)tb.framer.error_cycle[i] - first_cycle) * tb.sym_per_clk + tb.framer.error_lane[i];
}

/*
 * Captured words decided by the reference demapper of the link models, so
 * that a capture of the cpe output can be compared with the output stream
 * without the model. The first word only sets the differential references.
 */
static chan_rx_ref_t capture_rx;

void tb_capture_restart(void) { memset(&capture_rx, 0, sizeof(capture_rx)); }

int tb_capture_decide(int format, int word) {
  double complex x = (double)(int8_t)(word & 0xff) + I * (double)(int8_t)((word >> 8) & 0xff);
  double complex y = (double)(int8_t)((word >> 16) & 0xff) + I * (double)(int8_t)((word >> 24) & 0xff);
  return chan_rx_ref_decide(&capture_rx, format, x, y);
}

/*
 * Timing error of a sampling instant, in symbols: the time of ADC sample
 * position / 128, counted from sample 0 of the beat of clock first_cycle,
 * less the time of the nearest transmitted symbol. Readouts must come in
 * increasing time.
 */
double tb_timing_error(long long first_cycle, long long position) {
  int samples = 2 * tb.sym_per_clk;
  long long whole = position >= 0 ? position / 128 : -((-position + 127) / 128);
  long long beat = first_cycle + (whole >= 0 ? whole / samples : -((-whole + samples - 1) / samples));
  double offset = (double)position / 128.0 - (double)(beat - first_cycle) * samples;
  uint64_t at = (uint64_t)beat % TB_BEAT_LOG;
  double time = tb.beat_start[at] + offset * tb.beat_period[at];

  if (tb.slots_logged == 0) return 1e9;
  uint64_t oldest = tb.slots_logged > TB_SLOT_LOG ? tb.slots_logged - TB_SLOT_LOG : 0;
  if (tb.slot_cursor < oldest) tb.slot_cursor = oldest;
  while (tb.slot_cursor + 1 < tb.slots_logged && tb.slot_time[(tb.slot_cursor + 1) % TB_SLOT_LOG] <= time)
    tb.slot_cursor++;
  double before = tb.slot_time[tb.slot_cursor % TB_SLOT_LOG];
  double error = time - before;
  if (tb.slot_cursor + 1 < tb.slots_logged) {
    double after = tb.slot_time[(tb.slot_cursor + 1) % TB_SLOT_LOG];
    if (after - time < fabs(error)) error = time - after;
  }
  return error;
}

/*
 * Transmitted symbols whose slot time lies before sample 0 of the ADC beat
 * of a clock, or -1 when that beat or its symbols have left the logs
 */
long long tb_sent_symbols(long long cycle) {
  if (cycle < 0 || tb.slots_logged == 0) return -1;
  double time = tb.beat_start[(uint64_t)cycle % TB_BEAT_LOG];
  uint64_t low = tb.slots_logged > TB_SLOT_LOG ? tb.slots_logged - TB_SLOT_LOG : 0;
  uint64_t high = tb.slots_logged;
  if (tb.slot_time[low % TB_SLOT_LOG] >= time) return -1;
  while (high - low > 1) {
    uint64_t middle = low + (high - low) / 2;
    if (tb.slot_time[middle % TB_SLOT_LOG] < time)
      low = middle;
    else
      high = middle;
  }
  return (long long)high;
}

/*
 * The same count with the fraction of the symbol in progress at sample 0, or
 * -1. Its distance to the symbols out moves only with the sampling phase
 * within a symbol, so it settles back to its start unless a symbol went
 * without a mark.
 */
double tb_sent_position(long long cycle) {
  long long whole = tb_sent_symbols(cycle);
  if (whole <= 0 || (uint64_t)whole >= tb.slots_logged) return -1.0;
  double time = tb.beat_start[(uint64_t)cycle % TB_BEAT_LOG];
  double before = tb.slot_time[(uint64_t)(whole - 1) % TB_SLOT_LOG];
  double after = tb.slot_time[(uint64_t)whole % TB_SLOT_LOG];
  return (double)(whole - 1) + (time - before) / (after - before);
}

/* Input position of every frame start whose first symbol is sampled in this beat */
static void note_frame_inputs(long long cycle, double start_time, double end_time) {
  const chan_line_t *line = &tb.line;
  int n = tb.sym_per_clk;
  for (;;) {
    unsigned frame = tb.in_next % CHAN_FRAMES;
    if (!tb.tx.frame_seen[frame]) return;
    uint64_t index = tb.tx.frame_start[frame];
    if (index >= line->slots || index + CHAN_LINE_RING <= line->slots) {
      /* Left the ring before its beat, or a stale entry from an earlier wrap */
      if (index + CHAN_LINE_RING <= line->slots) {
        tb.in_seen[frame] = 0;
        tb.in_next++;
        continue;
      }
      return;
    }
    double time = line->ring[index % CHAN_LINE_RING].time;
    if (time >= end_time) return;
    tb.in_pos[frame] = (double)cycle * n + (time - start_time) / (end_time - start_time) * n;
    tb.in_seen[frame] = 1;
    tb.in_next++;
  }
}

/* Latency of frames the framer found in this beat, and of the last commit */
static void note_frame_outputs(void) {
  const chan_framer_t *f = &tb.framer;
  int n = tb.sym_per_clk;
  if (f->frames_found != tb.found_before && f->last_frame >= 0 && tb.in_seen[f->last_frame]) {
    double latency = (double)f->last_frame_cycle * n + f->last_frame_lane - tb.in_pos[f->last_frame];
    tb.latency = latency;
    if (tb.latency_frames == 0 || latency < tb.latency_min) tb.latency_min = latency;
    if (tb.latency_frames == 0 || latency > tb.latency_max) tb.latency_max = latency;
    tb.latency_frames++;
    if (f->commit_frames != tb.commits_before) tb.commit_latency = latency;
  }
  if (f->commit_frames != tb.commits_before) {
    tb.commit_cycle = (double)f->last_frame_cycle;
    tb.commit_lane = f->last_frame_lane;
  }
  tb.found_before = f->frames_found;
  tb.commits_before = f->commit_frames;
}

/* The model's ctl after its last step: its state, its status and the det side output it takes next */
static double model_ctl_stat(const char *name) {
  if (!tb.model) return -1.0;
  tdr_model_ctl_state_t state;
  tdr_model_status_t status;
  tdr_model_ctl_state(tb.model, &state);
  tdr_model_status(tb.model, &status);
  if (!strcmp(name, "x_number")) return (double)state.x_number;
  if (!strcmp(name, "x_countdown")) return (double)state.x_countdown;
  if (!strcmp(name, "arm_pending")) return (double)state.arm_pending;
  if (!strcmp(name, "in_flight")) return (double)state.in_flight;
  if (!strcmp(name, "det_commit")) return (double)tdr_model_det_out(tb.model)->data.side.commit_x.valid;
  if (!strcmp(name, "acq")) return (double)status.acq;
  if (!strcmp(name, "arm_refused")) return (double)status.arm_refused;
  if (!strcmp(name, "arm_late")) return (double)status.arm_late;
  if (!strcmp(name, "committed")) return (double)status.committed;
  if (!strcmp(name, "commit_done")) return (double)status.commit_done;
  fprintf(stderr, "tb_link_stat: unknown ctl statistic %s\n", name);
  return -1.0;
}

double tb_link_stat(const char *name) {
  const chan_framer_t *f = &tb.framer;
  if (!strcmp(name, "bits")) return (double)f->bits;
  if (!strcmp(name, "bit_errors")) return (double)f->bit_errors;
  if (!strcmp(name, "ber")) return f->bits ? (double)f->bit_errors / (double)f->bits : 1.0;
  if (!strcmp(name, "symbols")) return (double)f->symbols;
  if (!strcmp(name, "symbol_errors")) return (double)f->symbol_errors;
  if (!strcmp(name, "error_log")) return (double)CHAN_ERROR_LOG;
  if (!strcmp(name, "format_mismatches")) return (double)f->format_mismatches;
  if (!strcmp(name, "frames_found")) return (double)f->frames_found;
  if (!strcmp(name, "frames_tagged")) return (double)f->frames_tagged;
  if (!strcmp(name, "frames_untagged")) return (double)f->frames_untagged;
  if (!strcmp(name, "last_frame")) return (double)f->last_frame;
  if (!strcmp(name, "last_frame_cycle")) return (double)f->last_frame_cycle;
  if (!strcmp(name, "last_frame_lane")) return (double)f->last_frame_lane;
  if (!strcmp(name, "last_frame_commit")) return (double)f->last_frame_commit;
  if (!strcmp(name, "last_commit_frame")) return (double)f->last_commit_frame;
  if (!strcmp(name, "commit_frames")) return (double)f->commit_frames;
  if (!strcmp(name, "reports")) return (double)f->reports;
  if (!strcmp(name, "reports_late")) return (double)f->reports_late;
  if (!strcmp(name, "beats_ignored")) return (double)f->beats_ignored;
  if (!strcmp(name, "synced")) return (double)f->synced;
  if (!strcmp(name, "latency")) return tb.latency / tb.sym_per_clk;
  if (!strcmp(name, "latency_min")) return tb.latency_frames ? tb.latency_min / tb.sym_per_clk : -1.0;
  if (!strcmp(name, "latency_max")) return tb.latency_frames ? tb.latency_max / tb.sym_per_clk : -1.0;
  if (!strcmp(name, "latency_frames")) return (double)tb.latency_frames;
  if (!strcmp(name, "commit_latency")) return tb.commit_latency / tb.sym_per_clk;
  if (!strcmp(name, "commit_cycle")) return tb.commit_cycle;
  if (!strcmp(name, "commit_lane")) return tb.commit_lane;
  if (!strcmp(name, "model_beats")) return (double)tb.model_beats;
  if (!strcmp(name, "model_mismatches")) return (double)tb.model_mismatches;
  if (!strcmp(name, "model_eq_converged")) return (double)tdr_model_eq_out(tb.model)->converged;
  if (!strcmp(name, "model_track_rises")) return (double)tb.track_rises;
  if (!strcmp(name, "model_track_high")) return (double)tb.track_high;
  if (!strcmp(name, "model_track_first")) return tb.track_rises ? (double)tb.track_first : -1.0;
  if (!strcmp(name, "model_track_lost")) return (double)tb.track_now;
  if (!strncmp(name, "model_ctl_", 10)) return model_ctl_stat(name + 10);
  if (!strcmp(name, "model_cdc_swaps")) return (double)tb.cdc_swaps;
  if (!strcmp(name, "model_cdc_done")) return (double)tb.cdc_done;
  if (!strcmp(name, "model_cdc_pending")) return (double)tb.cdc_pending;
  if (!strcmp(name, "model_cdc_saturated")) return (double)tb.cdc_saturated;
  if (!strcmp(name, "model_cdc_saturated_total")) return (double)tb.cdc_saturated_total;
  if (!strcmp(name, "dispersion")) return tb.line.dispersion_ps_nm;
  if (!strcmp(name, "dispersion_symbols")) return chan_dispersion_symbols(tb.line.dispersion_ps_nm);
  if (!strcmp(name, "tx_frame")) return (double)tb.tx.frame_number;
  if (!strcmp(name, "tx_index")) return (double)tb.tx.index;
  if (!strcmp(name, "frame_len")) return (double)tb.frame_len;
  if (!strcmp(name, "pol_delay")) return (double)tb.pol_delay;
  if (!strcmp(name, "report_delay")) return (double)tb.report_delay;
  if (!strcmp(name, "format")) return (double)tb.format;
  if (!strcmp(name, "sample_period")) return tb.line.last_sample_period;
  if (!strcmp(name, "rate_ppm")) return tb.line.rate_ppm;
  if (!strcmp(name, "carrier_offset")) return tb.line.carrier_offset;
  fprintf(stderr, "tb_link_stat: unknown statistic %s\n", name);
  return -1.0;
}
