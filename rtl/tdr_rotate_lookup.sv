// Cosine and sine in Q1.14 from their folded table addresses
module tdr_rotate_lookup
  import tdr_pkg::*;
  import tdr_rotate_pkg::*;
(
    input  rotate_index_t                     index_i,
    output logic signed   [ROTATE_COEF_W-1:0] cos_o,
    output logic signed   [ROTATE_COEF_W-1:0] sin_o
);

  localparam int TABLE_W = 15;
  localparam logic signed [ROTATE_COEF_W-1:0] COEF_MAX = (1 << ROTATE_COEF_FRAC) - 1;

  logic [TABLE_W-1:0] cos_value;
  logic [TABLE_W-1:0] sin_value;

  tdr_rotate_table u_cos (
      .index_i(index_i.cos_index),
      .value_o(cos_value)
  );

  tdr_rotate_table u_sin (
      .index_i(index_i.sin_index),
      .value_o(sin_value)
  );

  // Only +1.0 leaves the Q1.14 range, while -1.0 is kept
  assign cos_o = index_i.cos_clip ? COEF_MAX : index_i.cos_negate ? -$signed(
      cos_value
  ) : $signed(
      cos_value
  );
  assign sin_o = index_i.sin_clip ? COEF_MAX : index_i.sin_negate ? -$signed(
      sin_value
  ) : $signed(
      sin_value
  );

endmodule
