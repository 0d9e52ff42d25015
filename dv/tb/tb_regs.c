/* Register map of the testbench, mirrored into the model's control inputs */
#include <stddef.h>
#include <stdio.h>
#include <string.h>

#include "svdpi.h"
#include "tdr_model.h"

enum { ACCESS_RO, ACCESS_RW, ACCESS_W1C, ACCESS_W1P };

/* How a reset value is found */
enum {
  RESET_FIXED,
  RESET_SYM_PER_CLK,
  RESET_LATENCY,
  RESET_PLUS_LOG2_N,
  RESET_MINUS_LOG2_N,
  RESET_VOLATILE,
  /* Reads a coefficient table of cdc, whose reset is the zero-dispersion table */
  RESET_TABLE
};

typedef struct {
  const char *name;
  unsigned addr;
  int access;
  int reset_kind;
  uint32_t reset;
  uint32_t mask;
} tb_reg_t;

static const tb_reg_t regs[] = {
    {"ID", 0x000, ACCESS_RO, RESET_FIXED, 0x54445210u, 0xffffffffu},
    {"PARAM", 0x004, ACCESS_RO, RESET_SYM_PER_CLK, 0, 0xffu},
    {"LATENCY", 0x008, ACCESS_RO, RESET_LATENCY, 0, 0xffffu},
    {"CTRL", 0x010, ACCESS_W1P, RESET_FIXED, 0, 0xfu},
    {"ARM_FRAME", 0x014, ACCESS_RW, RESET_FIXED, 0, 0xffffu},
    {"STATUS", 0x018, ACCESS_RO, RESET_VOLATILE, 0, 0xffu},
    {"FRAME", 0x01c, ACCESS_RO, RESET_VOLATILE, 0, 0xffffffffu},
    {"COMMIT_INDEX_LO", 0x020, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"COMMIT_INDEX_HI", 0x024, ACCESS_RO, RESET_FIXED, 0, 0xffffu},
    {"COMMIT_LANE", 0x028, ACCESS_RO, RESET_FIXED, 0, 0x3fu},
    {"IRQ_STATUS", 0x040, ACCESS_W1C, RESET_VOLATILE, 0, 0x1fffu},
    {"IRQ_ENABLE", 0x044, ACCESS_RW, RESET_FIXED, 0, 0x1fffu},
    {"FORMAT", 0x100, ACCESS_RW, RESET_FIXED, 0, 0x7u},
    {"FRAME_LEN", 0x104, ACCESS_RW, RESET_FIXED, 16384, 0xffffffu},
    {"FE_DC_SHIFT", 0x140, ACCESS_RW, RESET_FIXED, 8, 0xfu},
    {"FE_SKEW_XI", 0x144, ACCESS_RW, RESET_FIXED, 0, 0xffu},
    {"FE_SKEW_XQ", 0x148, ACCESS_RW, RESET_FIXED, 0, 0xffu},
    {"FE_SKEW_YI", 0x14c, ACCESS_RW, RESET_FIXED, 0, 0xffu},
    {"FE_SKEW_YQ", 0x150, ACCESS_RW, RESET_FIXED, 0, 0xffu},
    {"FE_AGC_TARGET", 0x154, ACCESS_RW, RESET_FIXED, 16384, 0xffffu},
    {"FE_AGC_SHIFT", 0x158, ACCESS_RW, RESET_FIXED, 9, 0xfu},
    {"FE_LOS_THRESHOLD", 0x15c, ACCESS_RW, RESET_FIXED, 16, 0xffffu},
    {"FE_LOS_HOLD", 0x160, ACCESS_RW, RESET_FIXED, 256, 0xffffu},
    {"TR_KP_SHIFT", 0x180, ACCESS_RW, RESET_FIXED, 2, 0x1fu},
    {"TR_KI_SHIFT", 0x184, ACCESS_RW, RESET_PLUS_LOG2_N, 4, 0x1fu},
    {"TR_KC_SHIFT", 0x188, ACCESS_RW, RESET_PLUS_LOG2_N, 3, 0x1fu},
    {"TR_PRESET_ENABLE", 0x18c, ACCESS_RW, RESET_FIXED, 1, 0x1u},
    {"EQ_MU_SHIFT", 0x1c0, ACCESS_RW, RESET_FIXED, 7, 0xfu},
    {"EQ_BLOCK_LOG2", 0x1c4, ACCESS_RW, RESET_FIXED, 2, 0xfu},
    {"EQ_RADIUS", 0x1c8, ACCESS_RW, RESET_FIXED, 32768, 0xffffu},
    {"EQ_CONVERGE_THRESHOLD", 0x1cc, ACCESS_RW, RESET_FIXED, 14336, 0xffffu},
    {"PAL_PPM_HOLD", 0x200, ACCESS_RW, RESET_FIXED, 256, 0xffffu},
    {"FOE_BLOCK_LOG2", 0x240, ACCESS_RW, RESET_MINUS_LOG2_N, 11, 0xfu},
    {"FOE_LO_ENABLE", 0x244, ACCESS_RW, RESET_FIXED, 0, 0x1u},
    {"FOE_LO_SHIFT", 0x248, ACCESS_RW, RESET_FIXED, 8, 0xfu},
    {"FOE_LO_SLEW", 0x24c, ACCESS_RW, RESET_FIXED, 0, 0xffffu},
    {"CPE_WINDOW", 0x280, ACCESS_RW, RESET_FIXED, 32, 0x1ffu},
    {"CPE_WINDOW_FINE", 0x284, ACCESS_RW, RESET_FIXED, 64, 0x1ffu},
    {"CPE_SLIP_THRESHOLD", 0x288, ACCESS_RW, RESET_FIXED, 6144, 0xffffu},
    {"LINK_POL_DELAY", 0x2c0, ACCESS_RW, RESET_FIXED, 0, 0x3fu},
    {"LINK_REPORT_DELAY", 0x2c4, ACCESS_RW, RESET_FIXED, 16, 0xffffu},
    {"LINK_FLIP_TIMEOUT", 0x2c8, ACCESS_RW, RESET_FIXED, 65536, 0xffffffu},
    {"CDC_CTRL", 0x300, ACCESS_W1P, RESET_FIXED, 0, 0x1u},
    {"CDC_STATUS", 0x304, ACCESS_W1C, RESET_FIXED, 0, 0x3u},
    {"CDC_INDEX", 0x308, ACCESS_RW, RESET_FIXED, 0, 0x1ffu},
    {"CDC_COEF", 0x30c, ACCESS_RW, RESET_TABLE, 0, 0xffffffffu},
    {"CDC_SWAP_COUNT", 0x310, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_SLIP_DROP", 0x400, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_SLIP_INSERT", 0x404, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_CPE_SLIP_X", 0x408, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_CPE_SLIP_Y", 0x40c, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_EQ_SINGULAR", 0x410, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_PPM_FIX", 0x414, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_LEAD_SWAP", 0x418, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_OVERRUN", 0x41c, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_ERASED", 0x420, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_REPORT", 0x424, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_REPORT_MISMATCH", 0x428, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_ASSIGN_FLIP", 0x42c, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_ARM_REFUSED", 0x430, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_ARM_LATE", 0x434, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_ARM_CANCELLED", 0x438, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_COMMIT", 0x43c, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_CDC_SATURATED", 0x440, ACCESS_RO, RESET_FIXED, 0, 0xffffffffu},
    {"CNT_CLEAR", 0x4fc, ACCESS_W1P, RESET_FIXED, 0, 0x1u},
    {"EVM_CTRL", 0x500, ACCESS_RW, RESET_FIXED, 0, 0x1u},
    {"EVM_BEATS", 0x504, ACCESS_RW, RESET_FIXED, 1024, 0xffffu},
    {"EVM_SEQ", 0x508, ACCESS_RO, RESET_VOLATILE, 0, 0xffffffffu},
    {"EVM_ERROR_X_LO", 0x510, ACCESS_RO, RESET_VOLATILE, 0, 0xffffffffu},
    {"EVM_ERROR_X_HI", 0x514, ACCESS_RO, RESET_VOLATILE, 0, 0xffffu},
    {"EVM_REF_X_LO", 0x518, ACCESS_RO, RESET_VOLATILE, 0, 0xffffffffu},
    {"EVM_REF_X_HI", 0x51c, ACCESS_RO, RESET_VOLATILE, 0, 0xffffu},
    {"EVM_ERROR_Y_LO", 0x520, ACCESS_RO, RESET_VOLATILE, 0, 0xffffffffu},
    {"EVM_ERROR_Y_HI", 0x524, ACCESS_RO, RESET_VOLATILE, 0, 0xffffu},
    {"EVM_REF_Y_LO", 0x528, ACCESS_RO, RESET_VOLATILE, 0, 0xffffffffu},
    {"EVM_REF_Y_HI", 0x52c, ACCESS_RO, RESET_VOLATILE, 0, 0xffffu},
    {"FREQ", 0x540, ACCESS_RO, RESET_VOLATILE, 0, 0xffffffffu},
    {"SYNTH_WORD", 0x544, ACCESS_RO, RESET_VOLATILE, 0, 0xffffffu},
    {"TIMING_ERROR", 0x548, ACCESS_RO, RESET_VOLATILE, 0, 0xffffffffu},
    {"FE_POWER", 0x54c, ACCESS_RO, RESET_VOLATILE, 0, 0xffffu},
    {"FE_GAIN_XI", 0x550, ACCESS_RO, RESET_VOLATILE, 0, 0xffffu},
    {"FE_GAIN_YI", 0x554, ACCESS_RO, RESET_VOLATILE, 0, 0xffffu},
    {"UNIT_STATUS", 0x558, ACCESS_RO, RESET_VOLATILE, 0, 0x3fu},
    {"SYM_COUNT_LO", 0x560, ACCESS_RO, RESET_VOLATILE, 0, 0xffffffffu},
    {"SYM_COUNT_HI", 0x564, ACCESS_RO, RESET_VOLATILE, 0, 0xffffu},
    {"FE_GAIN_XQ", 0x568, ACCESS_RO, RESET_VOLATILE, 0, 0xffffu},
    {"FE_GAIN_YQ", 0x56c, ACCESS_RO, RESET_VOLATILE, 0, 0xffffu},
    {"TR_PHASE", 0x570, ACCESS_RO, RESET_VOLATILE, 0, 0xffffffffu},
    {"TR_PHASE_INDEX_LO", 0x574, ACCESS_RO, RESET_VOLATILE, 0, 0xffffffffu},
    {"TR_PHASE_INDEX_HI", 0x578, ACCESS_RO, RESET_VOLATILE, 0, 0xffffu},
    {"TR_LOCK_INDEX_LO", 0x580, ACCESS_RO, RESET_VOLATILE, 0, 0xffffffffu},
    {"TR_LOCK_INDEX_HI", 0x584, ACCESS_RO, RESET_VOLATILE, 0, 0xffffu},
    {"TAP_CTRL", 0x6f0, ACCESS_W1P, RESET_FIXED, 0, 0x1u},
    {"TAP_STATUS", 0x6f4, ACCESS_RO, RESET_VOLATILE, 0, 0x3u},
    {"CAPTURE_CTRL", 0x700, ACCESS_W1P, RESET_FIXED, 0, 0x3u},
    {"CAPTURE_CONFIG", 0x704, ACCESS_RW, RESET_FIXED, 0x20, 0x71u},
    {"CAPTURE_INDEX_LO", 0x708, ACCESS_RW, RESET_FIXED, 0, 0xffffffffu},
    {"CAPTURE_INDEX_HI", 0x70c, ACCESS_RW, RESET_FIXED, 0, 0xffffu},
    {"CAPTURE_STATUS", 0x710, ACCESS_RO, RESET_FIXED, 0, 0x33u},
};

#define REG_COUNT ((int)(sizeof(regs) / sizeof(regs[0])))
#define TAP_BASE 0x600u
#define TAP_WORDS (TDR_FILTERS * TDR_TAPS)
#define CAPTURE_BASE 0x8000u
#define CAPTURE_WORDS 4096u

/* Entry 0 of the zero-dispersion table, {IM, RE} = {0, 1.0} */
#define TDR_CDC_COEF_ONE_WORD 0x00004000u
#define CDC_INDEX_MASK 0xffu
#define CDC_STANDBY_BIT 0x100u

/* Values the testbench last wrote, by table row */
static uint32_t value[REG_COUNT];
static int sym_per_clk = 8;

/* Reaches the model's shadow, link and command inputs (tb_link.c) */
int tb_model_shadow(const char *name, long long field);
void tb_model_command(int arm, int arm_frame, int disarm, int load_now, int soft_restart);

/* cdc's table port and events in the model (tb_link.c) */
void tb_model_cdc_request(int write, int swap, int read_standby, int index, int re, int im);
uint32_t tb_model_cdc_entry(int standby, int bin);
void tb_model_cdc_clear_done(void);
void tb_model_cdc_clear_saturated(void);

/* Read data of the last CDC_COEF read, as the model's table held it */
static uint32_t coef_read;

/* Tap snapshot request (tb_readouts.c) and the interrupt mirror below */
void tb_tap_snapshot_write(void);
static void irq_write(const char *name, uint32_t written, uint32_t value);

static int find_addr(unsigned addr) {
  for (int i = 0; i < REG_COUNT; i++)
    if (regs[i].addr == (addr & 0xfffcu)) return i;
  return -1;
}

static uint32_t reset_of(int row) {
  switch (regs[row].reset_kind) {
    case RESET_TABLE: return TDR_CDC_COEF_ONE_WORD;
    case RESET_SYM_PER_CLK: return (uint32_t)sym_per_clk;
    case RESET_LATENCY: return (uint32_t)tdr_total_latency(sym_per_clk);
    case RESET_PLUS_LOG2_N: return regs[row].reset + (uint32_t)__builtin_ctz((unsigned)sym_per_clk);
    case RESET_MINUS_LOG2_N: return regs[row].reset - (uint32_t)__builtin_ctz((unsigned)sym_per_clk);
    default: return regs[row].reset;
  }
}

void tb_irq_reset(void);

void tb_regs_reset(int symbols_per_clock) {
  sym_per_clk = symbols_per_clock;
  for (int i = 0; i < REG_COUNT; i++) value[i] = reset_of(i);
  coef_read = TDR_CDC_COEF_ONE_WORD;
  tb_irq_reset();
}

int tb_reg_count(void) { return REG_COUNT; }

/* Row of a register by name, or -1 */
int tb_reg_find(const char *name) {
  for (int i = 0; i < REG_COUNT; i++)
    if (!strcmp(regs[i].name, name)) return i;
  return -1;
}

/* Address of a register by name, or -1 */
int tb_reg_addr(const char *name) {
  for (int i = 0; i < REG_COUNT; i++)
    if (!strcmp(regs[i].name, name)) return (int)regs[i].addr;
  fprintf(stderr, "tb_reg_addr: no register %s\n", name);
  return -1;
}

/* Row of the table for the register test: name, address, access, reset, mask, volatile */
void tb_reg_row(int row, const char **name, int *addr, int *access, int *reset, int *mask, int *is_volatile) {
  *name = regs[row].name;
  *addr = (int)regs[row].addr;
  *access = regs[row].access;
  *reset = (int)reset_of(row);
  *mask = (int)regs[row].mask;
  *is_volatile = regs[row].reset_kind == RESET_VOLATILE;
}

/*
 * 0 for a register whose access does more than store or return its value
 * (CDC_COEF moves CDC_INDEX and reads a table), which the loops over the
 * whole map leave to the tests of its own
 */
int tb_reg_plain(int row) { return regs[row].reset_kind != RESET_TABLE; }

/* CDC_INDEX after a CDC_COEF access: INDEX steps modulo 256, STANDBY stays */
static void coef_step(void) {
  int row = find_addr(0x308);
  value[row] = (value[row] & CDC_STANDBY_BIT) | ((value[row] + 1u) & CDC_INDEX_MASK);
}

/*
 * Start of a transfer, called before the model steps its first access
 * clock, in which csr hands a CDC_COEF read and a CDC_CTRL.SWAP to cdc. A
 * CDC_COEF read returns the entry at INDEX of the table that STANDBY
 * selects, as the table stands in that clock. Returns the predicted read
 * data of a CDC_COEF read, or -1.
 */
long long tb_reg_first(int write, int addr, int data, int strobe) {
  int row = find_addr((unsigned)addr);
  if (row < 0) return -1;
  if (write) {
    if (!strcmp(regs[row].name, "CDC_CTRL") && (strobe & 1) && (data & 1)) tb_model_cdc_request(0, 1, 0, 0, 0, 0);
    return -1;
  }
  if (regs[row].reset_kind != RESET_TABLE) return -1;
  uint32_t index = value[find_addr(0x308)];
  int standby = (index & CDC_STANDBY_BIT) != 0;
  tb_model_cdc_request(0, 0, standby, (int)(index & CDC_INDEX_MASK), 0, 0);
  coef_read = tb_model_cdc_entry(standby, (int)(index & CDC_INDEX_MASK));
  return coef_read;
}

/* INDEX moves on at the edge that ends the second access clock of a CDC_COEF read */
void tb_reg_read_done(int addr) {
  int row = find_addr((unsigned)addr);
  if (row >= 0 && regs[row].reset_kind == RESET_TABLE) coef_step();
}

/*
 * PSLVERR that the map predicts for an access. A read of the capture data
 * window depends on the capture state, which only the test knows, so it is
 * predicted as an error here and the capture test checks it itself.
 */
int tb_reg_error(int write, int addr) {
  unsigned a = (unsigned)addr & 0xfffcu;
  if (a >= TAP_BASE && a < TAP_BASE + 4u * TAP_WORDS) return write;
  if (a >= CAPTURE_BASE && a < CAPTURE_BASE + 4u * CAPTURE_WORDS) return 1;
  int row = find_addr(a);
  if (row < 0) return 1;
  return write && regs[row].access == ACCESS_RO;
}

/*
 * Read value that the map predicts, or -1 when only the design knows it
 * (status, counters after traffic, readouts).
 */
long long tb_reg_expect(int addr) {
  int row = find_addr((unsigned)addr);
  if (row < 0) return -1;
  if (regs[row].reset_kind == RESET_TABLE) return coef_read;
  switch (regs[row].access) {
    case ACCESS_RW: return value[row];
    case ACCESS_W1P: return 0;
    default: break;
  }
  if (regs[row].reset_kind == RESET_VOLATILE) return -1;
  if (!strncmp(regs[row].name, "CNT_", 4) || !strncmp(regs[row].name, "COMMIT_", 7)) return -1;
  return reset_of(row);
}

static uint32_t byte_mask(int strobe) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++)
    if (strobe & (1 << i)) mask |= 0xffu << (8 * i);
  return mask;
}

/* Fields of the shadow and link sets, by register name */
static void mirror_field(const char *name, uint32_t field) {
  static const struct {
    const char *reg;
    const char *field;
  } map[] = {
      {"FORMAT", "format"},
      {"FRAME_LEN", "frame_len"},
      {"FE_DC_SHIFT", "fe.dc_shift"},
      {"FE_SKEW_XI", "fe.skew_xi"},
      {"FE_SKEW_XQ", "fe.skew_xq"},
      {"FE_SKEW_YI", "fe.skew_yi"},
      {"FE_SKEW_YQ", "fe.skew_yq"},
      {"FE_AGC_TARGET", "fe.agc_target"},
      {"FE_AGC_SHIFT", "fe.agc_shift"},
      {"FE_LOS_THRESHOLD", "fe.los_threshold"},
      {"FE_LOS_HOLD", "fe.los_hold"},
      {"TR_KP_SHIFT", "tr.kp_shift"},
      {"TR_KI_SHIFT", "tr.ki_shift"},
      {"TR_KC_SHIFT", "tr.kc_shift"},
      {"TR_PRESET_ENABLE", "tr.preset_enable"},
      {"EQ_MU_SHIFT", "eq.mu_shift"},
      {"EQ_BLOCK_LOG2", "eq.block_log2"},
      {"EQ_RADIUS", "eq.radius"},
      {"EQ_CONVERGE_THRESHOLD", "eq.converge_threshold"},
      {"PAL_PPM_HOLD", "pal.ppm_hold"},
      {"FOE_BLOCK_LOG2", "foe.block_log2"},
      {"FOE_LO_ENABLE", "foe.lo_enable"},
      {"FOE_LO_SHIFT", "foe.lo_shift"},
      {"FOE_LO_SLEW", "foe.lo_slew"},
      {"CPE_WINDOW", "cpe.window"},
      {"CPE_WINDOW_FINE", "cpe.window_fine"},
      {"CPE_SLIP_THRESHOLD", "cpe.slip_threshold"},
      {"LINK_POL_DELAY", "pol_delay"},
      {"LINK_REPORT_DELAY", "report_delay"},
      {"LINK_FLIP_TIMEOUT", "flip_timeout"},
  };
  for (size_t i = 0; i < sizeof(map) / sizeof(map[0]); i++) {
    if (strcmp(map[i].reg, name)) continue;
    long long signed_field = (long long)field;
    if (!strncmp(name, "FE_SKEW_", 8)) signed_field = (int8_t)(uint8_t)field;
    tb_model_shadow(map[i].field, signed_field);
    return;
  }
}

/*
 * D must be 0 or 8 to 32. csr judges the whole word that the write would
 * leave, bits above the field included, and refuses it with PSLVERR.
 */
static int legal_word(int row, uint32_t word) {
  if (!strcmp(regs[row].name, "LINK_POL_DELAY")) return word == 0 || (word >= 8 && word <= 32);
  return 1;
}

/*
 * A completed write, in the clock that it reaches ctl (the second access
 * clock). Returns the PSLVERR the map predicts.
 */
int tb_reg_write(int addr, int data, int strobe) {
  if (tb_reg_error(1, addr)) return 1;
  int row = find_addr((unsigned)addr);
  if (row < 0) return 0;
  uint32_t lanes = byte_mask(strobe) & regs[row].mask;
  uint32_t written = (uint32_t)data & lanes;
  uint32_t word = (value[row] & ~byte_mask(strobe)) | ((uint32_t)data & byte_mask(strobe));

  switch (regs[row].access) {
    case ACCESS_RW:
      if (!legal_word(row, word)) return 1;
      if (regs[row].reset_kind == RESET_TABLE) {
        /* Unstrobed bytes keep the standby entry, and every write moves INDEX on */
        uint32_t index = value[find_addr(0x308)] & CDC_INDEX_MASK;
        uint32_t entry = tb_model_cdc_entry(1, (int)index);
        entry = (entry & ~byte_mask(strobe)) | ((uint32_t)data & byte_mask(strobe));
        tb_model_cdc_request(1, 0, 0, (int)index, (int16_t)(entry & 0xffffu), (int16_t)(entry >> 16));
        value[row] = entry;
        coef_step();
        break;
      }
      value[row] = (value[row] & ~lanes) | written;
      mirror_field(regs[row].name, value[row]);
      irq_write(regs[row].name, written, value[row]);
      break;
    case ACCESS_W1P:
      if (!strcmp(regs[row].name, "CNT_CLEAR") && (written & 1)) tb_model_cdc_clear_saturated();
      if (!strcmp(regs[row].name, "CTRL") && written) {
        int arm_row = find_addr(0x014);
        tb_model_command((written >> 0) & 1, (int)value[arm_row], (written >> 1) & 1, (written >> 2) & 1,
                         (written >> 3) & 1);
      }
      if (!strcmp(regs[row].name, "TAP_CTRL") && (written & 1)) tb_tap_snapshot_write();
      break;
    case ACCESS_W1C:
      if (!strcmp(regs[row].name, "CDC_STATUS") && (written & 2)) tb_model_cdc_clear_done();
      irq_write(regs[row].name, written, value[row]);
      break;
    default:
      break;
  }
  return 0;
}

/*
 * Interrupt mirror. Each cause is set by its event in ctl_status (a pulse, or
 * the rise or fall of a level), visible in the clock after the event. A W1C
 * write clears at the edge that ends its first access clock, and an event in
 * that same clock keeps the bit set. irq_o is the OR of the enabled bits.
 */
enum { EVENT_PULSE, EVENT_RISE, EVENT_FALL };

/* How the test raises each cause (test_monitors.svh) */
enum {
  TRIGGER_ARM_REFUSED,
  TRIGGER_ARM_LATE,
  TRIGGER_LOAD_NOW,
  TRIGGER_REPORTS,
  TRIGGER_COMMIT,
  TRIGGER_LOSS,
  TRIGGER_FLIP,
  TRIGGER_DROP,
  TRIGGER_TRACK
};

typedef struct {
  int bit;
  const char *name;
  int kind;
  size_t field;
  int trigger;
  /* The event is judged in the clock that a CTRL write reaches ctl, so no
     later transfer on the bus can clear in the clock of the event */
  int bus_locked;
} irq_cause_t;

static const irq_cause_t irq_causes[] = {
    {0, "ARM_REFUSED", EVENT_PULSE, offsetof(tdr_model_status_t, arm_refused), TRIGGER_ARM_REFUSED, 1},
    {1, "ARM_LATE", EVENT_PULSE, offsetof(tdr_model_status_t, arm_late), TRIGGER_ARM_LATE, 1},
    {2, "ARM_CANCELLED", EVENT_PULSE, offsetof(tdr_model_status_t, arm_cancelled), TRIGGER_REPORTS, 0},
    {3, "COMMITTED", EVENT_PULSE, offsetof(tdr_model_status_t, committed), TRIGGER_COMMIT, 0},
    {4, "COMMIT_DONE", EVENT_PULSE, offsetof(tdr_model_status_t, commit_done), TRIGGER_COMMIT, 0},
    {5, "LOAD_DONE", EVENT_PULSE, offsetof(tdr_model_status_t, load_done), TRIGGER_LOAD_NOW, 1},
    {6, "LINK_UP", EVENT_RISE, offsetof(tdr_model_status_t, link_up), TRIGGER_LOSS, 0},
    {7, "LINK_DOWN", EVENT_FALL, offsetof(tdr_model_status_t, link_up), TRIGGER_LOSS, 0},
    {8, "LOS", EVENT_RISE, offsetof(tdr_model_status_t, los), TRIGGER_LOSS, 0},
    {9, "REPORT_MISMATCH", EVENT_PULSE, offsetof(tdr_model_status_t, report_mismatch), TRIGGER_REPORTS, 0},
    {10, "ASSIGN_FLIP", EVENT_PULSE, offsetof(tdr_model_status_t, assign_flip), TRIGGER_FLIP, 0},
    {11, "OVERRUN", EVENT_PULSE, offsetof(tdr_model_status_t, overrun), TRIGGER_DROP, 0},
    {12, "TRACK_LOST", EVENT_RISE, offsetof(tdr_model_status_t, track_lost), TRIGGER_TRACK, 0},
};

#define IRQ_CAUSES ((int)(sizeof(irq_causes) / sizeof(irq_causes[0])))
#define IRQ_HISTORY 64

typedef struct {
  uint32_t status;
  uint32_t enable;
  /* Events of the last clock, and clears written for it */
  uint32_t events;
  uint32_t clears;
  tdr_model_status_t last;
  long long cycle[IRQ_HISTORY];
  uint32_t held[IRQ_HISTORY];
  uint32_t enabled[IRQ_HISTORY];
  /* Per cause: events, clears of a set bit with no event, events that met a
     clear, and those of them that met it while the bit was set */
  long set_count[32];
  long clear_count[32];
  long meet_count[32];
  long again_count[32];
} irq_mirror_t;

static irq_mirror_t irq;

void tb_irq_reset(void) {
  memset(&irq, 0, sizeof(irq));
  for (int i = 0; i < IRQ_HISTORY; i++) irq.cycle[i] = -1;
}

static int status_field(const tdr_model_status_t *status, size_t field) {
  return *(const int *)((const char *)status + field);
}

static uint32_t events_between(const tdr_model_status_t *status, const tdr_model_status_t *last) {
  uint32_t events = 0;
  for (int i = 0; i < IRQ_CAUSES; i++) {
    int now = status_field(status, irq_causes[i].field);
    int was = status_field(last, irq_causes[i].field);
    int event = irq_causes[i].kind == EVENT_PULSE ? now != 0
                : irq_causes[i].kind == EVENT_RISE ? now && !was
                                                   : !now && was;
    if (event) events |= 1u << irq_causes[i].bit;
  }
  return events;
}

/*
 * Called for clock cycle before the model steps it, with ctl_status as it
 * is in that clock. The status register of this clock follows from the
 * events and clears of the clock before.
 */
void tb_irq_clock(long long cycle, const tdr_model_status_t *status) {
  uint32_t before = irq.status;
  for (int i = 0; i < IRQ_CAUSES; i++) {
    uint32_t bit = 1u << irq_causes[i].bit;
    if (irq.events & bit) irq.set_count[irq_causes[i].bit]++;
    if ((irq.events & bit) && (irq.clears & bit)) irq.meet_count[irq_causes[i].bit]++;
    if ((before & bit) && (irq.events & bit) && (irq.clears & bit)) irq.again_count[irq_causes[i].bit]++;
    if ((before & bit) && (irq.clears & bit) && !(irq.events & bit)) irq.clear_count[irq_causes[i].bit]++;
  }
  irq.status = (before & ~irq.clears) | irq.events;
  irq.clears = 0;
  int at = (int)(cycle % IRQ_HISTORY);
  irq.cycle[at] = cycle;
  irq.held[at] = irq.status;
  irq.enabled[at] = irq.enable;

  irq.events = events_between(status, &irq.last);
  irq.last = *status;
}

/* IRQ_STATUS in a clock, or -1 if the mirror has no record of it */
long long tb_irq_status_at(long long cycle) {
  int at = (int)(cycle % IRQ_HISTORY);
  return cycle >= 0 && irq.cycle[at] == cycle ? (long long)irq.held[at] : -1;
}

/* irq_o in a clock, or -1 */
int tb_irq_expected(long long cycle) {
  int at = (int)(cycle % IRQ_HISTORY);
  if (cycle < 0 || irq.cycle[at] != cycle) return -1;
  return (irq.held[at] & irq.enabled[at]) != 0;
}

int tb_irq_cause_count(void) { return IRQ_CAUSES; }

void tb_irq_cause(int row, const char **name, int *bit, int *trigger, int *bus_locked) {
  *name = irq_causes[row].name;
  *bit = irq_causes[row].bit;
  *trigger = irq_causes[row].trigger;
  *bus_locked = irq_causes[row].bus_locked;
}

/*
 * Events, clears of a set bit, events met by a clear, and events met by a
 * clear of the set bit, so far for a bit
 */
long long tb_irq_tally(int bit, int which) {
  if (bit < 0 || bit >= 32) return -1;
  switch (which) {
    case 0: return irq.set_count[bit];
    case 1: return irq.clear_count[bit];
    case 2: return irq.meet_count[bit];
    default: return irq.again_count[bit];
  }
}

const tdr_model_t *tb_link_model(void);

/*
 * Causes that the model raises in the next clock, and IRQ_STATUS as that
 * clock will hold it unless a clear acts now. ctl's status of the next clock
 * is a register of the model stepped this clock, so the testbench learns of
 * an event one clock ahead, in time for a transfer's setup clock.
 */
int tb_irq_upcoming(void) {
  const tdr_model_t *model = tb_link_model();
  if (!model) return 0;
  tdr_model_status_t next;
  tdr_model_status(model, &next);
  return (int)events_between(&next, &irq.last);
}

int tb_irq_next_status(void) { return (int)((irq.status & ~irq.clears) | irq.events); }

/* IRQ_STATUS and IRQ_ENABLE writes act at the edge that ends the first access clock */
static void irq_write(const char *name, uint32_t written, uint32_t value) {
  if (!strcmp(name, "IRQ_STATUS")) irq.clears |= written;
  if (!strcmp(name, "IRQ_ENABLE")) irq.enable = value;
}
