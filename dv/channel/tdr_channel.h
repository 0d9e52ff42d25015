/* Link models for the receiver testbench */
#ifndef TDR_CHANNEL_H
#define TDR_CHANNEL_H

#include <complex.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CHAN_FORMATS 5
#define CHAN_MAX_SYM_PER_CLK 64
#define CHAN_MAX_SAMPLES (2 * CHAN_MAX_SYM_PER_CLK)
#define CHAN_MAX_POL_DELAY 32
#define CHAN_FRAMES 65536

/* Frame header, LSB first: alignment word, frame number, its complement */
#define CHAN_ALIGN_WORD 0x1acffc1du
#define CHAN_HEADER_BITS 64
#define CHAN_ALIGN_TOLERANCE 3

/* Same codes as format_e */
enum {
  CHAN_PM_QPSK = 0,
  CHAN_PM_16QAM = 1,
  CHAN_PS_QPSK = 2,
  CHAN_SP_128QAM = 3,
  CHAN_PPM_QPSK = 4
};

/* Output symbol fields of m_axis_tdata and m_axis_tuser */
#define CHAN_SYM_BITS_MASK 0x00ffu
#define CHAN_SYM_FRAME (1u << 12)
#define CHAN_SYM_ERASED (1u << 13)
#define CHAN_SYM_COMMIT (1u << 14)
#define CHAN_SYM_SLIP (1u << 15)
#define CHAN_USER_OVERRUN (1u << 0)
#define CHAN_USER_NOT_LOCKED (1u << 1)
#define CHAN_USER_SEARCH (1u << 2)
#define CHAN_USER_FORMAT_SHIFT 3

int chan_bits_per_symbol(int format);
int chan_format_supported(int format);

/* Random numbers (xoshiro256**) */
typedef struct {
  uint64_t state[4];
  int has_spare;
  double spare;
} chan_rng_t;

void chan_rng_seed(chan_rng_t *rng, uint64_t seed);
uint64_t chan_rng_next(chan_rng_t *rng);
double chan_rng_uniform(chan_rng_t *rng);
double chan_rng_gauss(chan_rng_t *rng);

/* Transmitter: framed bits, differential encoder, mapper and the y delay */
typedef struct {
  int format;
  uint32_t frame_len;
} chan_gen_t;

typedef struct {
  chan_rng_t rng;
  chan_gen_t gen;
  chan_gen_t next_gen;
  int switch_pending;
  uint16_t switch_frame;
  int pol_delay;

  uint16_t frame_number;
  uint32_t frame_pos;
  uint64_t header;
  int header_left;

  uint64_t index;
  int quadrant[2];
  unsigned pair_bits;
  double complex pair_x[2];
  double complex pair_y[2];

  double complex y_line[CHAN_MAX_POL_DELAY];
  int y_head;

  /* Sent bits by 4D symbol index, for the bit checker */
  uint8_t *history_bits;
  uint8_t *history_format;
  uint64_t history_mask;
  uint64_t frame_start[CHAN_FRAMES];
  uint8_t frame_format[CHAN_FRAMES];
  uint8_t frame_seen[CHAN_FRAMES];
} chan_tx_t;

int chan_tx_init(chan_tx_t *tx, uint64_t seed, int format, uint32_t frame_len, int pol_delay);
void chan_tx_free(chan_tx_t *tx);
int chan_tx_arm(chan_tx_t *tx, uint16_t frame, int format, uint32_t frame_len);
/* One 4D symbol slot on the line: x of symbol k and y of symbol k - D */
void chan_tx_next(chan_tx_t *tx, double complex *x, double complex *y);
int chan_tx_bits(const chan_tx_t *tx, uint64_t index, uint8_t *bits, int *format);
/* Mapper alone, on the encoder references of tx */
void chan_tx_map(chan_tx_t *tx, int format, unsigned bits, double complex *x, double complex *y);
void chan_tx_map_pair(chan_tx_t *tx, unsigned bits, double complex slot_x[2], double complex slot_y[2]);

/* Reference demapper of one 4D symbol, used by the loopback self-test */
typedef struct {
  int quadrant[2];
  int slot;
  double complex first_x;
  double complex first_y;
} chan_rx_ref_t;

uint8_t chan_rx_ref_decide(chan_rx_ref_t *rx, int format, double complex x, double complex y);

/* Line: pulse shaping, impairments, sampling and the ADC */
#define CHAN_PULSE_SPAN 12
#define CHAN_LINE_RING 1024

/*
 * Chromatic dispersion. The accumulated dispersion D*L is given in ps/nm and
 * converted at the symbol rate and wavelength below into k, the group delay
 * in symbols per symbol rate of bandwidth. The fiber is the all-pass
 * exp(j*pi*k*f^2), f in cycles per symbol, so tau(f) = -k*f and a band of
 * B symbol rates spreads by k*B symbols. Equivalently k = -2*pi*beta2*L/T^2.
 */
#define CHAN_SYMBOL_RATE 25.6e9
#define CHAN_WAVELENGTH 1550e-9
#define CHAN_LIGHT_SPEED 299792458.0
#define CHAN_DISPERSION_MAX_SPAN 480

double chan_dispersion_symbols(double ps_nm);
/* beta2*L in units of the symbol period squared */
double chan_dispersion_beta2(double ps_nm);
/* Raised-cosine pulse through the fiber, u symbols from its centre */
double complex chan_dispersed_pulse(double k, double rolloff, double u);
/*
 * Taps of the all-pass exp(j*pi*k*f^2) at two samples per symbol, flat to
 * |f| = pass and tapered to zero at |f| = stop (cycles per symbol). taps
 * holds 2 * half + 1 values, tap half at zero delay: y[n] = sum_m taps[half
 * + m] * x[n - m].
 */
void chan_dispersion_taps(double k, double pass, double stop, int half, double complex *taps);

typedef struct {
  double complex x;
  double complex y;
  double time;
} chan_slot_t;

typedef struct {
  /* Settings, all times and rates normalized to the nominal symbol period */
  double esn0_db;
  int noise_enable;
  double rolloff;
  double carrier_offset;
  double carrier_target;
  double carrier_slew;
  double linewidth;
  double rate_ppm;
  double rate_ramp_ppm;
  double rate_min_ppm;
  double rate_max_ppm;
  double rate_target_ppm;
  double rate_slew_ppm;
  double complex jones[2][2];
  /* Polarization-dependent loss in dB on the y axis after the Jones matrix,
     followed by a rotation of the state of polarization that starts at
     sop_start radians and turns at sop_rate radians per symbol */
  double pdl_db;
  double sop_rate;
  double sop_start;
  /* Loss of the transmitted y field in dB, ahead of the Jones matrix */
  double tx_loss_y_db;
  /* Accumulated chromatic dispersion in ps/nm, around the LO frequency of LO word 0 */
  double dispersion_ps_nm;
  double adc_rms;
  double start_phase;

  /* Synthesizer: sample rate 2 * (1 + (word - center) * step) per symbol,
     applied latency beats after the beat in which the word was read */
  uint32_t synth_center;
  double synth_step;
  int synth_latency;

  /* LO: carrier offset is reduced by word * lo_step cycles per symbol */
  double lo_step;
  int lo_latency;

  /* Injections; los_floor_rms is the ADC noise in LSB while the signal is lost */
  int los;
  double los_floor_rms;
  int rotate_quarters_y;
  double slip_rate;
  int64_t slip_left;

  /* State from rng on. Everything above is a setting and may be copied as a block. */
  chan_rng_t rng;
  chan_tx_t *tx;
  chan_slot_t ring[CHAN_LINE_RING];
  uint64_t slots;
  double next_slot_time;
  double sample_time;
  double carrier_phase;
  double noise_phase;
  double sop_angle;
  double adc_gain;
  uint32_t synth_queue[64];
  int lo_queue[64];
  uint64_t beats;
  double last_sample_period;
  /* Dispersed pulse in use, or none */
  const struct chan_pulse *pulse;
  /* The field of every sample of the last beat ahead of the ADC, x then y */
  double complex field[2][CHAN_MAX_SAMPLES];

  /* Optional record by slot index: the sent pair and the carrier phase at its centre */
  double complex *record_x;
  double complex *record_y;
  double *record_phase;
  uint64_t record_mask;
} chan_line_t;

void chan_line_init(chan_line_t *line, chan_tx_t *tx, uint64_t seed);
void chan_line_random_jones(chan_line_t *line);
void chan_line_set_jones(chan_line_t *line, double theta, double phi);
/* Settings changed after init take effect from the next beat */
void chan_line_update(chan_line_t *line);
void chan_line_slip(chan_line_t *line, int direction, int length);
/* One clock of 2N samples per lane (XI, XQ, YI, YQ), sample 0 earliest */
void chan_line_beat(chan_line_t *line, int sym_per_clk, uint32_t synth_word, int lo_word,
                    int8_t adc[4][CHAN_MAX_SAMPLES]);
double chan_line_rate_ppm(const chan_line_t *line);
/* Keep the last 2^log2_slots slots in the record; 0 on success */
int chan_line_record(chan_line_t *line, int log2_slots);
void chan_line_record_free(chan_line_t *line);

/* FEC framer model and bit checker */
#define CHAN_FRAMER_RING 512
#define CHAN_REPORT_QUEUE 64
#define CHAN_ERROR_LOG 4096

typedef struct {
  uint16_t tdata;
  uint8_t format;
  uint8_t slip_drop;
  uint8_t locked;
  uint64_t cycle;
  int lane;
} chan_out_sym_t;

typedef struct {
  uint64_t due;
  uint16_t frame;
  int lane;
} chan_report_t;

typedef struct {
  int sym_per_clk;
  int report_delay;
  int extra_delay;
  const chan_tx_t *tx;

  chan_out_sym_t ring[CHAN_FRAMER_RING];
  uint64_t pushed;
  uint64_t checked;
  uint64_t candidate;
  int format_now;

  chan_report_t queue[CHAN_REPORT_QUEUE];
  int queue_head;
  int queue_count;

  /* Bit checker: output sequence number to transmitted index */
  int synced;

  /* Results */
  uint64_t frames_found;
  uint64_t reports;
  uint64_t reports_late;
  uint64_t reports_lost;
  uint64_t beats_ignored;
  uint64_t bits;
  uint64_t bit_errors;
  uint64_t symbols;
  uint64_t symbol_errors;
  uint64_t format_mismatches;
  uint64_t frames_tagged;
  uint64_t frames_untagged;
  int last_frame;
  uint64_t last_frame_cycle;
  int last_frame_lane;
  int last_frame_commit;
  int last_commit_frame;
  uint64_t commit_frames;
  uint64_t cur_index;

  /* Output beat and lane of the first symbol errors since the counts were cleared */
  uint64_t error_cycle[CHAN_ERROR_LOG];
  int error_lane[CHAN_ERROR_LOG];
} chan_framer_t;

void chan_framer_init(chan_framer_t *framer, int sym_per_clk, int report_delay, const chan_tx_t *tx);
/* One output beat in clock cycle; never looks at a beat without the search flag */
void chan_framer_beat(chan_framer_t *framer, uint64_t cycle, int valid, const uint16_t *tdata,
                      unsigned tuser);
/* Frame start report to drive in this cycle, 1 if any */
int chan_framer_report(chan_framer_t *framer, uint64_t cycle, uint16_t *frame, int *lane);
/* Clear the bit, symbol and frame counts */
void chan_framer_reset_counts(chan_framer_t *framer);

#ifdef __cplusplus
}
#endif

#endif
