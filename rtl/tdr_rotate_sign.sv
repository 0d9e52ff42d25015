// Signed Q1.14 cosine and sine from the table magnitudes and the fold's signs
module tdr_rotate_sign
  import tdr_pkg::*;
  import tdr_rotate_pkg::*;
(
    input  rotate_value_t                     value_i,
    output logic signed   [ROTATE_COEF_W-1:0] cos_o,
    output logic signed   [ROTATE_COEF_W-1:0] sin_o
);

  localparam logic signed [ROTATE_COEF_W-1:0] COEF_MAX = (1 << ROTATE_COEF_FRAC) - 1;

  // Only +1.0 leaves the Q1.14 range, while -1.0 is kept
  assign cos_o = value_i.cos_clip ? COEF_MAX : value_i.cos_negate ? -$signed(
      value_i.cos_value
  ) : $signed(
      value_i.cos_value
  );
  assign sin_o = value_i.sin_clip ? COEF_MAX : value_i.sin_negate ? -$signed(
      value_i.sin_value
  ) : $signed(
      value_i.sin_value
  );

endmodule
