// ============================================================================
// tmu_tg_result.sv : reorder buffer and result stream
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_result
  import tmu_tg_pkg::*;
(
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  tg_state_e                                state_i,
  input  tg_issue_t                                issue_i,
  input  logic                                     abort_i,
  input  tg_outcome_t [TG_PINS-1:0][TG_LANES-1:0]  outcome_i,
  output logic                                     res_valid_o,
  output tg_result_t                               res_data_o,
  output logic                                     res_last_o,
  output logic                                     last_result_o,
  output tg_error_t                                rob_err_o
);

endmodule
