// ============================================================================
// tmu_ps_top.sv : pattern sequencer, one pin group
// ============================================================================

`include "tmu_assert.svh"

module tmu_ps_top
  import tmu_ps_pkg::*;
(
  // Clock and reset
  input logic clk_i,
  input logic rst_ni,

  // APB4 slave
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [  APB_ADDR_W-1:0] paddr_i,
  input  logic [  APB_DATA_W-1:0] pwdata_i,
  input  logic [APB_DATA_W/8-1:0] pstrb_i,
  input  logic [             2:0] pprot_i,
  output logic                    pready_o,
  output logic [  APB_DATA_W-1:0] prdata_o,
  output logic                    pslverr_o,

  // Vector stream to the timing generator
  output logic       vec_valid_o,
  input  logic       vec_ready_i,
  output ps_vector_t vec_data_o,

  // Result stream from the timing generator, no backpressure
  input logic       res_valid_i,
  input ps_result_t res_data_i,
  input logic       res_last_i,

  // Match verdict and chip decision
  output logic verdict_ready_o,
  output logic verdict_pass_o,
  input  logic decision_valid_i,
  input  logic decision_pass_i,

  // Stop request and chip stop
  output logic stop_req_o,
  input  logic stop_i,

  // Interrupt
  output logic irq_o
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_n;

  tmu_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // control
  ps_ctrl_t                                            ctrl;
  ps_cfg_t                                             cfg;

  // memory access
  ps_pm_req_t                                          pm_req;
  logic                                                pm_ready;
  logic            [  APB_DATA_W-1:0]                  pm_rdata;
  ps_cap_req_t                                         cap_req;
  logic                                                cap_ready;
  logic            [  APB_DATA_W-1:0]                  cap_rdata;

  // vector path
  logic                                                lq_valid;
  ps_lq_entry_t                                        lq_entry;
  logic                                                lq_pop;
  ps_track_entry_t                                     track_push;
  logic                                                track_full;
  ps_decision_t                                        decision;
  logic                                                stop_take;
  ps_fail_t                                            fail;

  // status
  logic            [      VNUM_W-1:0]                  vector_count;
  logic                                                wrap;
  logic                                                end_sent;
  logic                                                stopped;
  logic                                                stopped_set;
  logic            [      VNUM_W-1:0]                  result_count;
  logic                                                match_wait;
  logic                                                run_done;
  logic            [FAIL_COUNT_W-1:0]                  fail_count;
  logic            [     PS_PINS-1:0][PIN_COUNT_W-1:0] pin_fail_count;
  logic            [ CAP_COUNT_W-1:0]                  capture_count;
  logic                                                overflow;
  logic                                                overflow_set;

  // errors
  ps_error_t                                           pattern_err;
  ps_error_t                                           result_err;
  ps_error_t                                           timeout_err;

  // ==========================================================================
  // Register file
  // ==========================================================================
  tmu_ps_regs u_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .paddr_i         (paddr_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .pready_o        (pready_o),
    .prdata_o        (prdata_o),
    .pslverr_o       (pslverr_o),
    .ctrl_o          (ctrl),
    .cfg_o           (cfg),
    .pm_req_o        (pm_req),
    .pm_ready_i      (pm_ready),
    .pm_rdata_i      (pm_rdata),
    .cap_req_o       (cap_req),
    .cap_ready_i     (cap_ready),
    .cap_rdata_i     (cap_rdata),
    .vector_count_i  (vector_count),
    .wrap_i          (wrap),
    .end_sent_i      (end_sent),
    .stopped_i       (stopped),
    .stopped_set_i   (stopped_set),
    .pattern_err_i   (pattern_err),
    .result_count_i  (result_count),
    .match_wait_i    (match_wait),
    .run_done_i      (run_done),
    .result_err_i    (result_err),
    .timeout_err_i   (timeout_err),
    .fail_count_i    (fail_count),
    .pin_fail_count_i(pin_fail_count),
    .capture_count_i (capture_count),
    .overflow_i      (overflow),
    .overflow_set_i  (overflow_set),
    .irq_o           (irq_o)
  );

  // ==========================================================================
  // Fetch
  // ==========================================================================
  tmu_ps_fetch u_fetch (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .ctrl_i      (ctrl),
    .start_addr_i(cfg.start_addr),
    .decision_i  (decision),
    .stop_take_i (stop_take),
    .lq_valid_o  (lq_valid),
    .lq_entry_o  (lq_entry),
    .lq_pop_i    (lq_pop),
    .pm_req_i    (pm_req),
    .pm_ready_o  (pm_ready),
    .pm_rdata_o  (pm_rdata)
  );

  // ==========================================================================
  // Emitter
  // ==========================================================================
  tmu_ps_emit u_emit (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .ctrl_i        (ctrl),
    .pad_set_i     (cfg.pad_set),
    .lq_valid_i    (lq_valid),
    .lq_entry_i    (lq_entry),
    .lq_pop_o      (lq_pop),
    .stop_take_i   (stop_take),
    .vec_valid_o   (vec_valid_o),
    .vec_ready_i   (vec_ready_i),
    .vec_data_o    (vec_data_o),
    .track_push_o  (track_push),
    .track_full_i  (track_full),
    .vector_count_o(vector_count),
    .wrap_o        (wrap),
    .end_sent_o    (end_sent),
    .stopped_o     (stopped),
    .stopped_set_o (stopped_set),
    .pattern_err_o (pattern_err)
  );

  // ==========================================================================
  // Result tracker
  // ==========================================================================
  tmu_ps_track u_track (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .ctrl_i          (ctrl),
    .local_mode_i    (cfg.local_mode),
    .stop_on_fail_i  (cfg.stop_on_fail),
    .track_push_i    (track_push),
    .track_full_o    (track_full),
    .res_valid_i     (res_valid_i),
    .res_data_i      (res_data_i),
    .res_last_i      (res_last_i),
    .verdict_ready_o (verdict_ready_o),
    .verdict_pass_o  (verdict_pass_o),
    .decision_valid_i(decision_valid_i),
    .decision_pass_i (decision_pass_i),
    .stop_req_o      (stop_req_o),
    .stop_i          (stop_i),
    .decision_o      (decision),
    .stop_take_o     (stop_take),
    .fail_o          (fail),
    .result_count_o  (result_count),
    .match_wait_o    (match_wait),
    .run_done_o      (run_done),
    .result_err_o    (result_err),
    .timeout_err_o   (timeout_err)
  );

  // ==========================================================================
  // Fail capture
  // ==========================================================================
  tmu_ps_capture u_capture (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .ctrl_i          (ctrl),
    .fail_i          (fail),
    .cap_req_i       (cap_req),
    .cap_ready_o     (cap_ready),
    .cap_rdata_o     (cap_rdata),
    .fail_count_o    (fail_count),
    .pin_fail_count_o(pin_fail_count),
    .capture_count_o (capture_count),
    .overflow_o      (overflow),
    .overflow_set_o  (overflow_set)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT(a_neutral_idle, !ctrl.running |-> verdict_ready_o && verdict_pass_o && !stop_req_o,
              clk_i, rst_n)
  `TMU_ASSERT(a_no_vector_idle, !ctrl.running |-> !vec_valid_o, clk_i, rst_n)
  `TMU_ASSERT(a_vector_hold, vec_valid_o && !vec_ready_i && !ctrl.flush |=> vec_valid_o && $stable
                             (vec_data_o), clk_i, rst_n)

  // Resets in a run and in a match wait. These take no disable condition,
  // because the reset is the event they count.
  `TMU_COVER(c_reset_running, ctrl.running ##1 !rst_n, clk_i, 1'b1)
  `TMU_COVER(c_reset_match_wait, match_wait ##1 !rst_n, clk_i, 1'b1)

  // pprot_i is part of the APB4 port set and carries no meaning here
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

endmodule
