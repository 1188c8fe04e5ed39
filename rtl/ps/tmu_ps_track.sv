// ============================================================================
// tmu_ps_track.sv : in-flight tracker, result checks, verdicts and stop
// ============================================================================

`include "tmu_assert.svh"

module tmu_ps_track
  import tmu_ps_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Run control
  input ps_ctrl_t ctrl_i,
  input logic     local_mode_i,
  input logic     stop_on_fail_i,

  // Entries from the emitter. track_full_o is high while 63 or 64 entries
  // are held, so the vector in the emitter's output register always has room.
  input  ps_track_entry_t track_push_i,
  output logic            track_full_o,

  // Result stream, no backpressure
  input logic       res_valid_i,
  input ps_result_t res_data_i,
  input logic       res_last_i,

  // Match verdict out, chip decision in
  output logic verdict_ready_o,
  output logic verdict_pass_o,
  input  logic decision_valid_i,
  input  logic decision_pass_i,

  // Stop request out, chip stop in
  output logic stop_req_o,
  input  logic stop_i,

  // Decisions taken, registered one-cycle pulses to fetch and emitter
  output ps_decision_t decision_o,
  output logic         stop_take_o,

  // Failing vectors and match timeouts, registered
  output ps_fail_t fail_o,

  // Status
  output logic      [VNUM_W-1:0] result_count_o,
  output logic                   match_wait_o,
  output logic                   run_done_o,
  output ps_error_t              result_err_o,
  output ps_error_t              timeout_err_o
);

  localparam int unsigned PtrW = $clog2(TRACK_DEPTH);

  // ==========================================================================
  // Run window
  // ==========================================================================
  logic clear;
  logic idle;
  logic ended_q;
  logic active;

  // Verdict and stop state is cleared while idle rather than by the start
  // pulse, so that a stop taken in the cycle of the start pulse is kept.
  assign clear  = ctrl_i.start || ctrl_i.flush;
  assign idle   = !ctrl_i.running || ctrl_i.flush;
  assign active = ctrl_i.running && !ctrl_i.flush;

  // ==========================================================================
  // Entry queue
  // ==========================================================================
  ps_track_entry_t [  TRACK_DEPTH-1:0] entry_q;
  logic            [         PtrW-1:0] head_q;
  logic            [         PtrW-1:0] tail_q;
  logic            [TRACK_LEVEL_W-1:0] level_q;
  logic                                full_q;

  ps_track_entry_t                     head;
  logic                                push;
  logic                                pop;
  logic            [TRACK_LEVEL_W-1:0] level_next;

  assign head       = entry_q[head_q];
  assign push       = track_push_i.valid && ctrl_i.running;
  assign level_next = level_q + TRACK_LEVEL_W'(push) - TRACK_LEVEL_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      level_q <= '0;
      full_q  <= 1'b0;
    end else if (clear) begin
      head_q  <= '0;
      tail_q  <= '0;
      level_q <= '0;
      full_q  <= 1'b0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      level_q <= level_next;
      full_q  <= (level_next >= TRACK_LEVEL_W'(TRACK_FULL_LEVEL));
    end
  end

  // Entry storage needs no reset, the level says which entries hold data
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[tail_q] <= track_push_i;
    end
  end

  assign track_full_o = full_q;

  // ==========================================================================
  // Result checks
  // ==========================================================================
  logic [VNUM_W-1:0] count_q;
  logic [VNUM_W-1:0] number;
  logic              take;
  logic              tg_error;
  logic              no_entry;
  logic              seq_bad;
  logic              last_bad;
  logic              check_fail;
  logic              result_ok;

  // A result in the cycle of the start pulse is the first of the new run
  assign number     = ctrl_i.start ? '0 : count_q;

  assign take       = res_valid_i && active && !ended_q;
  assign tg_error   = res_data_i.error;
  assign no_entry   = (level_q == '0);
  assign seq_bad    = (res_data_i.seq != number[RES_SEQ_W-1:0]);
  assign last_bad   = (res_last_i != head.last);
  assign check_fail = take && (tg_error || no_entry || seq_bad || last_bad);
  assign result_ok  = take && !check_fail;
  assign pop        = result_ok;

  // A failing check or the END result ends the run, and results in the
  // cycle after it are ignored although RUNNING is still set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= 1'b0;
    end else if (idle) begin
      ended_q <= 1'b0;
    end else if (check_fail || (result_ok && head.last)) begin
      ended_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Result use
  // ==========================================================================
  logic               body_result;
  logic               plain_fail;
  logic               iter_end;
  logic [PS_PINS-1:0] iter_mask;

  assign body_result = result_ok && !head.pad && head.body;
  assign plain_fail  = result_ok && !head.pad && !head.body && (res_data_i.fail != '0);
  assign iter_end    = body_result && head.iter_end;

  // ==========================================================================
  // Match verdict and decision
  // ==========================================================================
  logic [    PS_PINS-1:0] iter_fail_q;
  logic                   waiting_q;
  logic                   verdict_pass_q;
  logic                   iter_last_q;
  logic [LINE_ADDR_W-1:0] iter_addr_q;
  logic [     VNUM_W-1:0] iter_vnum_q;
  logic                   stop_taken_q;
  logic                   stop_req_q;
  logic                   neutral;
  logic                   take_stop;
  logic                   take_decision;
  logic                   decided_pass;
  logic                   timeout;

  assign iter_mask = iter_fail_q | res_data_i.fail;
  assign neutral = !ctrl_i.running || local_mode_i || stop_taken_q;

  assign take_stop = active && !stop_taken_q && (local_mode_i ? stop_req_q : stop_i);
  assign take_decision = active && waiting_q && !stop_taken_q && !take_stop
                         && (local_mode_i || decision_valid_i);
  assign decided_pass = local_mode_i ? verdict_pass_q : decision_pass_i;
  assign timeout = take_decision && !decided_pass && iter_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iter_fail_q    <= '0;
      waiting_q      <= 1'b0;
      verdict_pass_q <= 1'b0;
      iter_last_q    <= 1'b0;
      iter_addr_q    <= '0;
      iter_vnum_q    <= '0;
      stop_taken_q   <= 1'b0;
      stop_req_q     <= 1'b0;
    end else if (idle) begin
      iter_fail_q    <= '0;
      waiting_q      <= 1'b0;
      verdict_pass_q <= 1'b0;
      iter_last_q    <= 1'b0;
      stop_taken_q   <= 1'b0;
      stop_req_q     <= 1'b0;
    end else begin
      // Iteration mask, restarted after every iteration end. An iteration
      // that ends after a stop gets no verdict.
      if (iter_end) begin
        iter_fail_q    <= '0;
        waiting_q      <= !stop_taken_q;
        verdict_pass_q <= (iter_mask == '0);
        iter_last_q    <= head.match_last;
        iter_addr_q    <= head.addr;
        iter_vnum_q    <= number;
      end else if (body_result) begin
        iter_fail_q <= iter_mask;
      end

      if (take_decision) begin
        waiting_q <= 1'b0;
      end
      if (take_stop) begin
        stop_taken_q <= 1'b1;
        waiting_q    <= 1'b0;
      end

      if (stop_on_fail_i && (plain_fail || timeout)) begin
        stop_req_q <= 1'b1;
      end
    end
  end

  // The mask of the iteration just decided, kept for a match timeout entry
  logic [PS_PINS-1:0] decided_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_mask_q <= '0;
    end else if (iter_end) begin
      decided_mask_q <= iter_mask;
    end
  end

  assign verdict_ready_o = neutral || waiting_q;
  assign verdict_pass_o  = neutral || verdict_pass_q;
  assign stop_req_o      = !neutral && stop_req_q;
  assign match_wait_o    = waiting_q;

  // ==========================================================================
  // Registered outputs
  // ==========================================================================
  ps_decision_t decision_q;
  logic         stop_take_q;
  ps_fail_t     fail_q;
  logic         run_done_q;
  ps_error_t    result_err_q;
  ps_error_t    timeout_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      decision_q    <= '0;
      stop_take_q   <= 1'b0;
      fail_q        <= '0;
      run_done_q    <= 1'b0;
      result_err_q  <= '0;
      timeout_err_q <= '0;
    end else begin
      decision_q.valid    <= take_decision;
      decision_q.pass     <= decided_pass;
      stop_take_q         <= take_stop;
      run_done_q          <= result_ok && head.last;
      fail_q.valid        <= plain_fail || timeout;
      result_err_q.valid  <= check_fail;
      timeout_err_q.valid <= timeout;

      if (ctrl_i.start || take) begin
        count_q <= number + VNUM_W'(take);
      end

      if (plain_fail) begin
        fail_q.kind <= KIND_FAIL;
        fail_q.vnum <= number;
        fail_q.addr <= head.addr;
        fail_q.mask <= res_data_i.fail;
      end else if (timeout) begin
        fail_q.kind <= KIND_MATCH_TIMEOUT;
        fail_q.vnum <= iter_vnum_q;
        fail_q.addr <= iter_addr_q;
        fail_q.mask <= decided_mask_q;
      end

      if (check_fail) begin
        result_err_q.code <= tg_error ? ERR_TG : ERR_SEQUENCE;
        result_err_q.cause <= tg_error ? '0
                            : no_entry ? CAUSE_NO_ENTRY : seq_bad ? CAUSE_SEQ : CAUSE_LAST;
        result_err_q.addr <= no_entry ? '0 : head.addr;
        result_err_q.vnum <= number;
      end

      if (timeout) begin
        timeout_err_q.code  <= ERR_MATCH_TIMEOUT;
        timeout_err_q.cause <= '0;
        timeout_err_q.addr  <= iter_addr_q;
        timeout_err_q.vnum  <= iter_vnum_q;
      end
    end
  end

  assign decision_o     = decision_q;
  assign stop_take_o    = stop_take_q;
  assign fail_o         = fail_q;
  assign run_done_o     = run_done_q;
  assign result_err_o   = result_err_q;
  assign timeout_err_o  = timeout_err_q;
  assign result_count_o = count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT(a_no_overflow, push |-> (level_q < TRACK_LEVEL_W'(TRACK_DEPTH)) || pop, clk_i, rst_ni)
  `TMU_ASSERT(a_pop_has_entry, pop |-> level_q != '0, clk_i, rst_ni)
  `TMU_ASSERT(a_decision_once, take_decision |=> !take_decision, clk_i, rst_ni)
  `TMU_ASSERT(a_no_result_in_wait_body, waiting_q && result_ok |-> head.pad, clk_i, rst_ni)
  `TMU_ASSERT(a_neutral_idle, !ctrl_i.running |-> verdict_ready_o && verdict_pass_o && !stop_req_o,
              clk_i, rst_ni)
  `TMU_ASSERT(a_one_stop, take_stop |=> !take_stop, clk_i, rst_ni)
  `TMU_ASSERT(a_fail_or_timeout, !(plain_fail && timeout), clk_i, rst_ni)
  `TMU_ASSERT(a_no_wait_after_stop, stop_taken_q |-> !waiting_q, clk_i, rst_ni)
  `TMU_ASSERT(a_fresh_at_start, ctrl_i.start |-> !stop_taken_q && !waiting_q && !ended_q, clk_i,
              rst_ni)

  // Corner cases
  `TMU_COVER(c_full, full_q, clk_i, rst_ni)
  `TMU_COVER(c_iter_pass, iter_end && (iter_mask == '0), clk_i, rst_ni)
  `TMU_COVER(c_timeout, timeout, clk_i, rst_ni)
  `TMU_COVER(c_stop_beats_decision, take_stop && waiting_q, clk_i, rst_ni)
  `TMU_COVER(c_seq_error, check_fail && !tg_error && !no_entry && seq_bad, clk_i, rst_ni)
  `TMU_COVER(c_last_error, check_fail && !tg_error && !no_entry && !seq_bad, clk_i, rst_ni)
  `TMU_COVER(c_no_entry, check_fail && !tg_error && no_entry, clk_i, rst_ni)
  `TMU_COVER(c_tg_error, check_fail && tg_error, clk_i, rst_ni)
  `TMU_COVER(c_result_at_start, take && ctrl_i.start, clk_i, rst_ni)
  `TMU_COVER(c_stop_at_start, take_stop && ctrl_i.start, clk_i, rst_ni)
  `TMU_COVER(c_iter_end_after_stop, iter_end && stop_taken_q, clk_i, rst_ni)

endmodule
