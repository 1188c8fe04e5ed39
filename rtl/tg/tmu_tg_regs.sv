// ============================================================================
// tmu_tg_regs.sv : APB4 register file of the timing generator
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_regs
  import tmu_tg_pkg::*;
#(
  parameter int unsigned ERR_SOURCES = 27
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,

  // APB4 slave
  input  logic                                           psel_i,
  input  logic                                           penable_i,
  input  logic                                           pwrite_i,
  input  logic [APB_ADDR_W-1:0]                          paddr_i,
  input  logic [APB_DATA_W-1:0]                          pwdata_i,
  input  logic [APB_DATA_W/8-1:0]                        pstrb_i,
  output logic                                           pready_o,
  output logic [APB_DATA_W-1:0]                          prdata_o,
  output logic                                           pslverr_o,

  // Run state
  input  tg_state_e                                      state_i,
  input  logic [FIFO_LEVEL_W-1:0]                        fifo_level_i,
  input  logic                                           end_taken_i,
  output tg_cmd_t                                        cmd_o,

  // Period table
  output tg_period_wr_t                                  period_wr_o,
  output logic [SET_W-1:0]                               period_rd_set_o,
  input  logic [PERIOD_W-1:0]                            period_rd_data_i,

  // Timing memories and deskew registers of the pin slices
  output tg_table_req_t                                  table_req_o,
  input  logic [TG_PINS-1:0]                             table_ready_i,
  input  logic [TG_PINS-1:0][APB_DATA_W-1:0]             table_rdata_i,
  output tg_deskew_wr_t [TG_PINS-1:0]                    deskew_wr_o,
  input  logic [TG_PINS-1:0][TG_CHANS-1:0][DESKEW_W-1:0] deskew_i,

  // Calibration
  output tg_cal_cfg_t                                    cal_cfg_o,
  input  cal_status_e [TG_PINS-1:0][TG_CHANS-1:0]        cal_status_i,

  // Counts, errors and interrupt
  input  logic                                           issue_valid_i,
  input  logic                                           res_valid_i,
  input  tg_result_t                                     res_data_i,
  input  tg_error_t [ERR_SOURCES-1:0]                    errors_i,
  input  logic                                           run_done_i,
  input  logic                                           cal_done_i,
  output logic                                           irq_o
);

endmodule
