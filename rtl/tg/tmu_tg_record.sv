// ============================================================================
// tmu_tg_record.sv : run counts, first fail and error record
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_record
  import tmu_tg_pkg::*;
#(
  parameter int unsigned ERR_SOURCES = 27
) (
  input logic clk_i,
  input logic rst_ni,
  input logic counts_clear_i,

  // Issue, results and error reports
  input logic                         issue_valid_i,
  input logic                         res_valid_i,
  input tg_result_t                   res_data_i,
  input tg_error_t  [ERR_SOURCES-1:0] errors_i,

  // Counts and first fail
  output logic [  SEQ_W-1:0] vector_count_o,
  output logic [  SEQ_W-1:0] result_count_o,
  output logic [  SEQ_W-1:0] fail_count_o,
  output logic               first_fail_valid_o,
  output logic [TG_PINS-1:0] first_fail_mask_o,
  output logic [  SEQ_W-1:0] first_fail_vector_o,

  // First error since the last clear
  output err_code_e              err_code_o,
  output logic      [       3:0] err_cause_o,
  output logic      [ PIN_W-1:0] err_pin_o,
  output logic      [CHAN_W-1:0] err_chan_o,
  output logic      [ SEQ_W-1:0] err_vector_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  // Error sources in the order of the top
  localparam int unsigned SRC_UNDERRUN = 0;
  localparam int unsigned SRC_ABORT = 1;
  localparam int unsigned SRC_ROB = 2;
  localparam int unsigned SRC_TIMING = 3;
  localparam int unsigned SRC_MACRO = SRC_TIMING + TG_PINS;
  localparam int unsigned SRC_CAL = SRC_MACRO + TG_PINS;
  localparam int unsigned SRC_COUNT = SRC_CAL + TG_PINS;

  // Selection ranks, highest priority first
  localparam int unsigned RANK_UNDERRUN = 0;
  localparam int unsigned RANK_TIMING_FIRST = 1;
  localparam int unsigned RANK_ROB = 2;
  localparam int unsigned RANK_TIMING_LATE = 3;
  localparam int unsigned RANK_TIMING = 4;
  localparam int unsigned RANK_MACRO = RANK_TIMING + TG_PINS - 1;
  localparam int unsigned RANK_ABORT = RANK_MACRO + TG_PINS;
  localparam int unsigned RANK_CAL_NOT_FOUND = RANK_ABORT + 1;
  localparam int unsigned RANK_CAL_RANGE = RANK_CAL_NOT_FOUND + TG_PINS;
  localparam int unsigned RANKS = RANK_CAL_RANGE + TG_PINS;

  typedef struct packed {
    err_code_e         code;
    logic [3:0]        cause;
    logic [PIN_W-1:0]  pin;
    logic [CHAN_W-1:0] chan;
    logic [SEQ_W-1:0]  vector;
  } err_record_t;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic                          result_fail;
  logic        [      SEQ_W-1:0] vector_count_d;
  logic        [      SEQ_W-1:0] vector_count_q;
  logic        [      SEQ_W-1:0] result_count_d;
  logic        [      SEQ_W-1:0] result_count_q;
  logic        [      SEQ_W-1:0] fail_count_d;
  logic        [      SEQ_W-1:0] fail_count_q;
  logic                          first_fail_valid_d;
  logic                          first_fail_valid_q;
  logic        [    TG_PINS-1:0] first_fail_mask_d;
  logic        [    TG_PINS-1:0] first_fail_mask_q;
  logic        [      SEQ_W-1:0] first_fail_vector_d;
  logic        [      SEQ_W-1:0] first_fail_vector_q;

  logic        [      RANKS-1:0] rank_req;
  logic        [      RANKS-1:0] rank_grant;
  logic        [ERR_SOURCES-1:0] source_grant;
  logic                          timing_before_rob;
  tg_error_t                     err_new;
  logic                          err_new_valid;
  err_record_t                   err_d;
  err_record_t                   err_q;

  // ==========================================================================
  // Counts and first fail
  // ==========================================================================

  assign result_fail = res_valid_i && (res_data_i.fail != '0);

  // The increments start from the flops, and the clear selects late
  always_comb begin
    vector_count_d      = vector_count_q + SEQ_W'(issue_valid_i);
    result_count_d      = result_count_q + SEQ_W'(res_valid_i);
    fail_count_d        = fail_count_q + SEQ_W'(result_fail);
    first_fail_valid_d  = first_fail_valid_q;
    first_fail_mask_d   = first_fail_mask_q;
    first_fail_vector_d = first_fail_vector_q;
    if (result_fail && !first_fail_valid_q) begin
      first_fail_valid_d  = 1'b1;
      first_fail_mask_d   = res_data_i.fail;
      first_fail_vector_d = result_count_q;
    end

    if (counts_clear_i) begin
      vector_count_d      = SEQ_W'(issue_valid_i);
      result_count_d      = SEQ_W'(res_valid_i);
      fail_count_d        = SEQ_W'(result_fail);
      first_fail_valid_d  = result_fail;
      first_fail_mask_d   = result_fail ? res_data_i.fail : '0;
      first_fail_vector_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_count_q      <= '0;
      result_count_q      <= '0;
      fail_count_q        <= '0;
      first_fail_valid_q  <= 1'b0;
      first_fail_mask_q   <= '0;
      first_fail_vector_q <= '0;
    end else begin
      vector_count_q      <= vector_count_d;
      result_count_q      <= result_count_d;
      fail_count_q        <= fail_count_d;
      first_fail_valid_q  <= first_fail_valid_d;
      first_fail_mask_q   <= first_fail_mask_d;
      first_fail_vector_q <= first_fail_vector_d;
    end
  end

  assign vector_count_o      = vector_count_q;
  assign result_count_o      = result_count_q;
  assign fail_count_o        = fail_count_q;
  assign first_fail_valid_o  = first_fail_valid_q;
  assign first_fail_mask_o   = first_fail_mask_q;
  assign first_fail_vector_o = first_fail_vector_q;

  // Result fields other than the fail mask are not counted
  logic unused_result;
  assign unused_result = ^{res_data_i.error, res_data_i.seq, res_data_i.compared};

  // ==========================================================================
  // Error record
  // ==========================================================================

  // The ranks follow code, then pin. Each source has a fixed code and pin,
  // except that the reorder buffer and pin 0 share code and pin, so their
  // order also needs the channel and cause.
  assign timing_before_rob = ({errors_i[SRC_TIMING].chan, errors_i[SRC_TIMING].cause} <
                              {errors_i[SRC_ROB].chan, errors_i[SRC_ROB].cause});

  always_comb begin
    rank_req                    = '0;
    rank_req[RANK_UNDERRUN]     = errors_i[SRC_UNDERRUN].valid;
    rank_req[RANK_TIMING_FIRST] = errors_i[SRC_TIMING].valid && timing_before_rob;
    rank_req[RANK_ROB]          = errors_i[SRC_ROB].valid;
    rank_req[RANK_TIMING_LATE]  = errors_i[SRC_TIMING].valid && !timing_before_rob;
    rank_req[RANK_ABORT]        = errors_i[SRC_ABORT].valid;
    for (int pin = 1; pin < TG_PINS; pin++) begin
      rank_req[RANK_TIMING+pin-1] = errors_i[SRC_TIMING+pin].valid;
    end
    for (int pin = 0; pin < TG_PINS; pin++) begin
      rank_req[RANK_MACRO+pin] = errors_i[SRC_MACRO+pin].valid;
      rank_req[RANK_CAL_NOT_FOUND+pin] = errors_i[SRC_CAL+pin].valid &&
                                         (errors_i[SRC_CAL+pin].code == ERR_CAL_NOT_FOUND);
      rank_req[RANK_CAL_RANGE+pin] = errors_i[SRC_CAL+pin].valid &&
                                     (errors_i[SRC_CAL+pin].code == ERR_CAL_RANGE);
    end
  end

  // First request wins
  always_comb begin
    logic taken;
    taken      = 1'b0;
    rank_grant = '0;
    for (int rank = 0; rank < RANKS; rank++) begin
      rank_grant[rank] = rank_req[rank] && !taken;
      taken            = taken || rank_req[rank];
    end
  end

  always_comb begin
    source_grant               = '0;
    source_grant[SRC_UNDERRUN] = rank_grant[RANK_UNDERRUN];
    source_grant[SRC_ABORT]    = rank_grant[RANK_ABORT];
    source_grant[SRC_ROB]      = rank_grant[RANK_ROB];
    source_grant[SRC_TIMING]   = rank_grant[RANK_TIMING_FIRST] || rank_grant[RANK_TIMING_LATE];
    for (int pin = 1; pin < TG_PINS; pin++) begin
      source_grant[SRC_TIMING+pin] = rank_grant[RANK_TIMING+pin-1];
    end
    for (int pin = 0; pin < TG_PINS; pin++) begin
      source_grant[SRC_MACRO+pin] = rank_grant[RANK_MACRO+pin];
      source_grant[SRC_CAL+pin]   = rank_grant[RANK_CAL_NOT_FOUND+pin] ||
                                    rank_grant[RANK_CAL_RANGE+pin];
    end
  end

  // One-hot select of the winning report
  always_comb begin
    err_new = '0;
    for (int source = 0; source < ERR_SOURCES; source++) begin
      err_new = err_new | (errors_i[source] & {$bits(tg_error_t) {source_grant[source]}});
    end
  end

  assign err_new_valid = (rank_req != '0);

  always_comb begin
    err_d = counts_clear_i ? '0 : err_q;
    if (err_new_valid && (err_d.code == ERR_NONE)) begin
      err_d.code   = err_new.code;
      err_d.cause  = err_new.cause;
      err_d.pin    = err_new.pin;
      err_d.chan   = err_new.chan;
      err_d.vector = err_new.vector;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_code_o   = err_q.code;
  assign err_cause_o  = err_q.cause;
  assign err_pin_o    = err_q.pin;
  assign err_chan_o   = err_q.chan;
  assign err_vector_o = err_q.vector;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT_INIT(a_source_count, ERR_SOURCES == SRC_COUNT)

  `TMU_ASSERT(a_err_code_known, err_q.code <= ERR_CAL_RANGE, clk_i, rst_ni)
  `TMU_ASSERT(a_first_fail_mask, first_fail_valid_q == (first_fail_mask_q != '0), clk_i, rst_ni)
  `TMU_ASSERT(a_first_fail_counted, (fail_count_q != '0) |-> first_fail_valid_q, clk_i, rst_ni)
  `TMU_ASSERT(a_grant_one_hot, $onehot0(rank_grant), clk_i, rst_ni)
  `TMU_ASSERT(a_grant_source_one_hot, $onehot0(source_grant), clk_i, rst_ni)

  // Reports of each source carry the code and pin that the ranking assumes
  `TMU_ASSERT(a_underrun_source,
              errors_i[SRC_UNDERRUN].valid |-> errors_i[SRC_UNDERRUN].code == ERR_UNDERRUN, clk_i,
              rst_ni)
  `TMU_ASSERT(a_abort_source, errors_i[SRC_ABORT].valid |-> errors_i[SRC_ABORT].code == ERR_ABORT,
              clk_i, rst_ni)
  `TMU_ASSERT(
      a_rob_source,
      errors_i[SRC_ROB].valid |-> errors_i[SRC_ROB].code == ERR_TIMING && errors_i[SRC_ROB].cause == CAUSE_ROB_FULL && errors_i[SRC_ROB].pin == '0,
      clk_i, rst_ni)

  for (genvar pin = 0; pin < TG_PINS; pin++) begin : g_source_check
    `TMU_ASSERT(a_timing_source,
                errors_i[SRC_TIMING+pin].valid |->
                errors_i[SRC_TIMING+pin].code == ERR_TIMING &&
                errors_i[SRC_TIMING+pin].pin == PIN_W'(pin),
                clk_i, rst_ni)
    `TMU_ASSERT(a_macro_source,
                errors_i[SRC_MACRO+pin].valid |->
                errors_i[SRC_MACRO+pin].code == ERR_MACRO &&
                errors_i[SRC_MACRO+pin].pin == PIN_W'(pin),
                clk_i, rst_ni)
    `TMU_ASSERT(a_cal_source,
                errors_i[SRC_CAL+pin].valid |->
                (errors_i[SRC_CAL+pin].code == ERR_CAL_NOT_FOUND ||
                 errors_i[SRC_CAL+pin].code == ERR_CAL_RANGE) &&
                errors_i[SRC_CAL+pin].pin == PIN_W'(pin),
                clk_i, rst_ni)
  end

  `TMU_COVER(c_errors_meet, !$onehot0(rank_req), clk_i, rst_ni)
  `TMU_COVER(c_timing_before_rob, rank_grant[RANK_TIMING_FIRST] && rank_req[RANK_ROB], clk_i,
             rst_ni)
  `TMU_COVER(c_abort_with_error, errors_i[SRC_ABORT].valid && !$onehot(rank_req), clk_i, rst_ni)

endmodule
