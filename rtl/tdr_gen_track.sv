// Generation tracker: a unit's active configuration, switched at the commit mark
//
// In the beat that carries the commit mark, lanes at or above the mark use the
// pending generation and lanes below it the old one. From the next beat on
// every lane uses the pending generation. A force loads it at once.
module tdr_gen_track #(
    parameter type cfg_t = logic
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  cfg_t           pend_i,
    input  logic           force_i,
    input  tdr_pkg::mark_t commit_i,
    output cfg_t           old_o,
    output cfg_t           new_o,
    output tdr_pkg::mark_t bound_o
);

  cfg_t active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= cfg_t'('0);
    end else if (force_i || commit_i.valid) begin
      active_q <= pend_i;
    end
  end

  assign old_o   = active_q;
  assign new_o   = (force_i || commit_i.valid) ? pend_i : active_q;
  assign bound_o = force_i ? '{valid: 1'b1, lane: '0} : commit_i;

endmodule
