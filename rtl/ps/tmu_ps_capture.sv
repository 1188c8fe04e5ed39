// ============================================================================
// tmu_ps_capture.sv : fail counts and fail capture memory
// ============================================================================

`include "tmu_assert.svh"

module tmu_ps_capture
  import tmu_ps_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Run control
  input ps_ctrl_t ctrl_i,

  // Failing vectors from the tracker, at most one per clock
  input ps_fail_t fail_i,

  // Capture memory read while idle
  input  ps_cap_req_t                  cap_req_i,
  output logic                         cap_ready_o,
  output logic        [APB_DATA_W-1:0] cap_rdata_o,

  // Counts
  output logic [FAIL_COUNT_W-1:0]                  fail_count_o,
  output logic [     PS_PINS-1:0][PIN_COUNT_W-1:0] pin_fail_count_o,
  output logic [ CAP_COUNT_W-1:0]                  capture_count_o,
  output logic                                     overflow_o
);

endmodule
