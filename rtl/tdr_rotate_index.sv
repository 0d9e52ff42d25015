// Quadrant fold of a phase into the table addresses of its cosine and sine
module tdr_rotate_index
  import tdr_pkg::*;
  import tdr_rotate_pkg::*;
(
    input  phase_t        phase_i,
    output rotate_index_t index_o
);

  // The table resolves the top 10 bits of the phase
  /* verilator lint_off UNUSEDSIGNAL */
  logic fine_unused;
  assign fine_unused = ^phase_i[PHASE_W-ROTATE_STEP_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  assign index_o = rotate_fold(phase_i[PHASE_W-1-:ROTATE_STEP_W]);

endmodule
