// ============================================================================
// tmu_tg_result_formal.sv : result unit proof harness
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_result_formal
  import tmu_tg_pkg::*;
(
  input logic                                   clk_i,
  input logic                                   rst_ni,
  input tg_state_e                              state_i,
  input logic                                   issue_valid_i,
  input logic                                   issue_cal_i,
  input logic                                   issue_last_i,
  input pin_code_e [TG_PINS-1:0]                issue_codes_i,
  input logic                                   abort_i,
  input tg_outcome_t [TG_PINS-1:0][TG_LANES-1:0] outcome_i,
  input logic                                   watch_i
);

  localparam int unsigned OUT_W     = ROB_W + 1;
  localparam int unsigned WAIT_W    = 3;

  // A vector without compares can leave from its issue cycle plus six, so
  // its head may pop from the issue cycle plus five.
  localparam logic [WAIT_W-1:0] EMPTY_WAIT = WAIT_W'(ENTRY_LAT + RESULT_LAT - 2);

  // ==========================================================================
  // Unit under test
  // ==========================================================================
  tg_issue_t  issue;
  logic       res_valid;
  tg_result_t res_data;
  logic       res_last;
  logic       last_result;
  tg_error_t  rob_err;
  logic [SEQ_W-1:0] seq_q;

  always_comb begin
    issue       = '0;
    issue.valid = issue_valid_i;
    issue.cal   = issue_cal_i;
    issue.last  = issue_last_i;
    issue.seq   = seq_q;
    issue.codes = issue_codes_i;
  end

  tmu_tg_result u_result (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .state_i       (state_i),
    .issue_i       (issue),
    .abort_i       (abort_i),
    .outcome_i     (outcome_i),
    .res_valid_o   (res_valid),
    .res_data_o    (res_data),
    .res_last_o    (res_last),
    .last_result_o (last_result),
    .rob_err_o     (rob_err)
  );

  // ==========================================================================
  // Run bookkeeping
  // ==========================================================================
  // Counts restart in every cycle outside RUNNING. A result leaving in the
  // first cycle after a run still belongs to it, as it is checked before the
  // counts clear.
  logic                running;
  logic                run_issue;
  logic                result_now;
  logic                error_now;
  logic [SEQ_W-1:0]    sent_q;
  logic [SEQ_W-1:0]    sent_incl;
  logic [SEQ_W-1:0]    waiting;
  logic                rob_full_ref;
  logic                alloc_ref;
  logic                end_issued_q;
  logic                last_left_q;
  logic                last_left_incl;
  logic [TG_PINS-1:0]  issue_compared;

  assign running    = (state_i == ST_RUNNING);
  assign run_issue  = issue_valid_i && !issue_cal_i && running;
  assign result_now = res_valid && !res_data.error;
  assign error_now  = res_valid && res_data.error;

  // A result leaving in the issue cycle has left
  assign sent_incl      = sent_q + SEQ_W'(result_now);
  assign waiting        = seq_q - sent_incl;
  assign rob_full_ref   = (waiting >= SEQ_W'(ROB_DEPTH));
  assign alloc_ref      = run_issue && !abort_i && !rob_full_ref;
  assign last_left_incl = last_left_q || (result_now && res_last);

  for (genvar pin = 0; pin < TG_PINS; pin++) begin : g_compared
    assign issue_compared[pin] = is_compare(issue_codes_i[pin]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q        <= '0;
      sent_q       <= '0;
      end_issued_q <= 1'b0;
      last_left_q  <= 1'b0;
    end else if (!running) begin
      seq_q        <= '0;
      sent_q       <= '0;
      end_issued_q <= 1'b0;
      last_left_q  <= 1'b0;
    end else begin
      seq_q        <= seq_q + SEQ_W'(run_issue);
      sent_q       <= sent_incl;
      end_issued_q <= end_issued_q || (run_issue && issue_last_i);
      last_left_q  <= last_left_incl;
    end
  end

  // Expected one cycle later
  logic             rob_err_exp_q;
  logic [SEQ_W-1:0] rob_err_seq_q;
  logic             error_exp_q;
  logic             pop_allowed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_err_exp_q <= 1'b0;
      rob_err_seq_q <= '0;
      error_exp_q   <= 1'b0;
      pop_allowed_q <= 1'b0;
    end else begin
      rob_err_exp_q <= run_issue && !abort_i && rob_full_ref;
      rob_err_seq_q <= seq_q;
      error_exp_q   <= running && abort_i && !last_left_incl;
      pop_allowed_q <= running && !abort_i;
    end
  end

  // ==========================================================================
  // Watched vector
  // ==========================================================================
  logic               watch_live_q;
  logic [SEQ_W-1:0]   watch_seq_q;
  logic [TG_PINS-1:0] watch_compared_q;
  logic [TG_PINS-1:0] watch_owed_q;
  logic [TG_PINS-1:0] watch_fail_q;
  logic               watch_last_q;
  logic [WAIT_W-1:0]  watch_wait_q;
  logic [ROB_W-1:0]   watch_index;
  logic [TG_PINS-1:0] watch_report;
  logic [TG_PINS-1:0] watch_report_fail;
  logic [TG_PINS-1:0] watch_both_lanes;
  logic               watch_complete;
  logic               watch_head;
  logic               watch_pop_exp;
  logic               watch_pop_exp_q;
  logic               watch_leaves;

  assign watch_index = watch_seq_q[ROB_W-1:0];

  always_comb begin
    watch_report      = '0;
    watch_report_fail = '0;
    watch_both_lanes  = '0;
    for (int pin = 0; pin < TG_PINS; pin++) begin
      for (int lane = 0; lane < TG_LANES; lane++) begin
        if (outcome_i[pin][lane].valid && (outcome_i[pin][lane].index == watch_index)) begin
          watch_report[pin]      = 1'b1;
          watch_report_fail[pin] = watch_report_fail[pin] | outcome_i[pin][lane].fail;
        end
      end
      watch_both_lanes[pin] = outcome_i[pin][0].valid && outcome_i[pin][1].valid
                              && (outcome_i[pin][0].index == watch_index)
                              && (outcome_i[pin][1].index == watch_index);
    end
  end

  // Complete from c_v + 2 on, so it pops there and leaves at c_v + 3
  assign watch_complete = (watch_owed_q == '0) && (watch_wait_q == '0);
  assign watch_head     = (sent_incl == watch_seq_q);
  assign watch_pop_exp  = running && !abort_i && watch_live_q && watch_complete && watch_head;
  assign watch_leaves   = result_now && watch_live_q && (sent_q == watch_seq_q);

  // Complete but held behind an older vector, for the cover points
  logic watch_delayed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_delayed_q <= 1'b0;
    end else if (watch_i) begin
      watch_delayed_q <= 1'b0;
    end else if (watch_live_q && watch_complete && !watch_head) begin
      watch_delayed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_live_q     <= 1'b0;
      watch_seq_q      <= '0;
      watch_compared_q <= '0;
      watch_owed_q     <= '0;
      watch_fail_q     <= '0;
      watch_last_q     <= 1'b0;
      watch_wait_q     <= '0;
      watch_pop_exp_q  <= 1'b0;
    end else begin
      watch_pop_exp_q <= watch_pop_exp;
      if (!running || abort_i || watch_leaves) begin
        watch_live_q <= 1'b0;
      end else if (watch_i) begin
        watch_live_q     <= 1'b1;
        watch_seq_q      <= seq_q;
        watch_compared_q <= issue_compared;
        watch_owed_q     <= issue_compared;
        watch_fail_q     <= '0;
        watch_last_q     <= issue_last_i;
        watch_wait_q     <= (issue_compared == '0) ? EMPTY_WAIT : '0;
      end else if (watch_live_q) begin
        watch_owed_q <= watch_owed_q & ~watch_report;
        watch_fail_q <= watch_fail_q | watch_report_fail;
        if (watch_wait_q != '0) begin
          watch_wait_q <= watch_wait_q - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The period generator ends a run in the cycle after an abort and aborts
  // on the reorder error. It issues nothing in the abort cycle nor after the
  // END vector. Outcomes follow the issue of their vector, one per compared
  // pin. Those of the watched vector are constrained exactly, and the others
  // only so that no outcome meets the allocation of its own entry.
  logic                        abort_run_q;
  logic [TG_PINS*TG_LANES-1:0] outcome_on_alloc;
  logic                        env_abort;
  logic                        env_issue;
  logic                        env_outcome;
  logic                        env_watch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_run_q <= 1'b0;
    end else begin
      abort_run_q <= abort_i && running;
    end
  end

  for (genvar pin = 0; pin < TG_PINS; pin++) begin : g_env_pin
    for (genvar lane = 0; lane < TG_LANES; lane++) begin : g_env_lane
      assign outcome_on_alloc[pin*TG_LANES+lane] = alloc_ref && outcome_i[pin][lane].valid
                                                   && (outcome_i[pin][lane].index
                                                   == seq_q[ROB_W-1:0]);
    end
  end

  assign env_abort   = !(abort_run_q && running) && !(rob_err.valid && running && !abort_i);
  assign env_issue   = !(issue_valid_i && abort_i) && !(run_issue && end_issued_q);
  assign env_outcome = (outcome_on_alloc == '0) && (!watch_live_q || !running
                       || (((watch_report & ~watch_owed_q) == '0) && (watch_both_lanes == '0)));
  assign env_watch   = !watch_i || (alloc_ref && !watch_live_q);

`ifdef FORMAL
  // Formal-only initial value, every trace starts in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    assume (env_abort);
    assume (env_issue);
    assume (env_outcome);
    assume (env_watch);
  end
`else
  `TMU_ASSERT(a_env_abort, env_abort, clk_i, rst_ni)
  `TMU_ASSERT(a_env_issue, env_issue, clk_i, rst_ni)
  `TMU_ASSERT(a_env_outcome, env_outcome, clk_i, rst_ni)
  `TMU_ASSERT(a_env_watch, env_watch, clk_i, rst_ni)
`endif

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================
  // These tie the reorder buffer to the reference counts and the watched
  // vector so that the properties become inductive. Each is an invariant of
  // the design.
  localparam int unsigned READY_DELAY = ENTRY_LAT + RESULT_LAT - 2;

  logic [OUT_W-1:0]     outstanding;
  logic [ROB_DEPTH-1:0] window;
  logic [SEQ_W-1:0]     watch_ahead;
  logic                 lemma_counts;
  logic                 lemma_window;
  logic                 lemma_last;
  logic                 lemma_watch_entry;
  logic                 lemma_watch_ready;
  logic                 lemma_empty_stages;

  // A refused issue is counted in seq until the abort that follows it
  assign outstanding = OUT_W'(seq_q - sent_incl - SEQ_W'(rob_err_exp_q));
  assign watch_ahead = watch_seq_q - sent_incl;

  for (genvar entry = 0; entry < ROB_DEPTH; entry++) begin : g_window
    logic [ROB_W-1:0] offset;

    assign offset        = ROB_W'(entry) - u_result.head_q;
    assign window[entry] = (OUT_W'(offset) < u_result.outstanding_q);
  end

  // Every stage of the ready delay holds its own entry, still without compares
  // and not ready, and the watched vector sits in the stage its wait implies.
  logic [READY_DELAY-1:0] stage_entry;
  logic [READY_DELAY-1:0] stage_unique;
  logic [READY_DELAY-1:0] stage_watch;

  // Only the newest entry can carry the last flag, once the END vector is in
  logic [ROB_DEPTH-1:0] last_entry;
  logic [ROB_W-1:0]     newest_index;

  assign newest_index = ROB_W'(seq_q - 1'b1);

  for (genvar entry = 0; entry < ROB_DEPTH; entry++) begin : g_last
    assign last_entry[entry] = !u_result.entry_valid_q[entry]
                               || (u_result.entry_last_q[entry]
                               == (end_issued_q && (ROB_W'(entry) == newest_index)));
  end

  for (genvar stage = 0; stage < READY_DELAY; stage++) begin : g_stage
    logic [ROB_W-1:0] index;
    logic [READY_DELAY-1:0] same;

    assign index = u_result.empty_index_q[stage];

    assign stage_entry[stage] = !u_result.empty_valid_q[stage]
                                || (u_result.entry_valid_q[index]
                                && (u_result.entry_compared_q[index] == '0)
                                && !u_result.entry_ready_q[index]);

    for (genvar other = 0; other < READY_DELAY; other++) begin : g_other
      if (other > stage) begin : g_later
        assign same[other] = u_result.empty_valid_q[other]
                             && (u_result.empty_index_q[other] == index);
      end else begin : g_earlier
        assign same[other] = 1'b0;
      end
    end
    assign stage_unique[stage] = !u_result.empty_valid_q[stage] || (same == '0);

    assign stage_watch[stage] = (watch_wait_q != WAIT_W'(READY_DELAY - stage))
                                || (u_result.empty_valid_q[stage] && (index == watch_index));
  end

  // Outside a run the buffer is cleared at the end of the cycle
  assign lemma_counts = !running || ((u_result.outstanding_q == outstanding)
                        && (outstanding <= OUT_W'(ROB_DEPTH))
                        && (seq_q - sent_incl <= SEQ_W'(ROB_DEPTH) + SEQ_W'(rob_err_exp_q))
                        && (u_result.head_q == sent_incl[ROB_W-1:0])
                        && (u_result.sent_q == sent_incl[RES_SEQ_W-1:0]));
  assign lemma_window = !running || (u_result.entry_valid_q == window);
  assign lemma_last   = !running || ((u_result.last_sent_q == last_left_incl)
                        && (!last_left_incl || (end_issued_q && (outstanding == '0))))
                        && (rob_err_exp_q || (&last_entry));

  assign lemma_watch_entry = !watch_live_q || watch_leaves || !running || ((watch_ahead < SEQ_W'(outstanding))
                             && u_result.entry_valid_q[watch_index]
                             && (u_result.entry_compared_q[watch_index] == watch_compared_q)
                             && (u_result.entry_pending_q[watch_index] == watch_owed_q)
                             && (u_result.entry_fail_q[watch_index] == watch_fail_q)
                             && (u_result.entry_last_q[watch_index] == watch_last_q)
                             && ((watch_owed_q & ~watch_compared_q) == '0)
                             && ((watch_fail_q & ~watch_compared_q) == '0)
                             && (!watch_last_q || end_issued_q));
  assign lemma_watch_ready = !watch_live_q || watch_leaves || !running
                             || ((u_result.entry_ready_q[watch_index] == (watch_wait_q == '0))
                             && ((watch_compared_q == '0) || (watch_wait_q == '0))
                             && (watch_wait_q <= EMPTY_WAIT));
  assign lemma_empty_stages = !running || ((&stage_entry) && (&stage_unique)
                              && (!watch_live_q || watch_leaves || (watch_compared_q != '0)
                              || (&stage_watch)));

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  // Results in vector order, never ahead of the issue
  a_result_order : assert property (@(posedge clk_i)
    !rst_ni || !result_now || ((res_data.seq == sent_q[RES_SEQ_W-1:0]) && (sent_q != seq_q)));
  a_result_in_run : assert property (@(posedge clk_i)
    !rst_ni || !result_now || pop_allowed_q);

  // The watched vector leaves in R_v = max(c_v + 3, R_(v-1) + 1) with its word
  a_watch_cycle : assert property (@(posedge clk_i)
    !rst_ni || (watch_leaves == watch_pop_exp_q));
  a_watch_word : assert property (@(posedge clk_i)
    !rst_ni || !watch_leaves || ((res_data.compared == watch_compared_q)
    && (res_data.fail == (watch_fail_q & watch_compared_q)) && (res_last == watch_last_q)
    && (last_result == watch_last_q)));

  // Error result of an abort
  a_error_result : assert property (@(posedge clk_i)
    !rst_ni || (error_now == error_exp_q));
  a_error_word : assert property (@(posedge clk_i)
    !rst_ni || !error_now || ((res_data.seq == sent_q[RES_SEQ_W-1:0])
    && (res_data.compared == '0) && (res_data.fail == '0) && res_last && last_result));

  // Reorder buffer error exactly at 32 outstanding
  a_rob_err : assert property (@(posedge clk_i)
    !rst_ni || (rob_err.valid == rob_err_exp_q));
  a_rob_err_word : assert property (@(posedge clk_i)
    !rst_ni || !rob_err.valid || ((rob_err.vector == rob_err_seq_q)
    && (rob_err.code == ERR_TIMING) && (rob_err.cause == CAUSE_ROB_FULL)));

  // Lemmas
  a_lemma_counts : assert property (@(posedge clk_i) !rst_ni || lemma_counts);
  a_lemma_window : assert property (@(posedge clk_i) !rst_ni || lemma_window);
  a_lemma_last : assert property (@(posedge clk_i) !rst_ni || lemma_last);
  a_lemma_watch_entry : assert property (@(posedge clk_i) !rst_ni || lemma_watch_entry);
  a_lemma_watch_ready : assert property (@(posedge clk_i) !rst_ni || lemma_watch_ready);
  a_lemma_empty_stages : assert property (@(posedge clk_i) !rst_ni || lemma_empty_stages);

  // Reachability
  c_watch_behind : cover property (@(posedge clk_i)
    rst_ni && watch_leaves && (watch_compared_q != '0) && watch_delayed_q);
  c_watch_empty : cover property (@(posedge clk_i)
    rst_ni && watch_leaves && (watch_compared_q == '0) && watch_last_q);
  c_error_result : cover property (@(posedge clk_i)
    rst_ni && error_now && (sent_q != '0));
`else
  `TMU_ASSERT(a_result_order, result_now |-> res_data.seq == sent_q[RES_SEQ_W-1:0]
              && sent_q != seq_q, clk_i, rst_ni)
  `TMU_ASSERT(a_result_in_run, result_now |-> $past(running && !abort_i), clk_i, rst_ni)
  `TMU_ASSERT(a_watch_cycle, watch_pop_exp |=> watch_leaves, clk_i, rst_ni)
  `TMU_ASSERT(a_watch_early, !watch_pop_exp |=> !watch_leaves, clk_i, rst_ni)
  `TMU_ASSERT(a_watch_word, watch_leaves |-> res_data.compared == watch_compared_q
              && res_data.fail == (watch_fail_q & watch_compared_q) && res_last == watch_last_q
              && last_result == watch_last_q, clk_i, rst_ni)
  `TMU_ASSERT(a_error_result, running && abort_i && !last_left_incl |=> error_now,
              clk_i, rst_ni)
  `TMU_ASSERT(a_error_only_abort, !(running && abort_i && !last_left_incl) |=> !error_now,
              clk_i, rst_ni)
  `TMU_ASSERT(a_error_word, error_now |-> res_data.seq == sent_q[RES_SEQ_W-1:0]
              && res_data.compared == '0 && res_data.fail == '0 && res_last && last_result,
              clk_i, rst_ni)
  `TMU_ASSERT(a_rob_err, run_issue && !abort_i && rob_full_ref |=> rob_err.valid
              && rob_err.vector == $past(seq_q) && rob_err.code == ERR_TIMING
              && rob_err.cause == CAUSE_ROB_FULL, clk_i, rst_ni)
  `TMU_ASSERT(a_rob_err_only_full, !(run_issue && !abort_i && rob_full_ref) |=> !rob_err.valid,
              clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_counts, lemma_counts, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_window, lemma_window, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_last, lemma_last, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_watch_entry, lemma_watch_entry, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_watch_ready, lemma_watch_ready, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_empty_stages, lemma_empty_stages, clk_i, rst_ni)
`endif

endmodule
