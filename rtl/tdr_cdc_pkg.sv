// Widths and index maps of the chromatic-dispersion equalizer
package tdr_cdc_pkg;

  // Transform data carry two fraction bits below the smp_t LSB
  localparam int CDC_FRAC = 2;
  localparam int CDC_DATA_W = 17;

  function automatic int cdc_points_log2(int sym_per_clk);
    return $clog2(sym_per_clk) + 2;
  endfunction

  // Width of a transform's last butterfly stage
  function automatic int cdc_transform_w(int points_log2);
    return CDC_DATA_W + ((points_log2 % 2 == 0) ? 2 : 1);
  endfunction

  // The last halving of an even-sized transform is left to the output
  function automatic int cdc_output_shift(int points_log2);
    return CDC_FRAC + ((points_log2 % 2 == 0) ? 1 : 0);
  endfunction

  localparam logic signed [tdr_pkg::CDC_COEF_W-1:0] CDC_COEF_ONE =
      tdr_pkg::CDC_COEF_W'(1 << tdr_pkg::CDC_COEF_FRAC);

  // Bin k of the zero-dispersion table, (-j)^k, a delay of a quarter block
  function automatic tdr_pkg::cdc_coef_t cdc_zero_dispersion(int bin);
    case (bin % 4)
      0: return '{re: CDC_COEF_ONE, im: '0};
      1: return '{re: '0, im: -CDC_COEF_ONE};
      2: return '{re: -CDC_COEF_ONE, im: '0};
      default: return '{re: '0, im: CDC_COEF_ONE};
    endcase
  endfunction

  function automatic int cdc_bitrev(int value, int bits);
    int result;
    result = 0;
    for (int i = 0; i < bits; i++) begin
      result = (result << 1) | ((value >> i) & 1);
    end
    return result;
  endfunction

endpackage
