// ============================================================================
// tmu_sync.sv : multi-stage level synchronizer cell
// ============================================================================

`include "tmu_assert.svh"

module tmu_sync #(
  parameter int unsigned STAGES    = 2,
  parameter logic        RESET_VAL = 1'b0
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic d_i,
  output logic q_o
);

  logic [STAGES-1:0] stage_q;

  // Synchronizer flops, to be replaced by the library's synchronizer cell
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {STAGES{RESET_VAL}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = stage_q[STAGES-1];

  `TMU_ASSERT_INIT(a_stages, STAGES >= 2)

endmodule
