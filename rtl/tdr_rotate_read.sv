// Quarter-wave table read of the cosine and sine addresses of a folded phase
module tdr_rotate_read
  import tdr_rotate_pkg::*;
(
    input  rotate_index_t index_i,
    output rotate_value_t value_o
);

  // Tables without their index register, which leaves the clock unused
  tdr_rotate_table u_cos (
      .clk_i  (1'b0),
      .index_i(index_i.cos_index),
      .value_o(value_o.cos_value)
  );

  tdr_rotate_table u_sin (
      .clk_i  (1'b0),
      .index_i(index_i.sin_index),
      .value_o(value_o.sin_value)
  );

  assign value_o.cos_negate = index_i.cos_negate;
  assign value_o.sin_negate = index_i.sin_negate;
  assign value_o.cos_clip   = index_i.cos_clip;
  assign value_o.sin_clip   = index_i.sin_clip;

endmodule
