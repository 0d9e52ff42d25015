/* Model of the differential decoder and output stage (tdr_dif) */
#include "tdr_model_int.h"

#define DIF_BACK 3

/* Stored quadrants, y in the frame of the joint turn J */
typedef struct {
  int qx;
  int qy;
  int updater;
} dif_lane_t;

struct tdr_dif {
  int n;
  tdr_gen_track_t track;
  /* Last three lanes of the stream, index 0 the latest */
  dif_lane_t back[DIF_BACK];
  tdr_pipe_t pipe;
  tdr_drop_t drop;
};

typedef struct {
  tdr_axis_beat_t axis;
  int overrun;
  int erased;
} dif_beat_t;

static void dif_clear_state(tdr_dif_t *dif)
{
  for (int i = 0; i < DIF_BACK; i++) {
    dif->back[i].qx = 0;
    dif->back[i].qy = 0;
    dif->back[i].updater = 1;
  }
}

void tdr_dif_reset(tdr_dif_t *dif)
{
  tdr_gen_track_reset(&dif->track);
  dif_clear_state(dif);
  tdr_pipe_clear(&dif->pipe);
  dif->drop.left = 0;
}

tdr_dif_t *tdr_dif_new(int sym_per_clk)
{
  tdr_dif_t *dif = calloc(1, sizeof(*dif));
  dif->n = sym_per_clk;
  tdr_pipe_init(&dif->pipe, sizeof(dif_beat_t), tdr_dif_latency(sym_per_clk) - 1);
  tdr_drop_init(&dif->drop, tdr_dif_latency(sym_per_clk));
  tdr_dif_reset(dif);
  return dif;
}

void tdr_dif_free(tdr_dif_t *dif)
{
  if (dif == NULL) {
    return;
  }
  tdr_pipe_free(&dif->pipe);
  free(dif);
}

static int dif_gray(int d) { return (((d >> 1) ^ d) & 1) | (((d >> 1) & 1) << 1); }

/* Within-quadrant bits (w0, w1) from the magnitude bits, swapped in odd quadrants */
static int dif_inner(int m_re, int m_im, int q)
{
  int w0 = (q & 1) ? m_im : m_re;
  int w1 = (q & 1) ? m_re : m_im;
  return w0 | (w1 << 1);
}

uint8_t tdr_dif_demap(tdr_format_t format, uint8_t label, int rx, int ry)
{
  int qx = (((label >> 1) & 1) << 1) | (((label >> 0) ^ (label >> 1)) & 1);
  int qy = (((label >> 5) & 1) << 1) | (((label >> 4) ^ (label >> 5)) & 1);
  int dx = (qx - rx) & 3;
  int dy = (qy - ry) & 3;
  int inner_x = dif_inner((label >> 2) & 1, (label >> 3) & 1, qx);
  int inner_y = dif_inner((label >> 6) & 1, (label >> 7) & 1, qy);
  switch (format) {
    case TDR_FMT_PM_QPSK:
      return (uint8_t)(dif_gray(dx) | (dif_gray(dy) << 2));
    case TDR_FMT_PM_16QAM:
      return (uint8_t)(dif_gray(dx) | (inner_x << 2) | (dif_gray(dy) << 4) | (inner_y << 6));
    case TDR_FMT_SP_128QAM:
      return (uint8_t)(dif_gray(dx) | (inner_x << 2) | (dif_gray(dy) << 4) | ((inner_y & 1) << 6));
    case TDR_FMT_PS_QPSK: {
      int pol = ((((qy - qx) & 3) >> 1) ^ (((ry - rx) & 3) >> 1)) & 1;
      return (uint8_t)(dif_gray(dx) | (pol << 2));
    }
    case TDR_FMT_PPM_QPSK:
      if (!((label >> 3) & 1)) {
        return 0;
      }
      return (uint8_t)(dif_gray(dx) | (((label >> 2) & 1) << 2) | (dif_gray(dy) << 3) |
                       (((label >> 6) & 1) << 5));
    default:
      return 0;
  }
}

void tdr_dif_step(tdr_dif_t *dif, const tdr_dif_in_t *in, tdr_dif_out_t *out)
{
  int n = dif->n;
  const tdr_dec_beat_t *beat = &in->data;
  const tdr_side_t *side = &beat->side;
  dif_beat_t result;
  memset(&result, 0, sizeof(result));

  tdr_gen_track_step(&dif->track, &in->pend, side->commit_x);

  /* Stream of lanes: the three kept lanes, then this beat */
  dif_lane_t lanes[DIF_BACK + TDR_MAX_SYM_PER_CLK];
  for (int i = 0; i < DIF_BACK; i++) {
    lanes[i] = dif->back[DIF_BACK - 1 - i];
  }
  int up = side->acq == TDR_ACQ_UP;
  for (int k = 0; k < n; k++) {
    tdr_format_t format = tdr_gen_format(&dif->track, k);
    uint8_t label = beat->label[k];
    dif_lane_t *lane = &lanes[DIF_BACK + k];
    int turn = (int)((in->turn >> k) & 1);
    lane->qx = (((label >> 1) & 1) << 1) | (((label >> 0) ^ (label >> 1)) & 1);
    lane->qy = (((((label >> 5) & 1) << 1) | (((label >> 4) ^ (label >> 5)) & 1)) - turn) & 3;
    lane->updater = format != TDR_FMT_PPM_QPSK || ((label >> 3) & 1);

    /* Nearest updater among the three lanes before, else the third */
    const dif_lane_t *ref = &lanes[DIF_BACK + k - 3];
    for (int back = 1; back <= DIF_BACK; back++) {
      if (lanes[DIF_BACK + k - back].updater) {
        ref = &lanes[DIF_BACK + k - back];
        break;
      }
    }

    uint16_t word = tdr_dif_demap(format, label, ref->qx, (ref->qy + turn) & 3);
    if (up) {
      word |= (uint16_t)((beat->reliability[k] & 15) << 8);
    }
    if (side->frame_x.valid && side->frame_x.lane == k) {
      word |= 1u << 12;
    }
    if ((beat->erase >> k) & 1) {
      word |= 1u << 13;
    }
    if (side->commit_x.valid && side->commit_x.lane == k) {
      word |= 1u << 14;
    }
    if (side->slip.valid && side->slip.lane == k) {
      word |= 1u << 15;
    }
    result.axis.tdata[k] = word;
  }

  int overrun = side->slip.valid && side->slip_drop;
  result.axis.tvalid = side->valid;
  result.axis.tuser = (uint8_t)(overrun | ((!up) << 1) |
                                ((side->acq == TDR_ACQ_SEARCH || side->acq == TDR_ACQ_UP) << 2) |
                                ((tdr_gen_format(&dif->track, n - 1) & 7) << 3));
  result.overrun = side->valid && overrun;
  result.erased = side->valid && beat->erase != 0;

  if (side->valid) {
    for (int i = 0; i < DIF_BACK; i++) {
      dif->back[i] = lanes[DIF_BACK + n - 1 - i];
    }
  }

  if (in->clear) {
    dif_clear_state(dif);
  }

  dif_beat_t leaving;
  tdr_pipe_step(&dif->pipe, &result, &leaving);
  memset(out, 0, sizeof(*out));
  out->axis = leaving.axis;
  out->overrun = leaving.overrun;
  out->erased = leaving.erased;
  if (tdr_drop_step(&dif->drop, in->clear)) {
    out->axis.tvalid = 0;
    out->overrun = 0;
    out->erased = 0;
  }
}
