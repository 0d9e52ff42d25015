// Cosine and sine of a phase in Q1.14 from a quarter-wave table
module tdr_rotate_coef
  import tdr_pkg::*;
  import tdr_rotate_pkg::*;
(
    input  phase_t                          phase_i,
    output logic signed [ROTATE_COEF_W-1:0] cos_o,
    output logic signed [ROTATE_COEF_W-1:0] sin_o
);

  rotate_index_t index;

  tdr_rotate_index u_index (
      .phase_i(phase_i),
      .index_o(index)
  );

  tdr_rotate_lookup u_lookup (
      .index_i(index),
      .cos_o  (cos_o),
      .sin_o  (sin_o)
  );

endmodule
