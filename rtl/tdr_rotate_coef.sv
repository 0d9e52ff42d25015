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
  rotate_value_t value;

  tdr_rotate_index u_index (
      .phase_i(phase_i),
      .index_o(index)
  );

  tdr_rotate_read u_read (
      .index_i(index),
      .value_o(value)
  );

  tdr_rotate_sign u_sign (
      .value_i(value),
      .cos_o  (cos_o),
      .sin_o  (sin_o)
  );

endmodule
