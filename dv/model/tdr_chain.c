/* Chain model of tdr_top: every unit, the tag stage and ctl, clock by clock */
#include "tdr_model_int.h"

#define TDR_CHAIN_TURN_RING 16

struct tdr_model {
  int n;
  tdr_model_cfg_t cfg;
  tdr_model_ctl_t ctl_in;

  tdr_fe_t *fe;
  tdr_cdc_t *cdc;
  tdr_tr_t *tr;
  tdr_ctl_t *ctl;
  tdr_eq_t *eq;
  tdr_pal_t *pal;
  tdr_foe_t *foe;
  tdr_cpe_t *cpe;
  tdr_det_t *det;
  tdr_dif_t *dif;

  /* Outputs each unit shows in the current clock */
  tdr_fe_out_t fe_out;
  tdr_cdc_out_t cdc_out;
  tdr_tr_out_t tr_out;
  tdr_tr_out_t tag;
  tdr_eq_out_t eq_out;
  tdr_pal_out_t pal_out;
  tdr_foe_out_t foe_out;
  tdr_cpe_out_t cpe_out;
  tdr_det_out_t det_out;
  tdr_dif_out_t dif_out;

  /* Inputs, kept here because they are large */
  tdr_fe_in_t fe_in;
  tdr_cdc_in_t cdc_in;
  tdr_tr_in_t tr_in;
  tdr_ctl_in_t ctl_step_in;
  tdr_eq_in_t eq_in;
  tdr_pal_in_t pal_in;
  tdr_foe_in_t foe_in;
  tdr_cpe_in_t cpe_in;
  tdr_det_in_t det_in;
  tdr_dif_in_t dif_in;

  tdr_model_standin_t standin;

  /* cpe's joint turn by clock, delayed with det on its way to dif */
  uint64_t turn[TDR_CHAIN_TURN_RING];
  int64_t clock;

  /* cdc events since reset */
  uint32_t cdc_swaps;
  uint64_t cdc_saturated;
};

static void chain_clear_outputs(tdr_model_t *m)
{
  memset(&m->fe_out, 0, sizeof(m->fe_out));
  m->fe_out.gain_x = 4096;
  m->fe_out.gain_y = 4096;
  memset(&m->cdc_out, 0, sizeof(m->cdc_out));
  memset(&m->tr_out, 0, sizeof(m->tr_out));
  m->tr_out.synth_word = 1u << 23;
  memset(&m->tag, 0, sizeof(m->tag));
  memset(&m->eq_out, 0, sizeof(m->eq_out));
  memset(&m->pal_out, 0, sizeof(m->pal_out));
  memset(&m->foe_out, 0, sizeof(m->foe_out));
  memset(&m->cpe_out, 0, sizeof(m->cpe_out));
  memset(&m->det_out, 0, sizeof(m->det_out));
  memset(&m->dif_out, 0, sizeof(m->dif_out));
}

void tdr_model_reset(tdr_model_t *m)
{
  tdr_fe_reset(m->fe);
  tdr_cdc_reset(m->cdc);
  tdr_tr_reset(m->tr);
  tdr_ctl_reset(m->ctl, &m->cfg.gen);
  tdr_eq_reset(m->eq);
  tdr_pal_reset(m->pal);
  tdr_foe_reset(m->foe);
  tdr_cpe_reset(m->cpe);
  tdr_det_reset(m->det);
  tdr_dif_reset(m->dif);
  chain_clear_outputs(m);
  memset(&m->ctl_in, 0, sizeof(m->ctl_in));
  m->ctl_in.shadow = m->cfg.gen;
  m->ctl_in.link = m->cfg.link;
  m->cdc_swaps = 0;
  m->cdc_saturated = 0;
  memset(m->turn, 0, sizeof(m->turn));
  m->clock = 0;
}

tdr_model_t *tdr_model_new(int sym_per_clk, const tdr_model_cfg_t *cfg)
{
  if (sym_per_clk < 4 || sym_per_clk > TDR_MAX_SYM_PER_CLK ||
      (sym_per_clk & (sym_per_clk - 1)) != 0) {
    return NULL;
  }
  tdr_model_t *m = calloc(1, sizeof(*m));
  m->n = sym_per_clk;
  if (cfg != NULL) {
    m->cfg = *cfg;
  } else {
    tdr_gen_cfg_reset(&m->cfg.gen, sym_per_clk);
    tdr_link_cfg_default(&m->cfg.link);
  }
  m->fe = tdr_fe_new(sym_per_clk);
  m->cdc = tdr_cdc_new(sym_per_clk);
  m->tr = tdr_tr_new(sym_per_clk);
  m->ctl = tdr_ctl_new(sym_per_clk, &m->cfg.gen);
  m->eq = tdr_eq_new(sym_per_clk);
  m->pal = tdr_pal_new(sym_per_clk);
  m->foe = tdr_foe_new(sym_per_clk);
  m->cpe = tdr_cpe_new(sym_per_clk);
  m->det = tdr_det_new(sym_per_clk);
  m->dif = tdr_dif_new(sym_per_clk);
  tdr_model_reset(m);
  return m;
}

void tdr_model_free(tdr_model_t *m)
{
  if (m == NULL) {
    return;
  }
  tdr_fe_free(m->fe);
  tdr_cdc_free(m->cdc);
  tdr_tr_free(m->tr);
  tdr_ctl_free(m->ctl);
  tdr_eq_free(m->eq);
  tdr_pal_free(m->pal);
  tdr_foe_free(m->foe);
  tdr_cpe_free(m->cpe);
  tdr_det_free(m->det);
  tdr_dif_free(m->dif);
  free(m);
}

void tdr_model_set_standin(tdr_model_t *m, const tdr_model_standin_t *standin)
{
  if (standin != NULL) {
    m->standin = *standin;
  } else {
    memset(&m->standin, 0, sizeof(m->standin));
  }
}

void tdr_model_set_ctl(tdr_model_t *m, const tdr_model_ctl_t *ctl) { m->ctl_in = *ctl; }

const tdr_tr_out_t *tdr_model_tr_out(const tdr_model_t *m) { return &m->tr_out; }
const tdr_eq_out_t *tdr_model_eq_out(const tdr_model_t *m) { return &m->eq_out; }
const tdr_cpe_out_t *tdr_model_cpe_out(const tdr_model_t *m) { return &m->cpe_out; }
const tdr_det_out_t *tdr_model_det_out(const tdr_model_t *m) { return &m->det_out; }
const tdr_fe_out_t *tdr_model_fe_out(const tdr_model_t *m) { return &m->fe_out; }
const tdr_cdc_out_t *tdr_model_cdc_out(const tdr_model_t *m) { return &m->cdc_out; }

uint32_t tdr_model_cdc_swaps(const tdr_model_t *m) { return m->cdc_swaps; }
uint64_t tdr_model_cdc_saturated(const tdr_model_t *m) { return m->cdc_saturated; }

void tdr_model_cdc_entry(const tdr_model_t *m, int standby, int bin, int *re, int *im)
{
  tdr_cdc_table_entry(m->cdc, standby, bin, re, im);
}

void tdr_model_status(const tdr_model_t *m, tdr_model_status_t *status)
{
  const tdr_ctl_out_t *ctl = tdr_ctl_output(m->ctl);
  memset(status, 0, sizeof(*status));
  status->acq = ctl->acq;
  status->link_up = ctl->link_up;
  status->los = ctl->los;
  status->arm_refused = ctl->arm_refused;
  status->arm_late = ctl->arm_late;
  status->arm_cancelled = ctl->arm_cancelled;
  status->committed = ctl->committed;
  status->commit_done = ctl->commit_done;
  status->load_done = ctl->load_done;
  status->report = ctl->report;
  status->report_mismatch = ctl->report_mismatch;
  status->assign_flip = ctl->assign_flip;
  status->overrun = ctl->overrun;
  status->track_lost = ctl->track_lost;
}

void tdr_model_ctl_state(const tdr_model_t *m, tdr_model_ctl_state_t *state)
{
  tdr_ctl_state(m->ctl, state);
}

void tdr_model_step(tdr_model_t *m, const int8_t adc[TDR_ADC_LANES][TDR_MAX_SAMPLES],
                    tdr_model_out_t *out)
{
  int n = m->n;
  const tdr_ctl_out_t *ctl = tdr_ctl_output(m->ctl);
  tdr_pend_t pend;
  memset(&pend, 0, sizeof(pend));
  pend.format = ctl->cfg_pend.format;
  pend.cfg = ctl->cfg_pend;
  pend.force = ctl->cfg_force;
  int load = ctl->cfg_load || ctl->cfg_force;
  tdr_link_cfg_t link = m->ctl_in.link;

  /* Every unit takes what its neighbours show in this clock */
  tdr_fe_in_t *fe_in = &m->fe_in;
  memcpy(fe_in->adc, adc, sizeof(fe_in->adc));
  fe_in->cfg_pend = ctl->cfg_pend.fe;
  fe_in->cfg_load = load;
  fe_in->clear = ctl->clear;

  /* cdc takes no clear, so a soft restart keeps its data, marks and tables */
  tdr_cdc_in_t *cdc_in = &m->cdc_in;
  cdc_in->valid = m->fe_out.valid;
  cdc_in->data = m->fe_out.data;
  cdc_in->req = m->ctl_in.cmd.cdc_req;

  tdr_tr_in_t *tr_in = &m->tr_in;
  tr_in->valid = m->cdc_out.valid;
  tr_in->data = m->cdc_out.data;
  tr_in->cfg_pend = ctl->cfg_pend.tr;
  tr_in->cfg_load = load;
  tr_in->clear = ctl->clear;
  tr_in->acquire = ctl->acquire;
  tr_in->los = m->fe_out.los;

  tdr_ctl_in_t *ctl_in = &m->ctl_step_in;
  memset(ctl_in, 0, sizeof(*ctl_in));
  ctl_in->tr_valid = m->tr_out.valid;
  ctl_in->slip = m->tr_out.slip;
  ctl_in->frame_valid = m->ctl_in.frame_valid;
  ctl_in->frame_number = m->ctl_in.frame_number;
  ctl_in->frame_lane = m->ctl_in.frame_lane;
  ctl_in->fe_los = m->fe_out.los;
  ctl_in->tr_locked = m->tr_out.locked;
  ctl_in->tr_track_lost = m->tr_out.track_lost;
  ctl_in->eq_converged = m->eq_out.converged;
  ctl_in->eq_singular = m->eq_out.singular;
  ctl_in->pal_lead_swap = m->pal_out.lead_swap;
  ctl_in->foe_locked = m->foe_out.locked;
  ctl_in->cpe_locked = m->cpe_out.locked;
  ctl_in->cpe_pair_random = m->cpe_out.pair_random;
  ctl_in->dif_overrun = m->dif_out.overrun;
  ctl_in->det_side = m->det_out.data.side;
  ctl_in->shadow = m->ctl_in.shadow;
  ctl_in->link = link;
  ctl_in->cmd = m->ctl_in.cmd;

  /* One-clock tag stage between tr and eq */
  tdr_eq_in_t *eq_in = &m->eq_in;
  memset(eq_in, 0, sizeof(*eq_in));
  eq_in->data = m->tag.data;
  eq_in->erase = m->tag.erase;
  eq_in->side = ctl->side;
  eq_in->pend = pend;
  eq_in->link = link;
  eq_in->clear = ctl->clear;
  eq_in->pol_swap = ctl->pol_swap;
  eq_in->start = ctl->eq_start;
  memcpy(eq_in->phase_x, m->cpe_out.phase_x, sizeof(eq_in->phase_x));
  memcpy(eq_in->phase_y, m->cpe_out.phase_y, sizeof(eq_in->phase_y));
  eq_in->phase_valid = m->cpe_out.phase_valid;
  eq_in->snapshot = m->ctl_in.cmd.snapshot;

  tdr_pal_in_t *pal_in = &m->pal_in;
  pal_in->data = m->eq_out.data;
  pal_in->pend = pend;
  pal_in->link = link;
  pal_in->clear = ctl->clear;
  pal_in->pol_swap = ctl->pol_swap;

  tdr_foe_in_t *foe_in = &m->foe_in;
  foe_in->data = m->pal_out.data;
  foe_in->pend = pend;
  foe_in->link = link;
  foe_in->clear = ctl->clear;
  foe_in->cpe_freq = m->cpe_out.freq;
  foe_in->cpe_freq_valid = m->cpe_out.freq_valid;

  tdr_cpe_in_t *cpe_in = &m->cpe_in;
  cpe_in->data = m->foe_out.data;
  memcpy(cpe_in->ramp_x, m->foe_out.ramp_x, sizeof(cpe_in->ramp_x));
  memcpy(cpe_in->ramp_y, m->foe_out.ramp_y, sizeof(cpe_in->ramp_y));
  cpe_in->pend = pend;
  cpe_in->link = link;
  cpe_in->clear = ctl->clear;

  tdr_det_in_t *det_in = &m->det_in;
  det_in->data = m->cpe_out.data;
  det_in->pend = pend;
  det_in->clear = ctl->clear;

  tdr_dif_in_t *dif_in = &m->dif_in;
  m->turn[m->clock % TDR_CHAIN_TURN_RING] = m->cpe_out.turn;
  dif_in->data = m->det_out.data;
  dif_in->turn = m->turn[(m->clock + TDR_CHAIN_TURN_RING - tdr_det_latency(n)) % TDR_CHAIN_TURN_RING];
  dif_in->pend = pend;
  dif_in->clear = ctl->clear;

  /* The clock edge */
  m->tag = m->tr_out;
  tdr_fe_step(m->fe, fe_in, &m->fe_out);
  tdr_cdc_step(m->cdc, cdc_in, &m->cdc_out);
  tdr_tr_step(m->tr, tr_in, &m->tr_out);
  tdr_eq_step(m->eq, eq_in, &m->eq_out);
  tdr_pal_step(m->pal, pal_in, &m->pal_out);
  tdr_foe_step(m->foe, foe_in, &m->foe_out);
  tdr_cpe_step(m->cpe, cpe_in, &m->cpe_out);
  tdr_det_step(m->det, det_in, &m->det_out);
  tdr_dif_step(m->dif, dif_in, &m->dif_out);
  tdr_ctl_step(m->ctl, ctl_in);
  m->clock++;
  m->cdc_swaps += (uint32_t)m->cdc_out.swap_done;
  m->cdc_saturated += (uint64_t)m->cdc_out.saturated;

  /* Stand-ins rewrite the fresh outputs before anyone reads them */
  if (m->standin.tr != NULL) {
    m->standin.tr(m->standin.context, tr_in, &m->tr_out);
  }
  if (m->standin.eq != NULL) {
    m->standin.eq(m->standin.context, eq_in, &m->eq_out);
  }
  if (m->standin.cpe != NULL) {
    m->standin.cpe(m->standin.context, cpe_in, &m->cpe_out);
  }

  memset(out, 0, sizeof(*out));
  out->axis = m->dif_out.axis;
  for (int k = n; k < TDR_MAX_SYM_PER_CLK; k++) {
    out->axis.tdata[k] = 0;
  }
  out->synth_word = m->tr_out.synth_word;
  out->lo_offset = m->foe_out.lo_offset;
  out->acq = tdr_ctl_output(m->ctl)->acq;
  out->link_up = tdr_ctl_output(m->ctl)->link_up;
  out->sym_count = tdr_ctl_output(m->ctl)->sym_count;
}
