// ============================================================================
// tmu_edge_seq_order.sv : stop released after start in together modes
// ============================================================================

`include "tmu_assert.svh"

module tmu_edge_seq_order
  import tmu_pkg::*;
(
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic                 together_i,
  input logic                 rep_arm_i,
  input logic [NUM_LINES-1:0] release_i
);

  logic start_released_q;
  logic stop_early;

  // Line 0 released in an earlier cycle of the current repetition
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_released_q <= 1'b0;
    end else if (release_i[0]) begin
      start_released_q <= 1'b1;
    end else if (rep_arm_i) begin
      start_released_q <= 1'b0;
    end
  end

  assign stop_early = together_i && release_i[1] && (rep_arm_i || !start_released_q);

`ifdef FORMAL
  a_stop_after_start :
  assert property (@(posedge clk_i) !rst_ni || !stop_early);
`else
  `TMU_ASSERT(a_stop_after_start, together_i && release_i[1] |-> start_released_q && !rep_arm_i,
              clk_i, rst_ni)
`endif

endmodule
