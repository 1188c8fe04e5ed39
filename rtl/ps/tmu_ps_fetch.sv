// ============================================================================
// tmu_ps_fetch.sv : pattern memory, control flow and line queue
// ============================================================================

`include "tmu_assert.svh"

module tmu_ps_fetch
  import tmu_ps_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Run control
  input ps_ctrl_t                   ctrl_i,
  input logic     [LINE_ADDR_W-1:0] start_addr_i,

  // Decisions, registered pulses from the tracker
  input ps_decision_t decision_i,
  input logic         stop_take_i,

  // Line queue head. The head is read straight from the queue flops, and a
  // pop removes it at the end of the cycle.
  output logic         lq_valid_o,
  output ps_lq_entry_t lq_entry_o,
  input  logic         lq_pop_i,

  // Pattern memory access while idle
  input  ps_pm_req_t                  pm_req_i,
  output logic                        pm_ready_o,
  output logic       [APB_DATA_W-1:0] pm_rdata_o
);

endmodule
