// ============================================================================
// tmu_ps_regs.sv : APB4 register file of the pattern sequencer
// ============================================================================

`include "tmu_assert.svh"

module tmu_ps_regs
  import tmu_ps_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // APB4 slave
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [  APB_ADDR_W-1:0] paddr_i,
  input  logic [  APB_DATA_W-1:0] pwdata_i,
  input  logic [APB_DATA_W/8-1:0] pstrb_i,
  output logic                    pready_o,
  output logic [  APB_DATA_W-1:0] prdata_o,
  output logic                    pslverr_o,

  // Run control and configuration. ctrl_o.running rises in the cycle after
  // the START access phase and falls in the cycle after run_done_i or flush.
  output ps_ctrl_t ctrl_o,
  output ps_cfg_t  cfg_o,

  // Pattern memory access, held until ready, only while idle
  output ps_pm_req_t                  pm_req_o,
  input  logic                        pm_ready_i,
  input  logic       [APB_DATA_W-1:0] pm_rdata_i,

  // Capture memory read, held until ready, only while idle
  output ps_cap_req_t                  cap_req_o,
  input  logic                         cap_ready_i,
  input  logic        [APB_DATA_W-1:0] cap_rdata_i,

  // Emitter status
  input logic      [VNUM_W-1:0] vector_count_i,
  input logic                   wrap_i,
  input logic                   end_sent_i,
  input logic                   stopped_i,
  input ps_error_t              pattern_err_i,

  // Tracker status, run_done_i is a pulse in the cycle after the END result
  input logic      [VNUM_W-1:0] result_count_i,
  input logic                   match_wait_i,
  input logic                   run_done_i,
  input ps_error_t              result_err_i,
  input ps_error_t              timeout_err_i,

  // Capture counts
  input logic [FAIL_COUNT_W-1:0]                  fail_count_i,
  input logic [     PS_PINS-1:0][PIN_COUNT_W-1:0] pin_fail_count_i,
  input logic [ CAP_COUNT_W-1:0]                  capture_count_i,
  input logic                                     overflow_i,

  // Interrupt
  output logic irq_o
);

endmodule
