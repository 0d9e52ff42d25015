// One radix-2 stage of the transform, with the -j of radix-2 squared on the
// second stage of each pair. The stage is registered unless REGISTERED is
// cleared.
module tdr_cdc_butterfly #(
    parameter  int POINTS_LOG2 = 5,
    parameter  int STAGE       = 1,
    parameter  int IN_W        = 17,
    parameter  bit REGISTERED  = 1'b1,
    localparam int POINTS      = 1 << POINTS_LOG2,
    localparam int OUT_W       = IN_W + 1
) (
    // Unused in the unregistered build
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                           clk_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [POINTS-1:0][ 2*IN_W-1:0] data_i,
    output logic [POINTS-1:0][2*OUT_W-1:0] data_o
);

  localparam int SPAN_BIT = POINTS_LOG2 - STAGE;
  localparam int SPAN = 1 << SPAN_BIT;
  localparam bit ROTATE = (STAGE % 2) == 0;

  typedef struct packed {
    logic signed [IN_W-1:0] re;
    logic signed [IN_W-1:0] im;
  } in_t;

  typedef struct packed {
    logic signed [OUT_W-1:0] re;
    logic signed [OUT_W-1:0] im;
  } out_t;

  out_t [POINTS-1:0] sum_d;

  for (genvar p = 0; p < POINTS; p++) begin : g_point
    if (((p >> SPAN_BIT) & 1) == 0) begin : g_pair
      in_t  upper;
      in_t  lower;
      out_t turned;

      assign upper = in_t'(data_i[p]);
      assign lower = in_t'(data_i[p+SPAN]);

      // Times -j in the lower half of the previous stage's span
      if (ROTATE && (((p >> (SPAN_BIT + 1)) & 1) == 1)) begin : g_turn
        assign turned.re = OUT_W'(lower.im);
        assign turned.im = -OUT_W'(lower.re);
      end else begin : g_straight
        assign turned.re = OUT_W'(lower.re);
        assign turned.im = OUT_W'(lower.im);
      end

      assign sum_d[p].re = OUT_W'(upper.re) + turned.re;
      assign sum_d[p].im = OUT_W'(upper.im) + turned.im;
      assign sum_d[p+SPAN].re = OUT_W'(upper.re) - turned.re;
      assign sum_d[p+SPAN].im = OUT_W'(upper.im) - turned.im;
    end
  end

  // Data only, the valid mark travels beside it
  if (REGISTERED) begin : g_register
    out_t [POINTS-1:0] sum_q;

    always_ff @(posedge clk_i) begin
      sum_q <= sum_d;
    end

    assign data_o = sum_q;
  end else begin : g_wire
    assign data_o = sum_d;
  end

endmodule
