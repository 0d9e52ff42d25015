// One-port RAM without write mask, flops or ASAP7 fakeram macros
//
// A store of up to FLOP_LIMIT bits is built from flops. A larger one is tiled
// from the fakeram7 macro shape that takes the least floor area, columns across
// the width and rows across the depth. Read data appears in the clock after a
// read (ce_i high, we_i low) and is undefined in every other clock, so a caller
// that needs it longer must register it.
module tdr_ram_sp #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  `include "tdr_assert.svh"

  localparam int FLOP_LIMIT = 4096;
  localparam int MACROS = 9;

  // Macro shapes, and footprints in 0.01 um^2 with the 2 um placement halo
  // on every side, because a small macro costs its halo more than its area.
  // Each macro is also charged 100 um^2 for pin access and power straps, so
  // that a few large macros win over many small ones of about the same area.
  localparam int MACRO_OVERHEAD = 10000;

  function automatic int macro_width(int index);
    case (index)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  function automatic int macro_depth(int index);
    case (index)
      0, 1, 2, 3: return 64;
      4: return 128;
      5, 6, 7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int macro_area(int index);
    case (index)
      0: return 14455;
      1: return 17110;
      2: return 18630;
      3: return 189230;
      4: return 53043;
      5: return 56856;
      6: return 59478;
      7: return 327800;
      default: return 415070;
    endcase
  endfunction

  function automatic int tiles(int index);
    return ((WIDTH + macro_width(index) - 1) / macro_width(index)) *
        ((DEPTH + macro_depth(index) - 1) / macro_depth(index));
  endfunction

  function automatic int cost(int index);
    return tiles(index) * (macro_area(index) + MACRO_OVERHEAD);
  endfunction

  function automatic int best_macro();
    int best = 0;
    for (int index = 1; index < MACROS; index++) begin
      if (cost(index) < cost(best)) begin
        best = index;
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_LIMIT) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Contents need no reset: a word is read only after it was written
    always_ff @(posedge clk_i) begin
      if (ce_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    localparam int MACRO = best_macro();
    localparam int MACRO_W = macro_width(MACRO);
    localparam int MACRO_D = macro_depth(MACRO);
    localparam int MACRO_ADDR_W = $clog2(MACRO_D);
    localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLUMNS * MACRO_W;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_q;
    logic [ROWS-1:0] row_ce;
    logic [PAD_W-1:0] wdata_pad;
    logic [ROWS-1:0][PAD_W-1:0] rdata_row;

    // Address split
    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
      assign row = addr_i[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr_i);
      assign row = '0;
    end

    always_comb begin
      for (int index = 0; index < ROWS; index++) begin
        row_ce[index] = ce_i && (row == ROW_W'(index));
      end
    end

    assign wdata_pad = PAD_W'(wdata_i);

    // The row select only steers read data, which is undefined until the
    // first read, so it needs no reset.
    always_ff @(posedge clk_i) begin
      if (ce_i && !we_i) begin
        row_q <= row;
      end
    end

    // Row select by compare, so a row count that is not a power of two
    // never reads past the last row
    always_comb begin
      rdata_o = '0;
      for (int index = 0; index < ROWS; index++) begin
        if (row_q == ROW_W'(index)) begin
          rdata_o = rdata_row[index][WIDTH-1:0];
        end
      end
    end

    // Tiles
    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        case (MACRO)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[tile_row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[column*MACRO_W+:MACRO_W]),
                .rd_out (rdata_row[tile_row][column*MACRO_W+:MACRO_W])
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[tile_row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[column*MACRO_W+:MACRO_W]),
                .rd_out (rdata_row[tile_row][column*MACRO_W+:MACRO_W])
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[tile_row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[column*MACRO_W+:MACRO_W]),
                .rd_out (rdata_row[tile_row][column*MACRO_W+:MACRO_W])
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[tile_row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[column*MACRO_W+:MACRO_W]),
                .rd_out (rdata_row[tile_row][column*MACRO_W+:MACRO_W])
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[tile_row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[column*MACRO_W+:MACRO_W]),
                .rd_out (rdata_row[tile_row][column*MACRO_W+:MACRO_W])
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[tile_row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[column*MACRO_W+:MACRO_W]),
                .rd_out (rdata_row[tile_row][column*MACRO_W+:MACRO_W])
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[tile_row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[column*MACRO_W+:MACRO_W]),
                .rd_out (rdata_row[tile_row][column*MACRO_W+:MACRO_W])
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[tile_row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[column*MACRO_W+:MACRO_W]),
                .rd_out (rdata_row[tile_row][column*MACRO_W+:MACRO_W])
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[tile_row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[column*MACRO_W+:MACRO_W]),
                .rd_out (rdata_row[tile_row][column*MACRO_W+:MACRO_W])
            );
          end
        endcase
      end
    end
  end

  // The wrapper has no reset, so the checks wait for a known enable
  `TDR_ASSERT(ControlKnown_A, ce_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `TDR_ASSERT(AddrInRange_A, ce_i |-> 32'(addr_i) < DEPTH, clk_i, 1'b1)

endmodule
