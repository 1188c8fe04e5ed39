// ============================================================================
// tmu_edge_seq_formal.sv : free environment for the sequencer progress proof
// ============================================================================

// Largest TIMEOUT and REPS that the environment hands over
`ifndef EDGE_SEQ_TIMEOUT_MAX
`define EDGE_SEQ_TIMEOUT_MAX 15
`endif
`ifndef EDGE_SEQ_REPS_MAX
`define EDGE_SEQ_REPS_MAX 3
`endif

module tmu_edge_seq_formal
  import tmu_pkg::*;
(
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input logic                                  head_valid_i,
  input tmu_job_t                              head_job_i,
  input logic                                  abort_i,
  input logic                                  trigger_i,
  input logic     [NUM_LINES-1:0]              dec_anyset_i,
  input logic     [NUM_LINES-1:0][COUNT_W-1:0] dec_count_i,
  input logic     [NUM_LINES-1:0]              dec_nonmono_i,
  input logic     [NUM_LINES-1:0]              dec_overrun_i,
  input logic     [NUM_LINES-1:0]              level_i,
  input logic     [NUM_LINES-1:0]              rise_i,
  input logic     [  STAMP_W-1:0]              coarse_count_i,
  input logic     [NUM_LINES-1:0]              pair_valid_i,
  input logic     [NUM_LINES-1:0][STAMP_W-1:0] pair_main_i,
  input logic     [NUM_LINES-1:0][STAMP_W-1:0] pair_ps_i,
  input logic     [NUM_LINES-1:0]              pair_ok_i,
  input logic                                  cal_want_i,
  input logic                                  swap_pending_i,
  input logic                                  credit_return_i,
  input logic                                  bank_release_i
);

  localparam int unsigned COARSE_W = 4;
  localparam int unsigned TIMEOUT_MAX = `EDGE_SEQ_TIMEOUT_MAX;
  localparam int unsigned REPS_MAX = `EDGE_SEQ_REPS_MAX;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  logic                                  pop;
  logic                                  busy;
  logic                                  wait_trig;
  logic                                  missed_trig;
  logic      [NUM_LINES-1:0][CHAN_W-1:0] line_sel;
  logic      [NUM_LINES-1:0]             line_invert;
  logic      [NUM_LINES-1:0]             line_osc;
  logic      [NUM_LINES-1:0]             line_clear;
  logic                                  cal_grant;
  logic                                  job_boundary;
  logic                                  meas_valid;
  tmu_meas_t                             meas;

  tmu_edge_seq #(
    .COARSE_W(COARSE_W)
  ) u_edge_seq (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .head_valid_i   (head_valid_i),
    .head_job_i     (head_job_i),
    .pop_o          (pop),
    .abort_i        (abort_i),
    .trigger_i      (trigger_i),
    .busy_o         (busy),
    .wait_trig_o    (wait_trig),
    .missed_trig_o  (missed_trig),
    .line_sel_o     (line_sel),
    .line_invert_o  (line_invert),
    .line_osc_o     (line_osc),
    .line_clear_o   (line_clear),
    .dec_anyset_i   (dec_anyset_i),
    .dec_count_i    (dec_count_i),
    .dec_nonmono_i  (dec_nonmono_i),
    .dec_overrun_i  (dec_overrun_i),
    .level_i        (level_i),
    .rise_i         (rise_i),
    .coarse_count_i (coarse_count_i),
    .pair_valid_i   (pair_valid_i),
    .pair_main_i    (pair_main_i),
    .pair_ps_i      (pair_ps_i),
    .pair_ok_i      (pair_ok_i),
    .cal_want_i     (cal_want_i),
    .cal_grant_o    (cal_grant),
    .swap_pending_i (swap_pending_i),
    .job_boundary_o (job_boundary),
    .credit_return_i(credit_return_i),
    .bank_release_i (bank_release_i),
    .meas_valid_o   (meas_valid),
    .meas_o         (meas)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Formal-only initial value, every trace starts in reset
  logic init_q = 1'b1;
  logic legal_job;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // A descriptor that the register file accepts, at the proof's small sizes
  assign legal_job = (head_job_i.mode != 3'd7)
                   && (head_job_i.reps != '0) && (head_job_i.reps <= REPS_W'(REPS_MAX))
                   && (head_job_i.timeout != '0)
                   && (head_job_i.timeout <= TIMEOUT_W'(TIMEOUT_MAX))
                   && (head_job_i.start.ordinal != '0)
                   && ((head_job_i.stop.ordinal != '0) || mode_is_ratio(
    head_job_i.mode
  ));

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (pop) begin
      assume (legal_job);
    end
  end

endmodule
