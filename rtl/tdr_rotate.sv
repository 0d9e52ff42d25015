// Derotation of complex symbols by exp(-j * phase), one phase per lane
//
// Each phase is folded into quarter-wave table addresses and read from the
// table, and the rotation itself runs in tdr_rotate_core: signs, products,
// then rounding and saturation, one register each. With TABLE_REGISTERS the
// phase is registered, the tables register the addresses, and the core
// registers the values read, so that the fold, the table and the signs each
// sit alone between two registers. The data then take three clocks longer.
module tdr_rotate
  import tdr_pkg::*;
  import tdr_rotate_pkg::*;
#(
    parameter int LANES = 8,
    parameter bit TABLE_REGISTERS = 1'b0
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  sym_t   [LANES-1:0] data_i,
    input  phase_t [LANES-1:0] phase_i,
    output sym_t   [LANES-1:0] data_o
);

  `include "tdr_assert.svh"

phase_t [LANES-1:0] phase;
  rotate_index_t [LANES-1:0] index;
  rotate_value_t [LANES-1:0] value;
  sym_t [LANES-1:0] data_core;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_index
    tdr_rotate_index u_index (
        .phase_i(phase[lane]),
        .index_o(index[lane])
    );
  end

  if (TABLE_REGISTERS) begin : g_table_registers
    phase_t [LANES-1:0] phase_q;
    rotate_sign_t [LANES-1:0] sign_q;
    sym_t [1:0][LANES-1:0] data_q;

    // Data pipeline, no reset: the sideband travels beside it
    always_ff @(posedge clk_i) begin
      phase_q <= phase_i;
      data_q  <= {data_q[0], data_i};
      for (int lane = 0; lane < LANES; lane++) begin
        sign_q[lane] <= '{
            cos_negate: index[lane].cos_negate,
            sin_negate: index[lane].sin_negate,
            cos_clip: index[lane].cos_clip,
            sin_clip: index[lane].sin_clip
        };
      end
    end

    assign phase = phase_q;
    assign data_core = data_q[1];

    // The tables register the addresses themselves, so that the fold ends on
    // a flop right behind their border and the decode starts from one
    for (genvar lane = 0; lane < LANES; lane++) begin : g_table
      tdr_rotate_table #(
          .INPUT_REGISTER(1'b1)
      ) u_cos (
          .clk_i  (clk_i),
          .index_i(index[lane].cos_index),
          .value_o(value[lane].cos_value)
      );

      tdr_rotate_table #(
          .INPUT_REGISTER(1'b1)
      ) u_sin (
          .clk_i  (clk_i),
          .index_i(index[lane].sin_index),
          .value_o(value[lane].sin_value)
      );

      assign value[lane].cos_negate = sign_q[lane].cos_negate;
      assign value[lane].sin_negate = sign_q[lane].sin_negate;
      assign value[lane].cos_clip   = sign_q[lane].cos_clip;
      assign value[lane].sin_clip   = sign_q[lane].sin_clip;
    end
  end else begin : g_table_wires
    assign phase = phase_i;
    assign data_core = data_i;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_read
      tdr_rotate_read u_read (
          .index_i(index[lane]),
          .value_o(value[lane])
      );
    end
  end

  tdr_rotate_core #(
      .LANES         (LANES),
      .INPUT_REGISTER(TABLE_REGISTERS)
  ) u_core (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (data_core),
      .value_i(value),
      .data_o (data_o)
  );

  // The near and far addresses of a fold add up to a quarter wave
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    localparam int QUARTER = 1 << (ROTATE_INDEX_W - 1);
    `TDR_ASSERT(a_fold_quarter, $isunknown(phase[lane]
                ) || 32'(index[lane].cos_index) + 32'(index[lane].sin_index) == QUARTER, clk_i,
                rst_ni)
  end

endmodule
