// EVM sums of the detector, per polarization over the lanes of one beat. The
// inputs are the decision stage, a clock ahead of the detector's dec_o.
module tdr_det_evm
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    input  decision_t [SYM_PER_CLK-1:0]      dec_i,
    input  format_e   [SYM_PER_CLK-1:0]      format_i,
    input  logic      [SYM_PER_CLK-1:0][1:0] powered_i,
    input  logic      [SYM_PER_CLK-1:0]      counted_i,
    input  sym_t      [SYM_PER_CLK-1:0]      x_i,
    input  sym_t      [SYM_PER_CLK-1:0]      y_i,
    output evm_t                             evm_o
);

  `include "tdr_assert.svh"

  localparam int N = SYM_PER_CLK;
  localparam int COMPONENTS = 4;
  localparam int QAM_INNER = 114;
  localparam int QAM_OUTER = 343;
  localparam int PPM_AMPLITUDE = 362;
  localparam int POINT_W = 10;
  localparam int ERROR_W = SYM_W + 1;
  localparam int SUM_W = 32;
  localparam int TREE_LEVELS = ($clog2(N) + 1) / 2;

  typedef logic signed [POINT_W-1:0] point_t;
  typedef logic signed [ERROR_W-1:0] error_t;
  typedef logic [SUM_W-1:0] sum_t;

  // Decision stage copy
  logic    [N-1:0][BITS_W-1:0] label_q;
  format_e [N-1:0]             format_q;
  logic    [N-1:0][       1:0] powered_q;
  logic    [N-1:0]             counted_q;
  sym_t    [N-1:0]             x_q;
  sym_t    [N-1:0]             y_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N; k++) begin
      label_q[k] <= dec_i[k].label;
    end
    format_q  <= format_i;
    powered_q <= powered_i;
    x_q       <= x_i;
    y_q       <= y_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= '0;
    end else if (clear_i) begin
      counted_q <= '0;
    end else begin
      counted_q <= counted_i;
    end
  end

  // Decided points and errors
  point_t [N-1:0][COMPONENTS-1:0] point;
  error_t [N-1:0][COMPONENTS-1:0] error;

  always_comb begin
    for (int k = 0; k < N; k++) begin
      logic signed [     SYM_W-1:0] value [COMPONENTS];
      logic        [COMPONENTS-1:0] sign;
      logic        [COMPONENTS-1:0] outer;
      value = '{x_q[k].re, x_q[k].im, y_q[k].re, y_q[k].im};
      sign  = {label_q[k][5:4], label_q[k][1:0]};
      outer = {label_q[k][7:6], label_q[k][3:2]};
      for (int c = 0; c < COMPONENTS; c++) begin
        point_t level;
        unique case (format_q[k])
          FMT_PM_16QAM, FMT_SP_128QAM: begin
            level = outer[c] ? point_t'(QAM_OUTER) : point_t'(QAM_INNER);
          end
          FMT_PPM_QPSK: begin
            // The lane's own signs, because the label holds those of the powered slot
            sign[c] = value[c][SYM_W-1];
            level   = powered_q[k][c/2] ? point_t'(PPM_AMPLITUDE) : '0;
          end
          default: begin
            level = point_t'(QPSK_AMPLITUDE);
          end
        endcase
        point[k][c] = sign[c] ? -level : level;
        error[k][c] = error_t'(value[c]) - error_t'(point[k][c]);
      end
    end
  end

  point_t [N-1:0][COMPONENTS-1:0] point_q;
  error_t [N-1:0][COMPONENTS-1:0] error_q;
  logic   [N-1:0]                 counted_late_q;

  always_ff @(posedge clk_i) begin
    point_q <= point;
    error_q <= error;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_late_q <= '0;
    end else if (clear_i) begin
      counted_late_q <= '0;
    end else begin
      counted_late_q <= counted_q;
    end
  end

  // EVM squares, order error_x, ref_x, error_y, ref_y
  sum_t [TREE_LEVELS:0][N-1:0][3:0] tree_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_q[0] <= '0;
    end else if (clear_i) begin
      tree_q[0] <= '0;
    end else begin
      for (int k = 0; k < N; k++) begin
        for (int p = 0; p < 2; p++) begin
          error_t error_re;
          error_t error_im;
          point_t point_re;
          point_t point_im;
          error_re = error_q[k][2*p];
          error_im = error_q[k][2*p+1];
          point_re = point_q[k][2*p];
          point_im = point_q[k][2*p+1];
          if (counted_late_q[k]) begin
            tree_q[0][k][2*p]   <= sum_t'(error_re * error_re) + sum_t'(error_im * error_im);
            tree_q[0][k][2*p+1] <= sum_t'(point_re * point_re) + sum_t'(point_im * point_im);
          end else begin
            tree_q[0][k][2*p]   <= '0;
            tree_q[0][k][2*p+1] <= '0;
          end
        end
      end
    end
  end

  // EVM tree, four lanes per level
  for (genvar l = 0; l < TREE_LEVELS; l++) begin : g_tree
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tree_q[l+1] <= '0;
      end else if (clear_i) begin
        tree_q[l+1] <= '0;
      end else begin
        for (int j = 0; j < N; j++) begin
          for (int s = 0; s < 4; s++) begin
            sum_t total;
            total = '0;
            for (int i = 0; i < 4; i++) begin
              if (4 * j + i < N) begin
                total = total + tree_q[l][(4*j+i)%N][s];
              end
            end
            tree_q[l+1][j][s] <= total;
          end
        end
      end
    end
  end

  assign evm_o = '{
          error_x: tree_q[TREE_LEVELS][0][0],
          ref_x: tree_q[TREE_LEVELS][0][1],
          error_y: tree_q[TREE_LEVELS][0][2],
          ref_y: tree_q[TREE_LEVELS][0][3]
      };

  `TDR_ASSERT_KNOWN(a_evm_known, evm_o, clk_i, rst_ni)

endmodule
