// ============================================================================
// tmu_edge_seq_progress.sv : job progress checks for the sequencer
// ============================================================================

`include "tmu_assert.svh"

module tmu_edge_seq_progress
  import tmu_pkg::*;
#(
  parameter int unsigned CHECK_TIMEOUT_W = TIMEOUT_W,
  parameter int unsigned CHECK_REPS_W    = REPS_W,
  parameter int unsigned DRAIN_CYCLES    = 8,
  parameter int unsigned DELAY_W         = 3,
  parameter int unsigned SLOT_W          = 2,
  parameter int unsigned NUM_SLOTS       = 3,
  parameter int unsigned EDGE_W          = 3,
  parameter int unsigned CNT_STAGES      = DEC_LAT - 1
) (
  input logic                                                  clk_i,
  input logic                                                  rst_ni,
  input logic                                                  pop_i,
  input tmu_job_t                                              head_job_i,
  input logic                                                  meas_valid_i,
  input tmu_meas_t                                             meas_i,
  input logic                                                  busy_i,
  input logic                                                  settle_i,
  input logic                                                  wait_trig_i,
  input logic                                                  trig_delay_i,
  input logic                                                  run_i,
  input logic                                                  live_i,
  input logic                                                  drain_i,
  input logic                                                  rep_arm_i,
  input logic                                                  retry_arm_i,
  input logic                                                  arm_pend_i,
  input logic                                                  rep_active_i,
  input logic                                                  complete_i,
  input logic                                                  end_now_i,
  input logic                                                  expire_edge_i,
  input logic                                                  expire_trig_i,
  input logic                                                  end_emit_i,
  input logic                                                  credit_ready_i,
  input tmu_job_t                                              job_i,
  input logic      [TIMEOUT_W-1:0]                             timer_i,
  input logic                                                  timer_run_i,
  input logic      [   REPS_W-1:0]                             reps_done_i,
  input logic      [  DELAY_W-1:0]                             delay_i,
  input logic      [   SLOT_W-1:0]                             cur_slot_i,
  input logic      [   SLOT_W-1:0]                             alloc_slot_i,
  input logic      [   SLOT_W-1:0]                             emit_slot_i,
  input logic      [NUM_LINES-1:0]                             used_i,
  input logic      [NUM_LINES-1:0][           1:0]             line_state_i,
  input logic      [NUM_LINES-1:0]                             captured_i,
  input logic      [NUM_LINES-1:0]                             chained_i,
  input logic      [NUM_SLOTS-1:0]                             slot_busy_i,
  input logic      [NUM_SLOTS-1:0]                             slot_done_i,
  input logic      [NUM_SLOTS-1:0][ NUM_LINES-1:0][EDGE_W-1:0] edge_i,
  input logic      [NUM_LINES-1:0]                             match_pend_i,
  input logic      [NUM_LINES-1:0][    SLOT_W-1:0]             match_slot_i,
  input logic      [NUM_LINES-1:0][CNT_STAGES-1:0]             cnt_valid_i,
  input logic      [NUM_LINES-1:0][CNT_STAGES-1:0][SLOT_W-1:0] cnt_slot_i,
  input logic      [NUM_LINES-1:0][  PAIR_LAT-1:0]             pair_valid_i,
  input logic      [NUM_LINES-1:0][  PAIR_LAT-1:0][SLOT_W-1:0] pair_slot_i
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned BUDGET_W = CHECK_REPS_W + CHECK_TIMEOUT_W + 2;
  localparam int unsigned AGE_W = BUDGET_W + 1;

  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // ==========================================================================
  // Job under test
  // ==========================================================================
  logic [CHECK_TIMEOUT_W-1:0] timeout_q;
  logic [   CHECK_REPS_W-1:0] reps_q;
  logic                       job_trig_q;
  logic [       BUDGET_W-1:0] rep_budget;
  logic [       BUDGET_W-1:0] done_budget;
  logic [       BUDGET_W-1:0] start_budget;
  logic [       BUDGET_W-1:0] job_budget;
  logic [       BUDGET_W-1:0] arm_budget;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q  <= '0;
      reps_q     <= '0;
      job_trig_q <= 1'b0;
    end else if (pop_i) begin
      timeout_q  <= head_job_i.timeout[CHECK_TIMEOUT_W-1:0];
      reps_q     <= head_job_i.reps[CHECK_REPS_W-1:0];
      job_trig_q <= head_job_i.trig_wait;
    end
  end

  // A trigger-waiting job takes its trigger by p+TIMEOUT and arms TRIG_TO_ARM
  // later. Every repetition then uses at most TIMEOUT cycles and one more to
  // arm the next, not counting cycles stalled for an assembler slot.
  assign rep_budget = BUDGET_W'(reps_q) * (BUDGET_W'(timeout_q) + 1'b1);
  assign done_budget = BUDGET_W'(reps_done_i) * (BUDGET_W'(timeout_q) + 1'b1);
  assign start_budget = job_trig_q ? BUDGET_W'(timeout_q) + BUDGET_W'(TRIG_TO_ARM - 1)
                                   : BUDGET_W'(SETTLE_CYCLES);
  assign job_budget = start_budget + rep_budget;
  assign arm_budget = start_budget + done_budget + 1'b1;

  // ==========================================================================
  // Ages
  // ==========================================================================
  logic             rep_open_q;
  logic [AGE_W-1:0] rep_age_q;
  logic [AGE_W-1:0] trig_age_q;
  logic [AGE_W-1:0] job_age_q;
  logic [AGE_W-1:0] drain_age_q;
  logic             credit_stall;
  logic             trig_waiting;
  logic             end_emit_q;
  logic             retried_q;

  function automatic logic [AGE_W-1:0] age_inc(input logic [AGE_W-1:0] age);
    return (age == AGE_MAX) ? AGE_MAX : age + 1'b1;
  endfunction

  assign credit_stall = run_i && arm_pend_i && !rep_arm_i;
  assign trig_waiting = job_trig_q && (settle_i || wait_trig_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_open_q  <= 1'b0;
      rep_age_q   <= '0;
      trig_age_q  <= '0;
      job_age_q   <= '0;
      drain_age_q <= '0;
      end_emit_q  <= 1'b0;
      retried_q   <= 1'b0;
    end else begin
      // Repetition, counted from its arm cycle
      rep_open_q <= rep_arm_i || (rep_open_q && !complete_i && !end_now_i);
      if (rep_arm_i) begin
        rep_age_q <= AGE_W'(1);
      end else if (rep_open_q) begin
        rep_age_q <= age_inc(rep_age_q);
      end

      // Job, counted from the cycle it left the queue
      if (pop_i) begin
        trig_age_q <= AGE_W'(1);
        job_age_q  <= AGE_W'(1);
      end else begin
        trig_age_q <= age_inc(trig_age_q);
        if (!credit_stall) begin
          job_age_q <= age_inc(job_age_q);
        end
      end

      // Earlier cycles of the same drain
      drain_age_q <= drain_i ? age_inc(drain_age_q) : '0;
      end_emit_q  <= end_emit_i;

      // Repetition armed again after a guard
      if (rep_arm_i) begin
        retried_q <= 1'b0;
      end else if (retry_arm_i) begin
        retried_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================
  // These tie the check registers to the sequencer's own state so that the
  // progress properties become inductive. Each is an invariant of the design.
  logic lemma_slots;
  logic lemma_job_copy;
  logic lemma_timer_run;
  logic lemma_rep_timer;
  logic lemma_trig_timer;
  logic lemma_reps_left;
  logic lemma_phase;
  logic lemma_pre_run;
  logic lemma_settle;
  logic lemma_trig_delay;
  logic lemma_arm_age;
  logic lemma_open_age;
  logic lemma_lines_quiet;
  logic lemma_slots_free;
  logic lemma_open_slot;
  logic lemma_slot_order;
  logic lemma_slot_pending;

  assign lemma_slots      = (cur_slot_i < SLOT_W'(NUM_SLOTS)) && (alloc_slot_i < SLOT_W'(NUM_SLOTS))
                          && (emit_slot_i < SLOT_W'(NUM_SLOTS));
  assign lemma_job_copy   = (job_i.timeout == TIMEOUT_W'(timeout_q))
                          && (job_i.reps == REPS_W'(reps_q)) && (job_i.trig_wait == job_trig_q)
                          && (!busy_i || ((timeout_q != '0) && (reps_q != '0)));
  assign lemma_timer_run = timer_run_i == (rep_open_q || trig_waiting);
  assign lemma_rep_timer  = !rep_open_q || ((rep_age_q != '0)
                          && (timer_i == TIMEOUT_W'(timeout_q) - TIMEOUT_W'(rep_age_q)));
  assign lemma_trig_timer = !trig_waiting || ((trig_age_q != '0)
                          && (timer_i == TIMEOUT_W'(timeout_q) - TIMEOUT_W'(trig_age_q)));
  assign lemma_reps_left = !live_i || (reps_done_i < REPS_W'(reps_q));
  assign lemma_phase      = (!arm_pend_i || run_i) && (!rep_open_q || run_i)
                          && (!run_i || (rep_open_q != arm_pend_i));
  assign lemma_pre_run    = !live_i || run_i || ((reps_done_i == '0) && (job_age_q == trig_age_q)
                          && (settle_i || job_trig_q));
  assign lemma_settle     = !settle_i || ((delay_i != '0)
                          && ((job_age_q + AGE_W'(delay_i)) == AGE_W'(SETTLE_CYCLES + 1)));
  assign lemma_trig_delay = !trig_delay_i || (job_trig_q && (delay_i == DELAY_W'(1))
                          && (job_age_q <= AGE_W'(timeout_q) + 1'b1));
  assign lemma_arm_age = !(run_i && arm_pend_i) || (job_age_q <= AGE_W'(arm_budget));
  assign lemma_open_age = !(run_i && rep_open_q) || (job_age_q <= AGE_W'(arm_budget) + rep_age_q);

  // Slot and line bookkeeping
  localparam logic [1:0] LINE_IDLE = 2'd0;

  logic [NUM_SLOTS-1:0]                busy_from_emit;
  logic [NUM_SLOTS-1:0]                open_slot;
  logic [NUM_SLOTS-1:0][NUM_LINES-1:0] slot_pending_ok;
  logic [NUM_LINES-1:0]                line_quiet;

  function automatic logic [SLOT_W-1:0] slot_after(input logic [SLOT_W-1:0] slot, input int step);
    return SLOT_W'((int'(slot) + step) % NUM_SLOTS);
  endfunction

  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      busy_from_emit[k] = slot_busy_i[(int'(emit_slot_i)+k)%NUM_SLOTS];
      open_slot[k]      = rep_open_q && (cur_slot_i == SLOT_W'(k));
    end
  end

  // A line works only for an open repetition that uses it and still needs its
  // edge. A chained line starts only after the line before it has captured.
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_quiet
    logic after_previous;
    if (line == 0) begin : g_first
      assign after_previous = 1'b1;
    end else begin : g_chain
      assign after_previous = !chained_i[line] || captured_i[line-1];
    end
    assign line_quiet[line] = (line_state_i[line] == LINE_IDLE)
                            ? (!rep_open_q || after_previous || !captured_i[line])
                            : (rep_open_q && used_i[line] && !captured_i[line] && after_previous);
  end

  // The struct puts captured, count_done and pair_done in its top three bits.
  // The lemma covers the open slot as well as done ones. Without it an open
  // repetition's edges are free at the start of the induction window, and the
  // proof only closed at a depth beyond TIMEOUT.
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        logic captured;
        logic count_done;
        logic pair_done;
        logic count_flight;
        logic pair_flight;
        captured     = edge_i[slot][line][EDGE_W-1];
        count_done   = edge_i[slot][line][EDGE_W-2];
        pair_done    = edge_i[slot][line][EDGE_W-3];
        count_flight = 1'b0;
        pair_flight  = match_pend_i[line] && (match_slot_i[line] == SLOT_W'(slot));
        for (int stage = 0; stage < CNT_STAGES; stage++) begin
          count_flight |= cnt_valid_i[line][stage] && (cnt_slot_i[line][stage] == SLOT_W'(slot));
        end
        for (int stage = 0; stage < PAIR_LAT; stage++) begin
          pair_flight |= pair_valid_i[line][stage] && (pair_slot_i[line][stage] == SLOT_W'(slot));
        end
        slot_pending_ok[slot][line] = !slot_busy_i[slot]
                                    || ((captured || !(slot_done_i[slot] && used_i[line]))
                                        && (!captured || ((count_done || count_flight)
                                                          && (pair_done || pair_flight))));
      end
    end
  end

  assign lemma_lines_quiet = &line_quiet;
  assign lemma_slots_free = (busy_i && !(live_i && !run_i)) || (slot_busy_i == '0);
  assign lemma_open_slot    = ((slot_busy_i & ~slot_done_i) == open_slot)
                            && (!rep_open_q || (slot_after(
    cur_slot_i, 1
  ) == alloc_slot_i));
  // Busy slots run from the emit slot up to the next free one
  assign lemma_slot_order   = ((busy_from_emit == 3'b000) && (alloc_slot_i == emit_slot_i))
                            || ((busy_from_emit == 3'b001) && (alloc_slot_i == slot_after(
    emit_slot_i, 1
  ))) || ((busy_from_emit == 3'b011) && (alloc_slot_i == slot_after(
    emit_slot_i, 2
  ))) || ((busy_from_emit == 3'b111) && (alloc_slot_i == emit_slot_i));
  assign lemma_slot_pending = &slot_pending_ok;

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  // One expression per clocked assertion, as the proof front end requires
  a_rep_tracked :
  assert property (@(posedge clk_i) !rst_ni || (rep_open_q == rep_active_i));
  a_rep_within_timeout :
  assert property (@(posedge clk_i) !rst_ni || !rep_open_q || (rep_age_q <= AGE_W'(timeout_q)));
  a_rep_no_early_expiry :
  assert property (@(posedge clk_i) !rst_ni || !expire_edge_i
                                    || (rep_open_q && (rep_age_q == AGE_W'(timeout_q))));
  a_trig_within_timeout :
  assert property (@(posedge clk_i) !rst_ni || !trig_waiting || (trig_age_q <= AGE_W'(timeout_q)));
  a_trig_no_early_expiry :
  assert property (@(posedge clk_i) !rst_ni || !expire_trig_i
                                    || (job_trig_q && (trig_age_q == AGE_W'(timeout_q))));
  a_job_within_budget :
  assert property (@(posedge clk_i) !rst_ni || !live_i || (job_age_q <= AGE_W'(job_budget)));
  a_end_token_due :
  assert property (@(posedge clk_i) !rst_ni || !drain_i || !credit_ready_i
                                    || (drain_age_q < AGE_W'(DRAIN_CYCLES)) || end_emit_i);
  a_end_token_out :
  assert property (@(posedge clk_i) !rst_ni || !end_emit_q
                                    || (meas_valid_i && meas_i.end_of_job && !busy_i));
  a_arm_free_slot :
  assert property (@(posedge clk_i) !rst_ni || !rep_arm_i || !slot_busy_i[alloc_slot_i]);

  l_slots :
  assert property (@(posedge clk_i) !rst_ni || lemma_slots);
  l_job_copy :
  assert property (@(posedge clk_i) !rst_ni || lemma_job_copy);
  l_timer_run :
  assert property (@(posedge clk_i) !rst_ni || lemma_timer_run);
  l_rep_timer :
  assert property (@(posedge clk_i) !rst_ni || lemma_rep_timer);
  l_trig_timer :
  assert property (@(posedge clk_i) !rst_ni || lemma_trig_timer);
  l_reps_left :
  assert property (@(posedge clk_i) !rst_ni || lemma_reps_left);
  l_phase :
  assert property (@(posedge clk_i) !rst_ni || lemma_phase);
  l_pre_run :
  assert property (@(posedge clk_i) !rst_ni || lemma_pre_run);
  l_settle :
  assert property (@(posedge clk_i) !rst_ni || lemma_settle);
  l_trig_delay :
  assert property (@(posedge clk_i) !rst_ni || lemma_trig_delay);
  l_arm_age :
  assert property (@(posedge clk_i) !rst_ni || lemma_arm_age);
  l_open_age :
  assert property (@(posedge clk_i) !rst_ni || lemma_open_age);
  l_lines_quiet :
  assert property (@(posedge clk_i) !rst_ni || lemma_lines_quiet);
  l_slots_free :
  assert property (@(posedge clk_i) !rst_ni || lemma_slots_free);
  l_open_slot :
  assert property (@(posedge clk_i) !rst_ni || lemma_open_slot);
  l_slot_order :
  assert property (@(posedge clk_i) !rst_ni || lemma_slot_order);
  l_slot_pending :
  assert property (@(posedge clk_i) !rst_ni || lemma_slot_pending);

  c_rep_capture_at_expiry :
  cover property (@(posedge clk_i) rst_ni && rep_open_q && (rep_age_q == AGE_W'(timeout_q))
                                   && complete_i && (timeout_q > 1));
  c_rep_expired :
  cover property (@(posedge clk_i) rst_ni && expire_edge_i && (timeout_q > 2));
  c_trig_expired :
  cover property (@(posedge clk_i) rst_ni && expire_trig_i && (timeout_q > SETTLE_CYCLES));
  c_job_budget_used :
  cover property (@(posedge clk_i) rst_ni && live_i && (reps_q == 2)
                                   && (job_age_q == AGE_W'(job_budget)));
  // One cycle less than the bound is not always enough
  c_end_token_late :
  cover property (@(posedge clk_i) rst_ni && drain_i && credit_ready_i && !end_emit_i
                                   && (drain_age_q == AGE_W'(DRAIN_CYCLES - 1)));
  c_credit_stall :
  cover property (@(posedge clk_i) rst_ni && credit_stall && (reps_q == 2));
  // A retried repetition still completes in the expiry cycle of its first arm
  c_retry_capture_at_expiry :
  cover property (@(posedge clk_i) rst_ni && rep_open_q && retried_q && complete_i
                                   && (rep_age_q == AGE_W'(timeout_q)) && (timeout_q > 8));
  c_retry_expired :
  cover property (@(posedge clk_i) rst_ni && expire_edge_i && retried_q);
`else
  `TMU_ASSERT(a_rep_tracked, rep_open_q == rep_active_i, clk_i, rst_ni)
  `TMU_ASSERT(a_rep_within_timeout, rep_open_q |-> rep_age_q <= AGE_W'(timeout_q), clk_i, rst_ni)
  `TMU_ASSERT(a_rep_no_early_expiry,
              expire_edge_i |-> rep_open_q && (rep_age_q == AGE_W'(timeout_q)), clk_i, rst_ni)
  `TMU_ASSERT(a_trig_within_timeout, trig_waiting |-> trig_age_q <= AGE_W'(timeout_q), clk_i,
              rst_ni)
  `TMU_ASSERT(a_trig_no_early_expiry,
              expire_trig_i |-> job_trig_q && (trig_age_q == AGE_W'(timeout_q)), clk_i, rst_ni)
  `TMU_ASSERT(a_job_within_budget, live_i |-> job_age_q <= AGE_W'(job_budget), clk_i, rst_ni)
  `TMU_ASSERT(a_end_token_due,
              drain_i && credit_ready_i && (drain_age_q >= AGE_W'(DRAIN_CYCLES)) |-> end_emit_i,
              clk_i, rst_ni)
  `TMU_ASSERT(a_end_token_out, end_emit_i |=> meas_valid_i && meas_i.end_of_job && !busy_i, clk_i,
              rst_ni)
  `TMU_ASSERT(a_arm_free_slot, rep_arm_i |-> !slot_busy_i[alloc_slot_i], clk_i, rst_ni)

  `TMU_ASSERT(l_slots, lemma_slots, clk_i, rst_ni)
  `TMU_ASSERT(l_job_copy, lemma_job_copy, clk_i, rst_ni)
  `TMU_ASSERT(l_timer_run, lemma_timer_run, clk_i, rst_ni)
  `TMU_ASSERT(l_rep_timer, lemma_rep_timer, clk_i, rst_ni)
  `TMU_ASSERT(l_trig_timer, lemma_trig_timer, clk_i, rst_ni)
  `TMU_ASSERT(l_reps_left, lemma_reps_left, clk_i, rst_ni)
  `TMU_ASSERT(l_phase, lemma_phase, clk_i, rst_ni)
  `TMU_ASSERT(l_pre_run, lemma_pre_run, clk_i, rst_ni)
  `TMU_ASSERT(l_settle, lemma_settle, clk_i, rst_ni)
  `TMU_ASSERT(l_trig_delay, lemma_trig_delay, clk_i, rst_ni)
  `TMU_ASSERT(l_arm_age, lemma_arm_age, clk_i, rst_ni)
  `TMU_ASSERT(l_open_age, lemma_open_age, clk_i, rst_ni)
  `TMU_ASSERT(l_lines_quiet, lemma_lines_quiet, clk_i, rst_ni)
  `TMU_ASSERT(l_slots_free, lemma_slots_free, clk_i, rst_ni)
  `TMU_ASSERT(l_open_slot, lemma_open_slot, clk_i, rst_ni)
  `TMU_ASSERT(l_slot_order, lemma_slot_order, clk_i, rst_ni)
  `TMU_ASSERT(l_slot_pending, lemma_slot_pending, clk_i, rst_ni)

  `TMU_COVER(c_rep_capture_at_expiry,
             rep_open_q && (rep_age_q == AGE_W'(timeout_q)) && complete_i && (timeout_q > 1),
             clk_i, rst_ni)
  `TMU_COVER(c_rep_expired, expire_edge_i, clk_i, rst_ni)
  `TMU_COVER(c_trig_expired, expire_trig_i, clk_i, rst_ni)
  `TMU_COVER(c_credit_stall, credit_stall, clk_i, rst_ni)
  `TMU_COVER(c_retry_expired, expire_edge_i && retried_q, clk_i, rst_ni)
`endif

endmodule
