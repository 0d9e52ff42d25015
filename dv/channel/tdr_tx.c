/* Transmitters of the link model */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "tdr_channel.h"

#define HISTORY_LOG2 22

/* Gray pair (b1 b0) to quadrant change and back */
static const int gray_to_turns[4] = {0, 1, 3, 2};
static const int turns_to_gray[4] = {0, 1, 3, 2};

/* Data bits per 4D symbol; PM-2-PPM-QPSK sends six per slot pair */
static const int bits_per_symbol[CHAN_FORMATS] = {4, 8, 3, 7, 3};

int chan_bits_per_symbol(int format) {
  if (format < 0 || format >= CHAN_FORMATS) return 0;
  return bits_per_symbol[format];
}

int chan_format_supported(int format) { return format >= 0 && format < CHAN_FORMATS; }

/* xoshiro256** seeded through splitmix64 */
static uint64_t splitmix(uint64_t *value) {
  uint64_t z = (*value += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

void chan_rng_seed(chan_rng_t *rng, uint64_t seed) {
  uint64_t value = seed;
  for (int i = 0; i < 4; i++) rng->state[i] = splitmix(&value);
  rng->has_spare = 0;
  rng->spare = 0.0;
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

uint64_t chan_rng_next(chan_rng_t *rng) {
  uint64_t *s = rng->state;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double chan_rng_uniform(chan_rng_t *rng) {
  return (double)(chan_rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

double chan_rng_gauss(chan_rng_t *rng) {
  if (rng->has_spare) {
    rng->has_spare = 0;
    return rng->spare;
  }
  double u1;
  do {
    u1 = chan_rng_uniform(rng);
  } while (u1 <= 0.0);
  double u2 = chan_rng_uniform(rng);
  double radius = sqrt(-2.0 * log(u1));
  rng->spare = radius * sin(2.0 * M_PI * u2);
  rng->has_spare = 1;
  return radius * cos(2.0 * M_PI * u2);
}

/* Points at unit mean power per polarization (256 * sqrt(2) in the symbol scale) */
static double complex quarter_turns(int quadrant) {
  static const double complex turn[4] = {1.0, I, -1.0, -I};
  return turn[quadrant & 3];
}

static double complex qpsk_point(int quadrant) {
  return quarter_turns(quadrant) * (1.0 + I) * M_SQRT1_2;
}

static double complex qam16_point(int quadrant, unsigned w0, unsigned w1) {
  double b = 1.0 / sqrt(10.0);
  double complex inner = (1.0 + 2.0 * (double)w0) * b + I * (1.0 + 2.0 * (double)w1) * b;
  return quarter_turns(quadrant) * inner;
}

static double complex ppm_point(int quadrant) { return quarter_turns(quadrant) * (1.0 + I); }

static int point_quadrant(double complex value) {
  if (creal(value) >= 0.0) return cimag(value) >= 0.0 ? 0 : 3;
  return cimag(value) >= 0.0 ? 1 : 2;
}

static int frame_len_ok(int format, uint32_t frame_len) {
  if (!chan_format_supported(format)) return 0;
  if (format == CHAN_PPM_QPSK && (frame_len & 1u)) return 0;
  return frame_len * (uint32_t)chan_bits_per_symbol(format) >= 2 * CHAN_HEADER_BITS;
}

int chan_tx_init(chan_tx_t *tx, uint64_t seed, int format, uint32_t frame_len, int pol_delay) {
  memset(tx, 0, sizeof(*tx));
  if (!frame_len_ok(format, frame_len)) return -1;
  if (pol_delay < 0 || pol_delay > CHAN_MAX_POL_DELAY) return -1;

  chan_rng_seed(&tx->rng, seed);
  tx->gen.format = format;
  tx->gen.frame_len = frame_len;
  tx->pol_delay = pol_delay;
  tx->history_mask = (1ull << HISTORY_LOG2) - 1;
  tx->history_bits = calloc(1ull << HISTORY_LOG2, 1);
  tx->history_format = calloc(1ull << HISTORY_LOG2, 1);
  if (!tx->history_bits || !tx->history_format) return -1;

  /* The y line starts on the encoder's reference point */
  for (int i = 0; i < CHAN_MAX_POL_DELAY; i++) tx->y_line[i] = qpsk_point(0);
  return 0;
}

void chan_tx_free(chan_tx_t *tx) {
  free(tx->history_bits);
  free(tx->history_format);
  tx->history_bits = NULL;
  tx->history_format = NULL;
}

int chan_tx_arm(chan_tx_t *tx, uint16_t frame, int format, uint32_t frame_len) {
  if (!frame_len_ok(format, frame_len)) return -1;
  tx->next_gen.format = format;
  tx->next_gen.frame_len = frame_len;
  tx->switch_frame = frame;
  tx->switch_pending = 1;
  return 0;
}

static unsigned next_bits(chan_tx_t *tx, int count) {
  unsigned bits = 0;
  for (int i = 0; i < count; i++) {
    unsigned bit;
    if (tx->header_left > 0) {
      bit = (unsigned)(tx->header & 1u);
      tx->header >>= 1;
      tx->header_left--;
    } else {
      bit = (unsigned)(chan_rng_next(&tx->rng) >> 63);
    }
    bits |= bit << i;
  }
  return bits;
}

static void start_frame(chan_tx_t *tx) {
  if (tx->switch_pending && tx->frame_number == tx->switch_frame) {
    tx->gen = tx->next_gen;
    tx->switch_pending = 0;
  }
  uint16_t number = tx->frame_number;
  tx->header = (uint64_t)CHAN_ALIGN_WORD | ((uint64_t)number << 32) |
               ((uint64_t)(uint16_t)~number << 48);
  tx->header_left = CHAN_HEADER_BITS;
  tx->frame_start[number] = tx->index;
  tx->frame_format[number] = (uint8_t)tx->gen.format;
  tx->frame_seen[number] = 1;
}

static int step_quadrant(int *reference, unsigned pair) {
  *reference = (*reference + gray_to_turns[pair & 3]) & 3;
  return *reference;
}

/* Byte of one 4D symbol to its two points; PM-2-PPM-QPSK is handled per pair */
void chan_tx_map(chan_tx_t *tx, int format, unsigned bits, double complex *x, double complex *y) {
  int *ref = tx->quadrant;
  switch (format) {
    case CHAN_PM_16QAM:
    case CHAN_SP_128QAM: {
      int q_x = step_quadrant(&ref[0], bits);
      int q_y = step_quadrant(&ref[1], bits >> 4);
      unsigned w0_x = (bits >> 2) & 1u;
      unsigned w1_x = (bits >> 3) & 1u;
      unsigned w0_y = (bits >> 6) & 1u;
      unsigned w1_y = (bits >> 7) & 1u;
      if (format == CHAN_SP_128QAM) w1_y = w0_x ^ w1_x ^ w0_y ^ ((unsigned)q_x & 1u) ^ ((unsigned)q_y & 1u);
      *x = qam16_point(q_x, w0_x, w1_x);
      *y = qam16_point(q_y, w0_y, w1_y);
      break;
    }
    case CHAN_PS_QPSK: {
      unsigned p_ref = (((unsigned)(ref[1] - ref[0]) & 3u) >> 1) & 1u;
      int q_x = step_quadrant(&ref[0], bits);
      int q_y = (q_x + 2 * (int)(p_ref ^ ((bits >> 2) & 1u))) & 3;
      ref[1] = q_y;
      *x = qpsk_point(q_x);
      *y = qpsk_point(q_y);
      break;
    }
    case CHAN_PM_QPSK:
    default:
      *x = qpsk_point(step_quadrant(&ref[0], bits));
      *y = qpsk_point(step_quadrant(&ref[1], bits >> 2));
      break;
  }
}

/* Both slots of a PM-2-PPM-QPSK pair from its six bits */
void chan_tx_map_pair(chan_tx_t *tx, unsigned bits, double complex slot_x[2], double complex slot_y[2]) {
  int q_x = step_quadrant(&tx->quadrant[0], bits);
  int q_y = step_quadrant(&tx->quadrant[1], bits >> 3);
  int powered_x = (int)((bits >> 2) & 1u);
  int powered_y = (int)((bits >> 5) & 1u);
  slot_x[0] = slot_x[1] = 0.0;
  slot_y[0] = slot_y[1] = 0.0;
  slot_x[powered_x] = ppm_point(q_x);
  slot_y[powered_y] = ppm_point(q_y);
}

void chan_tx_next(chan_tx_t *tx, double complex *x, double complex *y) {
  if (tx->frame_pos == 0) start_frame(tx);

  int format = tx->gen.format;
  unsigned bits = 0;
  double complex sym_x = 0.0;
  double complex sym_y = 0.0;
  if (format == CHAN_PPM_QPSK) {
    if ((tx->frame_pos & 1u) == 0) {
      tx->pair_bits = next_bits(tx, 2 * chan_bits_per_symbol(format));
      chan_tx_map_pair(tx, tx->pair_bits, tx->pair_x, tx->pair_y);
      sym_x = tx->pair_x[0];
      sym_y = tx->pair_y[0];
    } else {
      bits = tx->pair_bits;
      sym_x = tx->pair_x[1];
      sym_y = tx->pair_y[1];
    }
  } else {
    bits = next_bits(tx, chan_bits_per_symbol(format));
    chan_tx_map(tx, format, bits, &sym_x, &sym_y);
  }

  tx->history_bits[tx->index & tx->history_mask] = (uint8_t)bits;
  tx->history_format[tx->index & tx->history_mask] = (uint8_t)format;
  tx->index++;
  if (++tx->frame_pos >= tx->gen.frame_len) {
    tx->frame_pos = 0;
    tx->frame_number++;
  }

  /* y leaves D symbols late */
  *x = sym_x;
  if (tx->pol_delay == 0) {
    *y = sym_y;
  } else {
    *y = tx->y_line[tx->y_head];
    tx->y_line[tx->y_head] = sym_y;
    tx->y_head = (tx->y_head + 1) % tx->pol_delay;
  }
}

int chan_tx_bits(const chan_tx_t *tx, uint64_t index, uint8_t *bits, int *format) {
  if (index >= tx->index || tx->index - index > tx->history_mask) return -1;
  *bits = tx->history_bits[index & tx->history_mask];
  *format = tx->history_format[index & tx->history_mask];
  return 0;
}

static unsigned level_bit(double value) { return fabs(value) > 2.0 / sqrt(10.0) ? 1u : 0u; }

static unsigned difference(int *reference, int quadrant) {
  unsigned pair = (unsigned)turns_to_gray[(quadrant - *reference) & 3];
  *reference = quadrant;
  return pair;
}

/* Inner bits (w0, w1) of a 16-QAM point */
static unsigned inner_bits(double complex value, int quadrant) {
  unsigned m_re = level_bit(creal(value));
  unsigned m_im = level_bit(cimag(value));
  return (quadrant & 1) ? (m_im | (m_re << 1)) : (m_re | (m_im << 1));
}

/*
 * Hard decisions on one 4D symbol at unit power. PS-QPSK and 128-SP-QAM take
 * the nearest point per polarization, which is enough for a noiseless
 * loopback. A PM-2-PPM-QPSK pair is decided on its second slot.
 */
uint8_t chan_rx_ref_decide(chan_rx_ref_t *rx, int format, double complex x, double complex y) {
  int *ref = rx->quadrant;
  int q_x = point_quadrant(x);
  int q_y = point_quadrant(y);
  unsigned bits = 0;

  if (format != CHAN_PPM_QPSK) rx->slot = 0;
  switch (format) {
    case CHAN_PM_16QAM:
    case CHAN_SP_128QAM: {
      unsigned w_x = inner_bits(x, q_x);
      unsigned w_y = inner_bits(y, q_y);
      bits = difference(&ref[0], q_x) | (w_x << 2) | (difference(&ref[1], q_y) << 4) | (w_y << 6);
      if (format == CHAN_SP_128QAM) bits &= 0x7fu;
      break;
    }
    case CHAN_PS_QPSK: {
      unsigned p_ref = (((unsigned)(ref[1] - ref[0]) & 3u) >> 1) & 1u;
      unsigned p = (((unsigned)(q_y - q_x) & 3u) >> 1) & 1u;
      bits = difference(&ref[0], q_x) | ((p ^ p_ref) << 2);
      ref[1] = q_y;
      break;
    }
    case CHAN_PPM_QPSK:
      if (rx->slot == 0) {
        rx->first_x = x;
        rx->first_y = y;
        rx->slot = 1;
        return 0;
      } else {
        rx->slot = 0;
        unsigned powered_x = cabs(x) > cabs(rx->first_x) ? 1u : 0u;
        unsigned powered_y = cabs(y) > cabs(rx->first_y) ? 1u : 0u;
        int pq_x = point_quadrant(powered_x ? x : rx->first_x);
        int pq_y = point_quadrant(powered_y ? y : rx->first_y);
        bits = difference(&ref[0], pq_x) | (powered_x << 2) | (difference(&ref[1], pq_y) << 3) |
               (powered_y << 5);
      }
      break;
    case CHAN_PM_QPSK:
    default:
      bits = difference(&ref[0], q_x) | (difference(&ref[1], q_y) << 2);
      break;
  }
  return (uint8_t)bits;
}
