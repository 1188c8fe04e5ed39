// ============================================================================
// tmu_tg_period.sv : run control, input FIFO and vector issue
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_period
  import tmu_tg_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // Commands
  input  tg_cmd_t                  cmd_i,
  input  logic                     start_i,

  // Vector stream
  input  logic                     vec_valid_i,
  output logic                     vec_ready_o,
  input  tg_vector_t               vec_data_i,

  // Period table access
  input  tg_period_wr_t            period_wr_i,
  input  logic [SET_W-1:0]         period_rd_set_i,
  output logic [PERIOD_W-1:0]      period_rd_data_o,

  // Calibration source
  input  tg_cal_cfg_t              cal_cfg_i,
  input  tg_cal_vector_t           cal_vector_i,

  // Run end and errors
  input  logic                     pins_idle_i,
  input  logic                     last_result_i,
  input  logic                     fatal_i,

  // Issue and control
  output tg_issue_t                issue_o,
  output logic [CYCLE_W-1:0]       now_o,
  output tg_state_e                state_o,
  output logic [FIFO_LEVEL_W-1:0]  fifo_level_o,
  output logic                     end_taken_o,
  output logic                     abort_o,
  output logic                     drivers_off_o,
  output logic                     run_done_o,
  output logic                     cal_start_o,
  output logic                     cal_done_o,
  output tg_error_t                underrun_err_o,
  output tg_error_t                abort_err_o
);

endmodule
