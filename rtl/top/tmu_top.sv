// ============================================================================
// tmu_top.sv : time-measurement unit, one instance per pin group
// ============================================================================

`include "tmu_assert.svh"

module tmu_top
  import tmu_pkg::*;
#(
  parameter int unsigned COARSE_W      = 24,
  parameter int unsigned CAL_HITS_LOG2 = 23
) (
  // Clocks and resets
  input logic clk_i,
  input logic rst_ni,
  input logic clk_ps_i,
  input logic rst_ps_ni,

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

  // Result stream
  output logic        tvalid_o,
  input  logic        tready_i,
  output logic [63:0] tdata_o,
  output logic        tlast_o,

  // Sequencer trigger and interrupt
  input  logic trigger_i,
  output logic irq_o,

  // Timing macro
  output logic [NUM_LINES-1:0][  CHAN_W-1:0] line_sel_o,
  output logic [NUM_LINES-1:0]               line_invert_o,
  output logic [NUM_LINES-1:0]               line_osc_o,
  output logic [NUM_LINES-1:0]               line_clear_o,
  input  logic [NUM_LINES-1:0][NUM_TAPS-1:0] line_word_i,
  input  logic [NUM_LINES-1:0]               line_level_i
);

  // ==========================================================================
  // Resets
  // ==========================================================================
  logic rst_n;
  logic rst_ps_n;

  tmu_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  tmu_rst_sync u_rst_sync_ps (
    .clk_i (clk_ps_i),
    .rst_ni(rst_ps_ni),
    .rst_no(rst_ps_n)
  );

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // register file and queue
  logic                                             push_valid;
  tmu_job_t                                         push_job;
  logic                                             queue_full;
  logic            [QUEUE_LEVEL_W-1:0]              queue_level;
  logic                                             head_valid;
  tmu_job_t                                         head_job;
  logic                                             head_pop;
  logic                                             abort;
  logic                                             flush;
  logic                                             cal_start;
  logic                                             cal_stop;
  logic                                             cal_swap;
  logic                                             cal_continuous;
  logic                                             cal_report;
  logic            [  PERIOD_FS_W-1:0]              period_fs;
  logic            [    TAP_NOM_W-1:0]              tap_nominal;

  // sequencer status
  logic                                             seq_busy;
  logic                                             seq_wait_trig;
  logic                                             missed_trig;

  // decoders
  logic            [    NUM_LINES-1:0]              dec_anyset;
  logic            [    NUM_LINES-1:0][COUNT_W-1:0] dec_count;
  logic            [    NUM_LINES-1:0]              dec_nonmono;
  logic            [    NUM_LINES-1:0]              dec_overrun;

  // coarse unit
  logic            [    NUM_LINES-1:0]              level;
  logic            [    NUM_LINES-1:0]              rise;
  logic            [      STAMP_W-1:0]              coarse_count;
  logic            [    NUM_LINES-1:0]              pair_valid;
  logic            [    NUM_LINES-1:0][STAMP_W-1:0] pair_main;
  logic            [    NUM_LINES-1:0][STAMP_W-1:0] pair_ps;
  logic            [    NUM_LINES-1:0]              pair_ok;

  // calibration
  logic                                             cal_want;
  logic                                             cal_grant;
  logic                                             swap_pending;
  logic                                             job_boundary;
  logic                                             lookup_idle;
  logic                                             lookup_valid;
  logic            [    NUM_LINES-1:0][COUNT_W-1:0] lookup_count;
  logic            [    NUM_LINES-1:0][ FINE_W-1:0] lookup_fine;
  tmu_cal_status_t                                  cal_status;
  logic            [       HITS_W-1:0]              cal_hits;
  logic                                             cal_done;
  logic                                             cal_rec_valid;
  logic            [             63:0]              cal_rec_data;
  logic                                             cal_rec_last;
  logic                                             cal_rec_ready;
  logic                                             cal_rec_held;

  // measurement path
  logic                                             meas_valid;
  tmu_meas_t                                        meas;
  logic                                             credit_return;
  logic                                             result_valid;
  tmu_result_t                                      result;
  logic                                             result_ready;
  logic                                             bank_release;
  logic                                             stats_rec_valid;
  logic            [             63:0]              stats_rec_data;
  logic                                             stats_rec_last;
  logic                                             stats_rec_ready;

  // events
  logic                                             err_valid;
  tmu_err_info_t                                    err_info;
  logic                                             meas_err;
  logic                                             job_done;
  logic                                             job_err;

  // ==========================================================================
  // Register file and job queue
  // ==========================================================================
  tmu_regfile u_regfile (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .paddr_i         (paddr_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .pprot_i         (pprot_i),
    .pready_o        (pready_o),
    .prdata_o        (prdata_o),
    .pslverr_o       (pslverr_o),
    .push_valid_o    (push_valid),
    .push_job_o      (push_job),
    .queue_full_i    (queue_full),
    .queue_level_i   (queue_level),
    .abort_o         (abort),
    .flush_o         (flush),
    .cal_start_o     (cal_start),
    .cal_stop_o      (cal_stop),
    .cal_swap_o      (cal_swap),
    .cal_continuous_o(cal_continuous),
    .cal_report_o    (cal_report),
    .period_fs_o     (period_fs),
    .tap_nominal_o   (tap_nominal),
    .seq_busy_i      (seq_busy),
    .seq_wait_trig_i (seq_wait_trig),
    .missed_trig_i   (missed_trig),
    .cal_status_i    (cal_status),
    .cal_hits_i      (cal_hits),
    .cal_done_i      (cal_done),
    .err_valid_i     (err_valid),
    .err_info_i      (err_info),
    .meas_err_i      (meas_err),
    .job_done_i      (job_done),
    .job_err_i       (job_err),
    .irq_o           (irq_o)
  );

  tmu_job_queue u_job_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .push_valid_i(push_valid),
    .push_job_i  (push_job),
    .full_o      (queue_full),
    .level_o     (queue_level),
    .head_valid_o(head_valid),
    .head_job_o  (head_job),
    .pop_i       (head_pop),
    .flush_i     (flush)
  );

  // ==========================================================================
  // Edge selector sequencer
  // ==========================================================================
  tmu_edge_seq #(
    .COARSE_W(COARSE_W)
  ) u_edge_seq (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .head_valid_i   (head_valid),
    .head_job_i     (head_job),
    .pop_o          (head_pop),
    .abort_i        (abort),
    .trigger_i      (trigger_i),
    .busy_o         (seq_busy),
    .wait_trig_o    (seq_wait_trig),
    .missed_trig_o  (missed_trig),
    .line_sel_o     (line_sel_o),
    .line_invert_o  (line_invert_o),
    .line_osc_o     (line_osc_o),
    .line_clear_o   (line_clear_o),
    .dec_anyset_i   (dec_anyset),
    .dec_count_i    (dec_count),
    .dec_nonmono_i  (dec_nonmono),
    .dec_overrun_i  (dec_overrun),
    .level_i        (level),
    .rise_i         (rise),
    .coarse_count_i (coarse_count),
    .pair_valid_i   (pair_valid),
    .pair_main_i    (pair_main),
    .pair_ps_i      (pair_ps),
    .pair_ok_i      (pair_ok),
    .cal_want_i     (cal_want),
    .cal_grant_o    (cal_grant),
    .swap_pending_i (swap_pending),
    .job_boundary_o (job_boundary),
    .credit_return_i(credit_return),
    .bank_release_i (bank_release),
    .meas_valid_o   (meas_valid),
    .meas_o         (meas)
  );

  // ==========================================================================
  // Thermometer decoders
  // ==========================================================================
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_dec
    tmu_therm_decoder u_therm_decoder (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .word_i   (line_word_i[line]),
      .anyset_o (dec_anyset[line]),
      .count_o  (dec_count[line]),
      .nonmono_o(dec_nonmono[line]),
      .overrun_o(dec_overrun[line])
    );
  end

  // ==========================================================================
  // Coarse counters and synchronizers
  // ==========================================================================
  tmu_coarse #(
    .COARSE_W(COARSE_W)
  ) u_coarse (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .clk_ps_i    (clk_ps_i),
    .rst_ps_ni   (rst_ps_n),
    .level_i     (line_level_i),
    .level_o     (level),
    .rise_o      (rise),
    .count_o     (coarse_count),
    .pair_valid_o(pair_valid),
    .pair_main_o (pair_main),
    .pair_ps_o   (pair_ps),
    .pair_ok_o   (pair_ok)
  );

  // ==========================================================================
  // Code-density calibration and fine lookup
  // ==========================================================================
  tmu_cal #(
    .HITS_LOG2(CAL_HITS_LOG2)
  ) u_cal (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .start_i       (cal_start),
    .stop_i        (cal_stop),
    .swap_i        (cal_swap),
    .continuous_i  (cal_continuous),
    .report_i      (cal_report),
    .tap_nominal_i (tap_nominal),
    .status_o      (cal_status),
    .hits_o        (cal_hits),
    .done_o        (cal_done),
    .want_o        (cal_want),
    .grant_i       (cal_grant),
    .dec_count_i   (dec_count),
    .swap_pending_o(swap_pending),
    .job_boundary_i(job_boundary),
    .lookup_idle_i (lookup_idle),
    .lookup_valid_i(lookup_valid),
    .lookup_count_i(lookup_count),
    .lookup_fine_o (lookup_fine),
    .rec_valid_o   (cal_rec_valid),
    .rec_data_o    (cal_rec_data),
    .rec_last_o    (cal_rec_last),
    .rec_ready_i   (cal_rec_ready),
    .rec_held_i    (cal_rec_held)
  );

  // ==========================================================================
  // Interval assembler
  // ==========================================================================
  tmu_assembler #(
    .COARSE_W(COARSE_W)
  ) u_assembler (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .meas_valid_i   (meas_valid),
    .meas_i         (meas),
    .credit_return_o(credit_return),
    .period_fs_i    (period_fs),
    .lookup_valid_o (lookup_valid),
    .lookup_count_o (lookup_count),
    .lookup_fine_i  (lookup_fine),
    .lookup_idle_o  (lookup_idle),
    .result_valid_o (result_valid),
    .result_o       (result),
    .result_ready_i (result_ready)
  );

  // ==========================================================================
  // Statistics and output
  // ==========================================================================
  tmu_stats u_stats (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .result_valid_i(result_valid),
    .result_i      (result),
    .result_ready_o(result_ready),
    .bank_release_o(bank_release),
    .rec_valid_o   (stats_rec_valid),
    .rec_data_o    (stats_rec_data),
    .rec_last_o    (stats_rec_last),
    .rec_ready_i   (stats_rec_ready),
    .err_valid_o   (err_valid),
    .err_info_o    (err_info),
    .meas_err_o    (meas_err),
    .job_done_o    (job_done),
    .job_err_o     (job_err)
  );

  tmu_stream_out u_stream_out (
    .clk_i    (clk_i),
    .rst_ni   (rst_n),
    .a_valid_i(stats_rec_valid),
    .a_data_i (stats_rec_data),
    .a_last_i (stats_rec_last),
    .a_ready_o(stats_rec_ready),
    .b_valid_i(cal_rec_valid),
    .b_data_i (cal_rec_data),
    .b_last_i (cal_rec_last),
    .b_ready_o(cal_rec_ready),
    .b_held_o (cal_rec_held),
    .tvalid_o (tvalid_o),
    .tready_i (tready_i),
    .tdata_o  (tdata_o),
    .tlast_o  (tlast_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT(a_stream_hold, tvalid_o && !tready_i |=> tvalid_o && $stable(tdata_o) && $stable
                             (tlast_o), clk_i, rst_n)
  `TMU_ASSERT(a_no_pready_in_reset, !rst_n |-> !pready_o, clk_i, 1'b1)

  `TMU_COVER(c_reset_with_records, !rst_n && $past(rst_n) && $past(tvalid_o), clk_ps_i, rst_ps_n)

endmodule
