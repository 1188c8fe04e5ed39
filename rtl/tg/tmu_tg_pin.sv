// ============================================================================
// tmu_tg_pin.sv : pin slice, edge times, formatter and event queues
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_pin
  import tmu_tg_pkg::*;
#(
  parameter int unsigned PIN = 0
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  tg_state_e                          state_i,
  input  logic [CYCLE_W-1:0]                 now_i,

  // Issued vectors and run control
  input  tg_issue_t                          issue_i,
  input  logic                               abort_i,
  input  logic                               drivers_off_i,

  // Timing memory and deskew registers
  input  tg_table_req_t                      table_req_i,
  output logic                               table_ready_o,
  output logic [APB_DATA_W-1:0]              table_rdata_o,
  input  tg_deskew_wr_t                      reg_deskew_wr_i,
  input  tg_deskew_wr_t                      cal_deskew_wr_i,
  output logic [TG_CHANS-1:0][DESKEW_W-1:0]  deskew_o,

  // Calibration controls
  input  tg_cal_ctrl_t                       cal_ctrl_i,
  input  logic [OFFSET_W-1:0]                cal_time_i,
  input  logic                               cal_active_i,

  // Timing macro
  output tg_event_t [TG_CHANS-1:0]           event_o,
  input  tg_return_t [TG_LANES-1:0]          return_i,

  // Outcomes, samples and errors
  output tg_outcome_t [TG_LANES-1:0]         outcome_o,
  output tg_sample_t                         sample_o,
  output tg_error_t                          timing_err_o,
  output tg_error_t                          macro_err_o,
  output logic                               idle_o
);

endmodule
