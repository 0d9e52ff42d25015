// Derotation of complex symbols by exp(-j * phase), one phase per lane
//
// Each phase is folded into quarter-wave table addresses and read from the
// table, and the rotation itself runs in tdr_rotate_core: signs, products,
// then rounding and saturation, one register each.
module tdr_rotate
  import tdr_pkg::*;
  import tdr_rotate_pkg::*;
#(
    parameter int LANES = 8
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  sym_t   [LANES-1:0] data_i,
    input  phase_t [LANES-1:0] phase_i,
    output sym_t   [LANES-1:0] data_o
);

  `include "tdr_assert.svh"

  rotate_index_t [LANES-1:0] index;
  rotate_value_t [LANES-1:0] value;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_index
    tdr_rotate_index u_index (
        .phase_i(phase_i[lane]),
        .index_o(index[lane])
    );

    tdr_rotate_read u_read (
        .index_i(index[lane]),
        .value_o(value[lane])
    );
  end

  tdr_rotate_core #(
      .LANES(LANES)
  ) u_core (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (data_i),
      .value_i(value),
      .data_o (data_o)
  );

  // The near and far addresses of a fold add up to a quarter wave
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    localparam int QUARTER = 1 << (ROTATE_INDEX_W - 1);
    `TDR_ASSERT(a_fold_quarter, $isunknown(phase_i[lane]
                ) || 32'(index[lane].cos_index) + 32'(index[lane].sin_index) == QUARTER, clk_i,
                rst_ni)
  end

endmodule
