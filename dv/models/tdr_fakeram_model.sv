// Behavioural model shared by the fakeram7 macro models
module tdr_fakeram_model #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Read data is driven to x after a write or an idle clock, so a caller that
  // relies on it past the read clock fails in a four-state simulation.
  always_ff @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if (we_in === 1'b1) begin
        mem[addr_in] <= wd_in;
        rd_out <= 'x;
      end else if (we_in === 1'b0) begin
        rd_out <= mem[addr_in];
      end else begin
        rd_out <= 'x;
      end
    end else begin
      rd_out <= 'x;
    end
  end

  // Unknown controls
  always_ff @(posedge clk) begin
    if (ce_in !== 1'b0 && $isunknown({ce_in, we_in, addr_in})) begin
      $error("%m: unknown control in an enabled clock (ce %b, we %b, addr %h)", ce_in, we_in,
             addr_in);
    end
  end

endmodule
