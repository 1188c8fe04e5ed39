// ============================================================================
// tmu_tg_result.sv : reorder buffer and result stream
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_result
  import tmu_tg_pkg::*;
(
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  tg_state_e                               state_i,
  input  tg_issue_t                               issue_i,
  input  logic                                    abort_i,
  input  tg_outcome_t [TG_PINS-1:0][TG_LANES-1:0] outcome_i,
  output logic                                    res_valid_o,
  output tg_result_t                              res_data_o,
  output logic                                    res_last_o,
  output logic                                    last_result_o,
  output tg_error_t                               rob_err_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam int unsigned CountW = ROB_W + 1;

  // A vector without compares is marked ready in the cycle after ENTRY_LAT,
  // the same point at which a compared vector would see its last outcome.
  // The head is then complete one cycle later, and the result leaves
  // RESULT_LAT cycles after completion.
  localparam int unsigned ReadyDelay = ENTRY_LAT + RESULT_LAT - 2;

  localparam logic [CountW-1:0] RobFull = CountW'(ROB_DEPTH);

  // ==========================================================================
  // Run window
  // ==========================================================================
  logic running;
  logic clear;

  assign running = (state_i == ST_RUNNING);

  // Every run starts with an empty buffer, and an abort drops what is left
  assign clear   = !running || abort_i;

  // ==========================================================================
  // Allocation
  // ==========================================================================
  logic [ CountW-1:0] outstanding_q;
  logic               run_issue;
  logic               rob_full;
  logic               alloc;
  logic [  ROB_W-1:0] alloc_index;
  logic [TG_PINS-1:0] alloc_compared;

  assign run_issue   = issue_i.valid && !issue_i.cal && running;
  assign rob_full    = (outstanding_q == RobFull);
  assign alloc       = run_issue && !rob_full && !abort_i;
  assign alloc_index = issue_i.seq[ROB_W-1:0];

  for (genvar pin = 0; pin < TG_PINS; pin++) begin : g_compared
    assign alloc_compared[pin] = is_compare(issue_i.codes[pin]);
  end

  // Ready delay for vectors without compares
  logic [ReadyDelay-1:0]            empty_valid_q;
  logic [ReadyDelay-1:0][ROB_W-1:0] empty_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_valid_q <= '0;
      empty_index_q <= '0;
    end else if (clear) begin
      empty_valid_q <= '0;
    end else begin
      empty_valid_q <= {empty_valid_q[ReadyDelay-2:0], alloc && (alloc_compared == '0)};
      empty_index_q <= {empty_index_q[ReadyDelay-2:0], alloc_index};
    end
  end

  // ==========================================================================
  // Outcome decode
  // ==========================================================================
  logic [ROB_DEPTH-1:0][TG_PINS-1:0] report;
  logic [ROB_DEPTH-1:0][TG_PINS-1:0] report_fail;

  always_comb begin
    report      = '0;
    report_fail = '0;
    for (int pin = 0; pin < TG_PINS; pin++) begin
      for (int lane = 0; lane < TG_LANES; lane++) begin
        if (outcome_i[pin][lane].valid && running) begin
          report[outcome_i[pin][lane].index][pin] = 1'b1;
          report_fail[outcome_i[pin][lane].index][pin] |= outcome_i[pin][lane].fail;
        end
      end
    end
  end

  // ==========================================================================
  // Reorder buffer
  // ==========================================================================
  logic [ROB_DEPTH-1:0]              entry_valid_q;
  logic [ROB_DEPTH-1:0]              entry_ready_q;
  logic [ROB_DEPTH-1:0]              entry_last_q;
  logic [ROB_DEPTH-1:0][TG_PINS-1:0] entry_compared_q;
  logic [ROB_DEPTH-1:0][TG_PINS-1:0] entry_pending_q;
  logic [ROB_DEPTH-1:0][TG_PINS-1:0] entry_fail_q;

  logic [    ROB_W-1:0]              head_q;
  logic                              head_complete;
  logic                              pop;

  assign head_complete = entry_valid_q[head_q] && entry_ready_q[head_q]
                         && (entry_pending_q[head_q] == '0);
  assign pop = head_complete && running && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q    <= '0;
      entry_ready_q    <= '0;
      entry_last_q     <= '0;
      entry_compared_q <= '0;
      entry_pending_q  <= '0;
      entry_fail_q     <= '0;
    end else if (clear) begin
      entry_valid_q <= '0;
    end else begin
      // Outcomes
      for (int entry = 0; entry < ROB_DEPTH; entry++) begin
        entry_pending_q[entry] <= entry_pending_q[entry] & ~report[entry];
        entry_fail_q[entry]    <= entry_fail_q[entry] | report_fail[entry];
      end

      // Vectors without compares
      if (empty_valid_q[ReadyDelay-1]) begin
        entry_ready_q[empty_index_q[ReadyDelay-1]] <= 1'b1;
      end

      // Head leaves
      if (pop) begin
        entry_valid_q[head_q] <= 1'b0;
      end

      // New vector
      if (alloc) begin
        entry_valid_q[alloc_index]    <= 1'b1;
        entry_ready_q[alloc_index]    <= (alloc_compared != '0);
        entry_last_q[alloc_index]     <= issue_i.last;
        entry_compared_q[alloc_index] <= alloc_compared;
        entry_pending_q[alloc_index]  <= alloc_compared;
        entry_fail_q[alloc_index]     <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      outstanding_q <= '0;
    end else if (clear) begin
      head_q        <= '0;
      outstanding_q <= '0;
    end else begin
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      outstanding_q <= outstanding_q + CountW'(alloc) - CountW'(pop);
    end
  end

  // ==========================================================================
  // Result register
  // ==========================================================================
  logic       [RES_SEQ_W-1:0] sent_q;
  logic                       last_sent_q;
  logic                       res_valid_q;
  tg_result_t                 res_data_q;
  logic                       res_last_q;
  logic                       error_result;

  // The error result closes a run whose last result has not left
  assign error_result = running && abort_i && !last_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      res_data_q  <= '0;
      res_last_q  <= 1'b0;
    end else begin
      res_valid_q <= pop || error_result;
      if (error_result) begin
        res_data_q.error    <= 1'b1;
        res_data_q.seq      <= sent_q;
        res_data_q.compared <= '0;
        res_data_q.fail     <= '0;
        res_last_q          <= 1'b1;
      end else if (pop) begin
        res_data_q.error    <= 1'b0;
        res_data_q.seq      <= sent_q;
        res_data_q.compared <= entry_compared_q[head_q];
        res_data_q.fail     <= entry_fail_q[head_q] & entry_compared_q[head_q];
        res_last_q          <= entry_last_q[head_q];
      end
    end
  end

  // Results sent in this run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q      <= '0;
      last_sent_q <= 1'b0;
    end else if (clear) begin
      sent_q      <= '0;
      last_sent_q <= 1'b0;
    end else if (pop) begin
      sent_q      <= sent_q + 1'b1;
      last_sent_q <= entry_last_q[head_q];
    end
  end

  assign res_valid_o   = res_valid_q;
  assign res_data_o    = res_data_q;
  assign res_last_o    = res_valid_q && res_last_q;
  assign last_result_o = res_valid_q && res_last_q;

  // ==========================================================================
  // Reorder buffer full
  // ==========================================================================
  tg_error_t rob_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_err_q <= '0;
    end else begin
      rob_err_q        <= '0;
      rob_err_q.valid  <= run_issue && rob_full && !abort_i;
      rob_err_q.code   <= ERR_TIMING;
      rob_err_q.cause  <= CAUSE_ROB_FULL;
      rob_err_q.vector <= issue_i.seq;
    end
  end

  assign rob_err_o = rob_err_q;

  // Issue fields read by the pin slices only
  logic unused_issue;
  assign unused_issue = ^{issue_i.sample, issue_i.set, issue_i.t0_cycle, issue_i.t0_frac};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [    SEQ_W-1:0] issued_q;
  logic [RES_SEQ_W-1:0] results_q;

  // Reference counts, kept through the drain for the error result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q  <= '0;
      results_q <= '0;
    end else if (!running && (state_i != ST_DRAINING)) begin
      issued_q  <= '0;
      results_q <= '0;
    end else begin
      if (run_issue) begin
        issued_q <= issued_q + 1'b1;
      end
      if (res_valid_o) begin
        results_q <= results_q + 1'b1;
      end
    end
  end

  `TMU_ASSERT(a_issue_order, run_issue |-> issue_i.seq == issued_q, clk_i, rst_ni)
  `TMU_ASSERT(a_alloc_free, alloc |-> !entry_valid_q[alloc_index], clk_i, rst_ni)
  `TMU_ASSERT(a_outstanding, outstanding_q == CountW'($countones(entry_valid_q)), clk_i, rst_ni)
  `TMU_ASSERT(a_head_index, pop |-> head_q == sent_q[ROB_W-1:0], clk_i, rst_ni)
  `TMU_ASSERT(a_result_order, res_valid_o |-> res_data_o.seq == results_q, clk_i, rst_ni)
  `TMU_ASSERT(
      a_result_per_vector,
      res_valid_o && res_last_o && !res_data_o.error |-> RES_SEQ_W'(issued_q) == results_q + 1'b1,
      clk_i, rst_ni)
  `TMU_ASSERT(a_one_error_result, error_result |=> !error_result, clk_i, rst_ni)

  // Corner cases
  `TMU_COVER(c_rob_full, rob_err_q.valid, clk_i, rst_ni)
  `TMU_COVER(c_error_result, error_result, clk_i, rst_ni)
  `TMU_COVER(c_abort_after_last, running && abort_i && last_sent_q, clk_i, rst_ni)
  `TMU_COVER(c_result_every_cycle, res_valid_o ##1 res_valid_o, clk_i, rst_ni)
  `TMU_COVER(c_empty_vector_result, pop && (entry_compared_q[head_q] == '0), clk_i, rst_ni)

  for (genvar pin = 0; pin < TG_PINS; pin++) begin : g_outcome_check
    `TMU_ASSERT(a_one_lane_per_entry,
                running && outcome_i[pin][0].valid
                && outcome_i[pin][1].valid |-> outcome_i[pin][0].index
                != outcome_i[pin][1].index,
                clk_i, rst_ni)
    for (genvar lane = 0; lane < TG_LANES; lane++) begin : g_lane
      `TMU_ASSERT(
          a_outcome_outstanding,
          running && outcome_i[pin][lane].valid |-> entry_valid_q[outcome_i[pin][lane].index],
          clk_i, rst_ni)
      `TMU_ASSERT(a_outcome_once,
                  running && outcome_i[pin][lane].valid
                  |-> entry_pending_q[outcome_i[pin][lane].index][pin],
                  clk_i, rst_ni)
    end
  end
`endif


  `TMU_COVER(c_rob_near_full, outstanding_q == RobFull - 1'b1, clk_i, rst_ni)
  `TMU_COVER(c_rob_at_depth, rob_full, clk_i, rst_ni)

endmodule
