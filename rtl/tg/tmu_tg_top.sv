// ============================================================================
// tmu_tg_top.sv : edge-placement timing generator, one pin group
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_top
  import tmu_tg_pkg::*;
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

  // Vector stream
  input  logic       vec_valid_i,
  output logic       vec_ready_o,
  input  tg_vector_t vec_data_i,

  // Synchronous start of all instances
  input logic start_i,

  // Result stream, no backpressure
  output logic       res_valid_o,
  output tg_result_t res_data_o,
  output logic       res_last_o,

  // Timing macro
  output tg_event_t  [TG_PINS-1:0][TG_CHANS-1:0] event_o,
  output tg_event_t                              ref_event_o,
  input  tg_return_t [TG_PINS-1:0][TG_LANES-1:0] return_i,
  output fixture_e                               fixture_o,

  // Trigger
  output logic trig_o,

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

  // Error sources, in the order the register file indexes them
  localparam int unsigned ErrUnderrun = 0;
  localparam int unsigned ErrAbort = 1;
  localparam int unsigned ErrRob = 2;
  localparam int unsigned ErrTiming = 3;
  localparam int unsigned ErrMacro = ErrTiming + TG_PINS;
  localparam int unsigned ErrCal = ErrMacro + TG_PINS;
  localparam int unsigned ErrSources = ErrCal + TG_PINS;
  localparam int unsigned ErrFatal = ErrCal;

  // control
  tg_cmd_t                                                         cmd;
  tg_state_e                                                       state;
  logic           [FIFO_LEVEL_W-1:0]                               fifo_level;
  logic                                                            end_taken;
  logic           [     CYCLE_W-1:0]                               now;
  logic                                                            abort;
  logic                                                            drivers_off;
  logic                                                            run_done;
  logic                                                            cal_start;
  logic                                                            cal_done;
  logic                                                            fatal;
  tg_error_t      [  ErrSources-1:0]                               errors;

  // tables
  tg_period_wr_t                                                   period_wr;
  logic           [       SET_W-1:0]                               period_rd_set;
  logic           [    PERIOD_W-1:0]                               period_rd_data;
  tg_table_req_t                                                   table_req;
  logic           [     TG_PINS-1:0]                               table_ready;
  logic           [     TG_PINS-1:0][APB_DATA_W-1:0]               table_rdata;
  tg_deskew_wr_t  [     TG_PINS-1:0]                               reg_deskew_wr;
  tg_deskew_wr_t  [     TG_PINS-1:0]                               cal_deskew_wr;
  logic           [     TG_PINS-1:0][  TG_CHANS-1:0][DESKEW_W-1:0] deskew;

  // vector path
  tg_issue_t                                                       issue;
  logic                                                            issue_trig;
  logic                                                            trig_idle;
  logic           [     TG_PINS-1:0]                               pin_idle;
  tg_outcome_t    [     TG_PINS-1:0][  TG_LANES-1:0]               outcome;
  logic                                                            last_result;

  // calibration
  tg_cal_cfg_t                                                     cal_cfg;
  tg_cal_vector_t                                                  cal_vector;
  tg_cal_ctrl_t                                                    cal_ctrl;
  logic           [     TG_PINS-1:0][  OFFSET_W-1:0]               cal_time;
  logic           [     TG_PINS-1:0]                               cal_active;
  tg_sample_t     [     TG_PINS-1:0]                               cal_sample;
  cal_status_e    [     TG_PINS-1:0][  TG_CHANS-1:0]               cal_status;

  // ==========================================================================
  // Register file
  // ==========================================================================
  tmu_tg_regs #(
    .ERR_SOURCES(ErrSources)
  ) u_regs (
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
    .state_i         (state),
    .fifo_level_i    (fifo_level),
    .end_taken_i     (end_taken),
    .cmd_o           (cmd),
    .period_wr_o     (period_wr),
    .period_rd_set_o (period_rd_set),
    .period_rd_data_i(period_rd_data),
    .table_req_o     (table_req),
    .table_ready_i   (table_ready),
    .table_rdata_i   (table_rdata),
    .deskew_wr_o     (reg_deskew_wr),
    .deskew_i        (deskew),
    .cal_cfg_o       (cal_cfg),
    .cal_status_i    (cal_status),
    .issue_valid_i   (issue.valid),
    .res_valid_i     (res_valid_o),
    .res_data_i      (res_data_o),
    .errors_i        (errors),
    .run_done_i      (run_done),
    .cal_done_i      (cal_done),
    .irq_o           (irq_o)
  );

  // ==========================================================================
  // Period generator
  // ==========================================================================
  always_comb begin
    fatal = 1'b0;
    for (int source = 0; source < int'(ErrFatal); source++) begin
      fatal |= errors[source].valid;
    end
  end

  tmu_tg_period u_period (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cmd_i           (cmd),
    .start_i         (start_i),
    .vec_valid_i     (vec_valid_i),
    .vec_ready_o     (vec_ready_o),
    .vec_data_i      (vec_data_i),
    .period_wr_i     (period_wr),
    .period_rd_set_i (period_rd_set),
    .period_rd_data_o(period_rd_data),
    .cal_cfg_i       (cal_cfg),
    .cal_vector_i    (cal_vector),
    .pins_idle_i     (&pin_idle),
    .trig_idle_i     (trig_idle),
    .last_result_i   (last_result),
    .fatal_i         (fatal),
    .issue_o         (issue),
    .issue_trig_o    (issue_trig),
    .now_o           (now),
    .state_o         (state),
    .fifo_level_o    (fifo_level),
    .end_taken_o     (end_taken),
    .abort_o         (abort),
    .drivers_off_o   (drivers_off),
    .run_done_o      (run_done),
    .cal_start_o     (cal_start),
    .cal_done_o      (cal_done),
    .underrun_err_o  (errors[ErrUnderrun]),
    .abort_err_o     (errors[ErrAbort])
  );

  // ==========================================================================
  // Trigger output
  // ==========================================================================
  tmu_tg_trig u_trig (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .now_i       (now),
    .issue_i     (issue),
    .issue_trig_i(issue_trig),
    .abort_i     (abort),
    .trig_o      (trig_o),
    .idle_o      (trig_idle)
  );

  // ==========================================================================
  // Pin slices
  // ==========================================================================
  for (genvar pin = 0; pin < TG_PINS; pin++) begin : g_pin
    tmu_tg_pin #(
      .PIN(pin)
    ) u_pin (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .state_i        (state),
      .now_i          (now),
      .issue_i        (issue),
      .abort_i        (abort),
      .drivers_off_i  (drivers_off),
      .table_req_i    (table_req),
      .table_ready_o  (table_ready[pin]),
      .table_rdata_o  (table_rdata[pin]),
      .reg_deskew_wr_i(reg_deskew_wr[pin]),
      .cal_deskew_wr_i(cal_deskew_wr[pin]),
      .deskew_o       (deskew[pin]),
      .cal_ctrl_i     (cal_ctrl),
      .cal_time_i     (cal_time[pin]),
      .cal_active_i   (cal_active[pin]),
      .event_o        (event_o[pin]),
      .return_i       (return_i[pin]),
      .outcome_o      (outcome[pin]),
      .sample_o       (cal_sample[pin]),
      .timing_err_o   (errors[ErrTiming+pin]),
      .macro_err_o    (errors[ErrMacro+pin]),
      .idle_o         (pin_idle[pin])
    );
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  tmu_tg_result u_result (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .state_i      (state),
    .issue_i      (issue),
    .abort_i      (abort),
    .outcome_i    (outcome),
    .res_valid_o  (res_valid_o),
    .res_data_o   (res_data_o),
    .res_last_o   (res_last_o),
    .last_result_o(last_result),
    .rob_err_o    (errors[ErrRob])
  );

  // ==========================================================================
  // Calibration engine
  // ==========================================================================
  tmu_tg_cal u_cal (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .state_i     (state),
    .now_i       (now),
    .cal_start_i (cal_start),
    .abort_i     (abort),
    .cal_cfg_i   (cal_cfg),
    .issue_i     (issue),
    .cal_vector_o(cal_vector),
    .cal_ctrl_o  (cal_ctrl),
    .cal_time_o  (cal_time),
    .cal_active_o(cal_active),
    .sample_i    (cal_sample),
    .deskew_wr_o (cal_deskew_wr),
    .cal_status_o(cal_status),
    .cal_err_o   (errors[ErrCal+:TG_PINS]),
    .ref_event_o (ref_event_o),
    .fixture_o   (fixture_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT(a_one_start_source, !(cal_start && issue.valid && !issue.cal), clk_i, rst_n)
  `TMU_ASSERT(a_result_in_run, res_valid_o |-> (state == ST_RUNNING || state == ST_DRAINING),
              clk_i, rst_n)
  `TMU_ASSERT(a_trig_in_run, trig_o |-> state == ST_RUNNING, clk_i, rst_n)

  // Resets in each state. These take no disable condition, because the reset
  // is the event they count.
  `TMU_COVER(c_reset_armed, (state == ST_ARMED) ##1 !rst_n, clk_i, 1'b1)
  `TMU_COVER(c_reset_running, (state == ST_RUNNING) ##1 !rst_n, clk_i, 1'b1)
  `TMU_COVER(c_reset_calibrating, (state == ST_CALIBRATING) ##1 !rst_n, clk_i, 1'b1)

  // pprot_i is part of the APB4 port set and carries no meaning here
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

endmodule
