/* FEC framer model and bit checker on the output stream */
#include <string.h>

#include "tdr_channel.h"

void chan_framer_init(chan_framer_t *framer, int sym_per_clk, int report_delay, const chan_tx_t *tx) {
  memset(framer, 0, sizeof(*framer));
  framer->sym_per_clk = sym_per_clk;
  framer->report_delay = report_delay;
  framer->tx = tx;
  framer->last_frame = -1;
  framer->last_commit_frame = -1;
}

void chan_framer_reset_counts(chan_framer_t *framer) {
  framer->bits = 0;
  framer->bit_errors = 0;
  framer->symbols = 0;
  framer->symbol_errors = 0;
  framer->format_mismatches = 0;
}

static void flush(chan_framer_t *framer) {
  framer->candidate = framer->pushed;
  framer->synced = 0;
}

static void schedule(chan_framer_t *framer, uint64_t now, uint64_t beat_cycle, uint16_t frame, int lane) {
  uint64_t due = beat_cycle + (uint64_t)framer->report_delay + (uint64_t)framer->extra_delay;
  if (due <= now) {
    due = now + 1;
    framer->reports_late++;
  }
  if (framer->queue_count == CHAN_REPORT_QUEUE) {
    framer->reports_lost++;
    return;
  }
  int slot = (framer->queue_head + framer->queue_count) % CHAN_REPORT_QUEUE;
  framer->queue[slot].due = due;
  framer->queue[slot].frame = frame;
  framer->queue[slot].lane = lane;
  framer->queue_count++;
}

/* Compare one output symbol with what was sent at the matching index */
static void compare(chan_framer_t *framer, const chan_out_sym_t *sym, int anchored) {
  /* A frame start found on the symbol after a drop already has its index */
  if (sym->slip_drop && !anchored) framer->cur_index++;
  uint64_t index = framer->cur_index++;
  if (!sym->locked || (sym->tdata & CHAN_SYM_ERASED)) return;

  uint8_t sent = 0;
  int format = 0;
  if (chan_tx_bits(framer->tx, index, &sent, &format) != 0) return;
  /* Unused bits must be 0, so the whole byte is compared */
  int count = chan_bits_per_symbol(format);
  unsigned diff = ((unsigned)sym->tdata ^ sent) & CHAN_SYM_BITS_MASK;

  framer->symbols++;
  framer->bits += (uint64_t)count;
  if (format != sym->format) framer->format_mismatches++;
  if (diff != 0 || format != sym->format) {
    if (framer->symbol_errors < CHAN_ERROR_LOG) {
      framer->error_cycle[framer->symbol_errors] = sym->cycle;
      framer->error_lane[framer->symbol_errors] = sym->lane;
    }
    framer->symbol_errors++;
  }
  framer->bit_errors += (uint64_t)__builtin_popcount(diff);
}

/*
 * Header of a frame starting at candidate, if all 64 bits have arrived. A
 * PM-2-PPM-QPSK frame starts on the first slot of a pair, and the six bits of
 * each pair sit on its second slot. A drop after the first slot shifts every
 * later header bit by a symbol, and so does a drop of the frame's first
 * symbol seen from the symbol before it, so both are refused. A drop on the
 * first slot itself removed a symbol before the frame and leaves the header
 * whole.
 */
static int header_at(const chan_framer_t *framer, uint64_t candidate, uint64_t *header) {
  const chan_out_sym_t *first = &framer->ring[candidate % CHAN_FRAMER_RING];
  int step = first->format == CHAN_PPM_QPSK ? 2 : 1;
  int have = 0;
  uint64_t value = 0;
  for (uint64_t seq = candidate + (uint64_t)(step - 1); seq < framer->pushed && have < CHAN_HEADER_BITS;
       seq += (uint64_t)step) {
    const chan_out_sym_t *sym = &framer->ring[seq % CHAN_FRAMER_RING];
    if (sym->format != first->format) return -1;
    if (sym->slip_drop && seq > candidate) return -1;
    if (step == 2 && framer->ring[(seq - 1) % CHAN_FRAMER_RING].slip_drop && seq - 1 > candidate) return -1;
    int count = step * chan_bits_per_symbol(sym->format);
    uint64_t bits = (uint64_t)(sym->tdata & CHAN_SYM_BITS_MASK) & ((1u << count) - 1u);
    if (have + count > CHAN_HEADER_BITS) bits &= (1ull << (CHAN_HEADER_BITS - have)) - 1u;
    value |= bits << have;
    have += count;
  }
  if (have < CHAN_HEADER_BITS) return 0;
  *header = value;
  return 1;
}

static void search(chan_framer_t *framer, uint64_t now) {
  while (framer->candidate < framer->pushed) {
    uint64_t header = 0;
    int status = header_at(framer, framer->candidate, &header);
    if (status == 0) break;

    const chan_out_sym_t *sym = &framer->ring[framer->candidate % CHAN_FRAMER_RING];
    int anchored = 0;
    if (status > 0) {
      uint32_t word = (uint32_t)header;
      uint16_t number = (uint16_t)(header >> 32);
      uint16_t check = (uint16_t)(header >> 48);
      int distance = __builtin_popcount(word ^ CHAN_ALIGN_WORD);
      if (distance <= CHAN_ALIGN_TOLERANCE && number == (uint16_t)~check) {
        framer->frames_found++;
        /* ctl marks frames only once the link is up */
        if (sym->locked && (sym->tdata & CHAN_SYM_FRAME))
          framer->frames_tagged++;
        else if (sym->locked)
          framer->frames_untagged++;
        framer->last_frame = number;
        framer->last_frame_cycle = sym->cycle;
        framer->last_frame_lane = sym->lane;
        framer->last_frame_commit = (sym->tdata & CHAN_SYM_COMMIT) != 0;
        if (framer->last_frame_commit) {
          framer->last_commit_frame = number;
          framer->commit_frames++;
        }
        schedule(framer, now, sym->cycle, number, sym->lane);
        if (framer->tx && framer->tx->frame_seen[number]) {
          framer->synced = 1;
          framer->cur_index = framer->tx->frame_start[number];
          anchored = 1;
        }
      }
    }
    if (framer->synced) compare(framer, sym, anchored);
    framer->candidate++;
  }
}

void chan_framer_beat(chan_framer_t *framer, uint64_t cycle, int valid, const uint16_t *tdata,
                      unsigned tuser) {
  if (!valid) {
    flush(framer);
    return;
  }
  if (!(tuser & CHAN_USER_SEARCH)) {
    framer->beats_ignored++;
    flush(framer);
    return;
  }

  int beat_format = (int)((tuser >> CHAN_USER_FORMAT_SHIFT) & 7u);
  int commit_lane = framer->sym_per_clk;
  for (int lane = 0; lane < framer->sym_per_clk; lane++) {
    if (tdata[lane] & CHAN_SYM_COMMIT) {
      commit_lane = lane;
      break;
    }
  }

  for (int lane = 0; lane < framer->sym_per_clk; lane++) {
    uint16_t value = tdata[lane];
    /* Only an inserted symbol has no transmitted index. The pair that pal
       erases at a drop holds a transmitted x symbol and keeps its place. */
    if ((value & CHAN_SYM_ERASED) && (value & CHAN_SYM_SLIP) && !(tuser & CHAN_USER_OVERRUN)) continue;
    chan_out_sym_t *sym = &framer->ring[framer->pushed % CHAN_FRAMER_RING];
    sym->tdata = value;
    sym->format = (uint8_t)(lane < commit_lane ? framer->format_now : beat_format);
    sym->slip_drop = (tuser & CHAN_USER_OVERRUN) && (value & CHAN_SYM_SLIP);
    sym->locked = !(tuser & CHAN_USER_NOT_LOCKED);
    sym->cycle = cycle;
    sym->lane = lane;
    framer->pushed++;
  }
  framer->format_now = beat_format;
  search(framer, cycle);
}

int chan_framer_report(chan_framer_t *framer, uint64_t cycle, uint16_t *frame, int *lane) {
  if (framer->queue_count == 0) return 0;
  chan_report_t *head = &framer->queue[framer->queue_head];
  if (head->due > cycle) return 0;
  if (head->due < cycle) framer->reports_late++;
  *frame = head->frame;
  *lane = head->lane;
  framer->queue_head = (framer->queue_head + 1) % CHAN_REPORT_QUEUE;
  framer->queue_count--;
  framer->reports++;
  return 1;
}
