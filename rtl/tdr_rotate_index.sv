// Quadrant fold of a phase into the table addresses of its cosine and sine
module tdr_rotate_index
  import tdr_pkg::*;
  import tdr_rotate_pkg::*;
(
    input  phase_t        phase_i,
    output rotate_index_t index_o
);

  localparam int STEP_W = 10;
  localparam int QUARTER = 1 << (ROTATE_INDEX_W - 1);

  // The last two table entries, 255 and 256, both round to 16384
  localparam int FULL_SCALE = QUARTER - 1;

  logic [STEP_W-1:0] step;
  logic [1:0] quadrant;
  logic [ROTATE_INDEX_W-1:0] near_index;
  logic [ROTATE_INDEX_W-1:0] far_index;

  // The table resolves the top 10 bits of the phase
  /* verilator lint_off UNUSEDSIGNAL */
  logic fine_unused;
  assign fine_unused = ^phase_i[PHASE_W-STEP_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  assign step = phase_i[PHASE_W-1-:STEP_W];
  assign quadrant = step[STEP_W-1-:2];
  assign near_index = {1'b0, step[ROTATE_INDEX_W-2:0]};
  assign far_index = ROTATE_INDEX_W'(QUARTER) - near_index;

  // Quadrants 0 and 2 take cosine from the far end, 1 and 3 from the near end
  always_comb begin
    index_o.cos_index  = quadrant[0] ? near_index : far_index;
    index_o.sin_index  = quadrant[0] ? far_index : near_index;
    index_o.cos_negate = quadrant[1] ^ quadrant[0];
    index_o.sin_negate = quadrant[1];
    index_o.cos_clip   = !index_o.cos_negate && index_o.cos_index >= ROTATE_INDEX_W'(FULL_SCALE);
    index_o.sin_clip   = !index_o.sin_negate && index_o.sin_index >= ROTATE_INDEX_W'(FULL_SCALE);
  end

endmodule
