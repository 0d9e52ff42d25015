// Fourth power of each symbol, with the format's symbol selection
//
// The square is formed twice with rounding back to 12 bits, so a PM-QPSK point
// of the nominal scale gives a fourth power of magnitude 256. The symbol power
// picks the QPSK-like rings of the 16-point formats and the powered PPM slot,
// and an unselected or masked symbol gives zero. The middle-ring flag leaves
// with the fourth power, whatever the selection.
module tdr_cpe_fourth
  import tdr_pkg::*;
#(
    parameter int LANES = 8,
    // 1 registers the inputs before the squares, for a caller that drives them
    // from across a module border
    parameter bit INPUT_REGISTER = 1'b0,
    // 0 leaves the output register to a caller that registers its input
    parameter bit OUTPUT_REGISTER = 1'b1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  sym_t    [LANES-1:0] data_i,
    input  format_e [LANES-1:0] format_i,
    input  logic    [LANES-1:0] keep_i,
    output sym_t    [LANES-1:0] power4_o,
    output logic    [LANES-1:0] middle_o
);

  `include "tdr_assert.svh"

  localparam int SQUARE_W = 2 * SYM_W;
  localparam int POWER_W = SQUARE_W + 1;
  localparam int FIRST_SHIFT = 9;
  localparam int SECOND_SHIFT = 8;
  localparam logic [POWER_W-1:0] RING_INNER = 78643;
  localparam logic [POWER_W-1:0] RING_OUTER = 183501;
  localparam logic [POWER_W-1:0] SLOT_POWERED = 131072;

  typedef struct packed {
    logic signed [SQUARE_W-1:0] re_re;
    logic signed [SQUARE_W-1:0] im_im;
    logic signed [SQUARE_W-1:0] re_im;
  } square_t;

  function automatic logic signed [SYM_W-1:0] round_saturate(logic signed [POWER_W-1:0] value,
                                                             int shift);
    logic signed [POWER_W-1:0] shifted;
    shifted = (value + (POWER_W'(1) <<< (shift - 1))) >>> shift;
    if (shifted > POWER_W'((1 << (SYM_W - 1)) - 1)) begin
      return SYM_W'((1 << (SYM_W - 1)) - 1);
    end else if (shifted < -POWER_W'(1 << (SYM_W - 1))) begin
      return SYM_W'(-(1 << (SYM_W - 1)));
    end
    return shifted[SYM_W-1:0];
  endfunction

  function automatic logic selected(format_e format, logic [POWER_W-1:0] power);
    unique case (format)
      FMT_PM_16QAM, FMT_SP_128QAM: return power < RING_INNER || power > RING_OUTER;
      FMT_PPM_QPSK: return power > SLOT_POWERED;
      default: return 1'b1;
    endcase
  endfunction

  sym_t    [LANES-1:0] data;
  format_e [LANES-1:0] format;
  logic    [LANES-1:0] keep;
  square_t [LANES-1:0] first_d;
  square_t [LANES-1:0] first_q;
  format_e [LANES-1:0] format_q;
  logic    [LANES-1:0] keep_q;
  sym_t    [LANES-1:0] square_d;
  sym_t    [LANES-1:0] square_q;
  logic    [LANES-1:0] use_d;
  logic    [LANES-1:0] use_q;
  square_t [LANES-1:0] second_d;
  square_t [LANES-1:0] second_q;
  logic    [LANES-1:0] use_second_q;
  sym_t    [LANES-1:0] power4;
  logic    [LANES-1:0] middle_d;
  logic    [LANES-1:0] middle_q;
  logic    [LANES-1:0] middle_second_q;

  if (INPUT_REGISTER) begin : g_input_register
    sym_t    [LANES-1:0] data_q;
    format_e [LANES-1:0] format_in_q;
    logic    [LANES-1:0] keep_in_q;
    always_ff @(posedge clk_i) begin
      data_q <= data_i;
      format_in_q <= format_i;
      keep_in_q <= keep_i;
    end
    assign data   = data_q;
    assign format = format_in_q;
    assign keep   = keep_in_q;
  end else begin : g_input_wire
    assign data   = data_i;
    assign format = format_i;
    assign keep   = keep_i;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [POWER_W-1:0] power;

    // First square
    assign first_d[lane].re_re = data[lane].re * data[lane].re;
    assign first_d[lane].im_im = data[lane].im * data[lane].im;
    assign first_d[lane].re_im = data[lane].re * data[lane].im;

    assign power = POWER_W'(first_q[lane].re_re) + POWER_W'(first_q[lane].im_im);
    assign square_d[lane].re = round_saturate(
        POWER_W'(first_q[lane].re_re) - POWER_W'(first_q[lane].im_im), FIRST_SHIFT
    );
    assign square_d[lane].im = round_saturate(POWER_W'(first_q[lane].re_im) <<< 1, FIRST_SHIFT);
    assign use_d[lane] = keep_q[lane] && selected(format_q[lane], power);
    assign middle_d[lane] = power >= RING_INNER && power <= RING_OUTER;

    // Second square
    assign second_d[lane].re_re = square_q[lane].re * square_q[lane].re;
    assign second_d[lane].im_im = square_q[lane].im * square_q[lane].im;
    assign second_d[lane].re_im = square_q[lane].re * square_q[lane].im;

    assign power4[lane].re = use_second_q[lane] ? round_saturate(
        POWER_W'(second_q[lane].re_re) - POWER_W'(second_q[lane].im_im), SECOND_SHIFT
    ) : '0;
    assign power4[lane].im = use_second_q[lane] ? round_saturate(
        POWER_W'(second_q[lane].re_im) <<< 1, SECOND_SHIFT
    ) : '0;
  end

  // Data pipeline, no reset: the caller qualifies the result
  always_ff @(posedge clk_i) begin
    first_q <= first_d;
    format_q <= format;
    keep_q <= keep;
    square_q <= square_d;
    use_q <= use_d;
    second_q <= second_d;
    use_second_q <= use_q;
    middle_q <= middle_d;
    middle_second_q <= middle_q;
  end

  if (OUTPUT_REGISTER) begin : g_output_register
    sym_t [LANES-1:0] power4_q;
    logic [LANES-1:0] middle_out_q;
    always_ff @(posedge clk_i) begin
      power4_q <= power4;
      middle_out_q <= middle_second_q;
    end
    assign power4_o = power4_q;
    assign middle_o = middle_out_q;
  end else begin : g_output_wire
    assign power4_o = power4;
    assign middle_o = middle_second_q;
  end

  // A masked symbol must leave as zero
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    `TDR_ASSERT(a_masked_zero, !use_second_q[lane] |-> power4[lane] == '0, clk_i, rst_ni)
  end

endmodule
