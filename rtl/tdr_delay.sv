// Fixed delay line of whole beats
module tdr_delay #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 1,
    parameter bit RESET = 1'b1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    // Unused in the data-only build
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  if (DEPTH == 0) begin : g_wire
    assign data_o = data_i;
  end else begin : g_regs
    logic [DEPTH-1:0][WIDTH-1:0] stage_d;
    logic [DEPTH-1:0][WIDTH-1:0] stage_q;

    always_comb begin
      stage_d[0] = data_i;
      for (int i = 1; i < DEPTH; i++) begin
        stage_d[i] = stage_q[i-1];
      end
    end

    if (RESET) begin : g_reset
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          stage_q <= {DEPTH{RESET_VALUE}};
        end else begin
          stage_q <= stage_d;
        end
      end
    end else begin : g_no_reset
      // Data only: the sideband says when the contents are valid
      always_ff @(posedge clk_i) begin
        stage_q <= stage_d;
      end
    end

    assign data_o = stage_q[DEPTH-1];
  end

endmodule
