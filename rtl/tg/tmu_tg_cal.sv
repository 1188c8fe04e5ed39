// ============================================================================
// tmu_tg_cal.sv : deskew calibration engine and reference channel
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_cal
  import tmu_tg_pkg::*;
(
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  tg_state_e                                state_i,
  input  logic [CYCLE_W-1:0]                       now_i,
  input  logic                                     cal_start_i,
  input  logic                                     abort_i,
  input  tg_cal_cfg_t                              cal_cfg_i,
  input  tg_issue_t                                issue_i,

  // Vector source and pin controls
  output tg_cal_vector_t                           cal_vector_o,
  output tg_cal_ctrl_t                             cal_ctrl_o,
  output logic [TG_PINS-1:0][OFFSET_W-1:0]         cal_time_o,
  output logic [TG_PINS-1:0]                       cal_active_o,

  // Samples and results
  input  tg_sample_t [TG_PINS-1:0]                 sample_i,
  output tg_deskew_wr_t [TG_PINS-1:0]              deskew_wr_o,
  output cal_status_e [TG_PINS-1:0][TG_CHANS-1:0]  cal_status_o,
  output tg_error_t [TG_PINS-1:0]                  cal_err_o,

  // Reference channel and fixture
  output tg_event_t                                ref_event_o,
  output fixture_e                                 fixture_o
);

endmodule
