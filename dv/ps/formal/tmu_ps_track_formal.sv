// ============================================================================
// tmu_ps_track_formal.sv : tracker proof harness
// ============================================================================

`include "tmu_assert.svh"

module tmu_ps_track_formal
  import tmu_ps_pkg::*;
(
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     start_cmd_i,
  input logic                     abort_cmd_i,
  input logic                     local_mode_i,
  input logic                     stop_on_fail_i,
  input logic                     load_i,
  input ps_track_entry_t          load_entry_i,
  input logic                     vec_ready_i,
  input logic                     res_valid_i,
  input logic                     res_error_i,
  input logic       [PS_PINS-1:0] res_fail_i,
  input logic       [PS_PINS-1:0] res_compared_i,
  input logic                     decision_valid_i,
  input logic                     decision_pass_i,
  input logic                     stop_i,
  input logic                     watch_i
);

  localparam int unsigned PTR_W   = $clog2(TRACK_DEPTH);
  localparam int unsigned LEVEL_W = TRACK_LEVEL_W;

  // ==========================================================================
  // Unit under test
  // ==========================================================================
  ps_ctrl_t          ctrl;
  logic              local_q;
  logic              stop_on_fail_q;
  ps_track_entry_t   track_push;
  logic              track_full;
  logic              res_valid;
  ps_result_t        res_data;
  logic              res_last;
  logic              verdict_ready;
  logic              verdict_pass;
  logic              stop_req;
  ps_decision_t      decision;
  logic              stop_take;
  ps_fail_t          fail;
  logic [VNUM_W-1:0] result_count;
  logic              match_wait;
  logic              run_done;
  ps_error_t         result_err;
  ps_error_t         timeout_err;

  tmu_ps_track u_track (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctrl_i           (ctrl),
    .local_mode_i     (local_q),
    .stop_on_fail_i   (stop_on_fail_q),
    .track_push_i     (track_push),
    .track_full_o     (track_full),
    .res_valid_i      (res_valid),
    .res_data_i       (res_data),
    .res_last_i       (res_last),
    .verdict_ready_o  (verdict_ready),
    .verdict_pass_o   (verdict_pass),
    .decision_valid_i (decision_valid_i),
    .decision_pass_i  (decision_pass_i),
    .stop_req_o       (stop_req),
    .stop_i           (stop_i),
    .decision_o       (decision),
    .stop_take_o      (stop_take),
    .fail_o           (fail),
    .result_count_o   (result_count),
    .match_wait_o     (match_wait),
    .run_done_o       (run_done),
    .result_err_o     (result_err),
    .timeout_err_o    (timeout_err)
  );

  // ==========================================================================
  // Run control
  // ==========================================================================
  // The register file's rules: START only while idle, configuration written
  // only while idle, flush on ABORT or a failing check, a normal end in the
  // cycle after run_done.
  logic running_q;
  logic start_q;
  logic abort_q;
  logic start_cmd;
  logic abort_cmd;
  logic flush;

  assign start_cmd = start_cmd_i && !running_q;
  assign abort_cmd = abort_cmd_i && running_q;
  assign flush     = running_q && ((abort_q && !run_done) || result_err.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q      <= 1'b0;
      start_q        <= 1'b0;
      abort_q        <= 1'b0;
      local_q        <= CONFIG_LOCAL_RESET;
      stop_on_fail_q <= 1'b0;
    end else begin
      start_q <= start_cmd;
      abort_q <= abort_cmd;
      if (start_cmd) begin
        running_q <= 1'b1;
      end else if (flush || (running_q && run_done)) begin
        running_q <= 1'b0;
      end
      if (!running_q) begin
        local_q        <= local_mode_i;
        stop_on_fail_q <= stop_on_fail_i;
      end
    end
  end

  always_comb begin
    ctrl         = '0;
    ctrl.running = running_q;
    ctrl.start   = start_q;
    ctrl.flush   = flush;
  end

  // ==========================================================================
  // Emitter output register
  // ==========================================================================
  // A vector is loaded only while the tracker is not full and is pushed in
  // the cycle the port takes it. Nothing is loaded after the END vector.
  logic            out_valid_q;
  ps_track_entry_t out_entry_q;
  logic            done_q;
  logic            reg_free;
  logic            load;
  logic            taken;

  assign reg_free = !out_valid_q || vec_ready_i;
  assign load     = load_i && running_q && !flush && reg_free && !track_full && !done_q;
  assign taken    = out_valid_q && vec_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_entry_q <= '0;
      done_q      <= 1'b0;
    end else if (start_q || flush) begin
      out_valid_q <= 1'b0;
      done_q      <= 1'b0;
    end else if (load) begin
      out_valid_q       <= 1'b1;
      out_entry_q       <= load_entry_i;
      out_entry_q.valid <= 1'b1;
      done_q            <= load_entry_i.last;
    end else if (taken) begin
      out_valid_q <= 1'b0;
    end
  end

  always_comb begin
    track_push       = out_entry_q;
    track_push.valid = taken;
  end

  // ==========================================================================
  // Reference counts and result stream
  // ==========================================================================
  // The timing generator returns one result per vector, in order, and only
  // for vectors taken in earlier cycles. SEQ is the vector number.
  logic [VNUM_W-1:0] pushed_q;
  logic [VNUM_W-1:0] popped_q;
  logic [VNUM_W-1:0] taken_q;
  logic [VNUM_W-1:0] in_flight;
  logic [VNUM_W-1:0] last_num_q;
  logic              last_pushed_q;
  logic              flushed_q;
  logic              ended_q;
  logic              take_ref;
  logic              take_ok;

  assign in_flight = pushed_q - popped_q;
  assign res_valid = res_valid_i && running_q && !start_q && (in_flight != '0) && !ended_q;
  assign res_last  = last_pushed_q && (popped_q == last_num_q);
  assign take_ref  = res_valid && !flush;
  assign take_ok   = take_ref && !res_error_i;

  always_comb begin
    res_data          = '0;
    res_data.error    = res_error_i;
    res_data.seq      = popped_q[RES_SEQ_W-1:0];
    res_data.compared = res_compared_i;
    res_data.fail     = res_fail_i;
  end

  // Counts restart at START. A flush drops the tracker's entries but not the
  // counts, so the queue lemmas hold only until a flush.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q      <= '0;
      popped_q      <= '0;
      taken_q       <= '0;
      last_num_q    <= '0;
      last_pushed_q <= 1'b0;
      flushed_q     <= 1'b0;
    end else if (start_q) begin
      pushed_q      <= '0;
      popped_q      <= '0;
      taken_q       <= '0;
      last_pushed_q <= 1'b0;
      flushed_q     <= 1'b0;
    end else begin
      pushed_q <= pushed_q + VNUM_W'(taken);
      popped_q <= popped_q + VNUM_W'(take_ok);
      taken_q  <= taken_q + VNUM_W'(take_ref);
      if (taken && out_entry_q.last) begin
        last_pushed_q <= 1'b1;
        last_num_q    <= pushed_q;
      end
      if (flush) begin
        flushed_q <= 1'b1;
      end
    end
  end

  // Results are taken through the END result or the first failing one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= 1'b0;
    end else if (!running_q || flush) begin
      ended_q <= 1'b0;
    end else if (take_ref && (res_error_i || res_last)) begin
      ended_q <= 1'b1;
    end
  end

  // Outputs expected one cycle later
  logic error_exp_q;
  logic done_exp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_exp_q <= 1'b0;
      done_exp_q  <= 1'b0;
    end else begin
      error_exp_q <= take_ref && res_error_i;
      done_exp_q  <= take_ok && res_last;
    end
  end

  // ==========================================================================
  // Watched entry
  // ==========================================================================
  // One pushed entry, picked anywhere in the trace, must come back as the
  // head exactly when the result with its vector number is taken.
  logic              watch_live_q;
  logic [VNUM_W-1:0] watch_num_q;
  ps_track_entry_t   watch_entry_q;
  logic              watch;
  logic              watch_pop;

  assign watch     = watch_i && taken && !watch_live_q;
  assign watch_pop = take_ok && watch_live_q && (popped_q == watch_num_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_live_q  <= 1'b0;
      watch_num_q   <= '0;
      watch_entry_q <= '0;
    end else if (start_q || flush || watch_pop) begin
      watch_live_q <= 1'b0;
    end else if (watch) begin
      watch_live_q  <= 1'b1;
      watch_num_q   <= pushed_q;
      watch_entry_q <= track_push;
    end
  end

  // ==========================================================================
  // Match iterations
  // ==========================================================================
  // iter_open_q spans from the load of an iteration end to its decision.
  // Only pads are loaded meanwhile, as the fetch waits, and the END pad only
  // after a stop. So at most one iteration end is in flight.
  logic              stop_seen_q;
  logic              stop_seen;
  logic              iter_open_q;
  logic              iter_flight_q;
  logic [VNUM_W-1:0] iter_num_q;
  logic              iter_result;
  logic              owed_q;
  logic              pending;

  assign stop_seen   = stop_seen_q || stop_take;
  assign iter_result = take_ok && iter_flight_q && (popped_q == iter_num_q);
  assign pending     = owed_q && !decision.valid && !stop_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_seen_q   <= 1'b0;
      iter_open_q   <= 1'b0;
      iter_flight_q <= 1'b0;
      iter_num_q    <= '0;
      owed_q        <= 1'b0;
    end else begin
      if (!running_q || flush) begin
        stop_seen_q <= 1'b0;
      end else if (stop_take) begin
        stop_seen_q <= 1'b1;
      end

      if (start_q || flush || !running_q) begin
        iter_open_q <= 1'b0;
      end else if (load && load_entry_i.iter_end) begin
        iter_open_q <= 1'b1;
      end else if (decision.valid) begin
        iter_open_q <= 1'b0;
      end

      if (start_q || flush) begin
        iter_flight_q <= 1'b0;
      end else if (taken && out_entry_q.iter_end) begin
        iter_flight_q <= 1'b1;
        iter_num_q    <= pushed_q;
      end else if (iter_result) begin
        iter_flight_q <= 1'b0;
      end

      // A verdict is owed from the cycle after its iteration end result
      if (start_q || flush || !running_q) begin
        owed_q <= 1'b0;
      end else if (iter_result && !stop_seen) begin
        owed_q <= 1'b1;
      end else if (decision.valid || stop_take) begin
        owed_q <= 1'b0;
      end
    end
  end

  // Decision expectations, one cycle later
  logic pending_prev_q;
  logic pending_long_q;
  logic due_q;
  logic pass_exp_q;
  logic abandoned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_prev_q <= 1'b0;
      pending_long_q <= 1'b0;
      due_q          <= 1'b0;
      pass_exp_q     <= 1'b0;
      abandoned_q    <= 1'b0;
    end else begin
      pending_prev_q <= pending;
      pending_long_q <= pending && pending_prev_q;
      due_q          <= pending && running_q && !flush && (local_q || decision_valid_i);
      pass_exp_q     <= decision_pass_i;
      if (start_q) begin
        abandoned_q <= 1'b0;
      end else if (flush && pending) begin
        abandoned_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Marks of a loaded vector as the emitter forms them
  logic env_marks;
  logic env_wait;

  assign env_marks = !load_i
      || ((!load_entry_i.pad || (!load_entry_i.body && !load_entry_i.iter_end))
      && (!load_entry_i.iter_end || (load_entry_i.body && !load_entry_i.pad))
      && (!load_entry_i.match_last || load_entry_i.iter_end));
  assign env_wait = !load_i || !running_q
      || (!iter_open_q || (load_entry_i.pad && (!load_entry_i.last || stop_seen)));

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
    assume (env_marks);
    assume (env_wait);
  end
`else
  `TMU_ASSERT(a_env_marks, env_marks, clk_i, rst_ni)
  `TMU_ASSERT(a_env_wait, env_wait, clk_i, rst_ni)
`endif

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================
  // Each lemma is an invariant of the design and is asserted as well.
  logic [    LEVEL_W-1:0] flight_level;
  logic [     VNUM_W-1:0] watch_offset;
  logic [     VNUM_W-1:0] last_offset;
  logic [     VNUM_W-1:0] iter_offset;
  logic [TRACK_DEPTH-1:0] slot_live;
  logic [TRACK_DEPTH-1:0] slot_marks;
  logic                   lemma_emit;
  logic                   lemma_queue;
  logic                   lemma_results;
  logic                   lemma_watch;
  logic                   lemma_slots;
  logic                   lemma_iter;

  assign flight_level = in_flight[LEVEL_W-1:0];
  assign watch_offset = watch_num_q - popped_q;
  assign last_offset  = last_num_q - popped_q;
  assign iter_offset  = iter_num_q - popped_q;

  for (genvar slot = 0; slot < TRACK_DEPTH; slot++) begin : g_slot
    logic [PTR_W-1:0] offset;
    ps_track_entry_t  entry;

    assign offset           = PTR_W'(slot) - popped_q[PTR_W-1:0];
    assign entry            = u_track.entry_q[slot];
    assign slot_live[slot]  = ({1'b0, offset} < flight_level);
    assign slot_marks[slot] = !slot_live[slot] || (entry.valid
        && (entry.last == (last_pushed_q && (last_num_q[PTR_W-1:0] == PTR_W'(slot))))
        && (entry.iter_end == (iter_flight_q && (iter_num_q[PTR_W-1:0] == PTR_W'(slot))))
        && (!entry.iter_end || (entry.body && !entry.pad)));
  end

  assign lemma_emit = (running_q || !out_valid_q) && (!flushed_q || !running_q || start_q)
      && (!done_exp_q || (last_pushed_q && ended_q))
      && (!out_valid_q || ((!out_entry_q.pad || (!out_entry_q.body && !out_entry_q.iter_end))
      && (!out_entry_q.iter_end || (out_entry_q.body && !out_entry_q.pad))))
      && (flushed_q || (done_q == (last_pushed_q || (out_valid_q && out_entry_q.last))))
      && (!out_valid_q || !out_entry_q.last || !last_pushed_q)
      && (!last_pushed_q || (!out_valid_q && (last_num_q == pushed_q - VNUM_W'(1)))
      || flushed_q);

  assign lemma_queue = flushed_q || ((in_flight <= VNUM_W'(TRACK_DEPTH))
      && ((in_flight + VNUM_W'(out_valid_q)) <= VNUM_W'(TRACK_DEPTH))
      && (u_track.level_q == flight_level)
      && (u_track.head_q == popped_q[PTR_W-1:0])
      && (u_track.tail_q == pushed_q[PTR_W-1:0]));

  assign lemma_results = (u_track.full_q == (u_track.level_q >= LEVEL_W'(TRACK_FULL_LEVEL)))
      && (u_track.count_q == taken_q)
      && (u_track.ended_q == ended_q)
      && (flushed_q || (taken_q == popped_q) || (ended_q && (taken_q == popped_q + 1'b1)))
      && (!last_pushed_q || flushed_q || (last_offset < in_flight) || (in_flight == '0))
      && (!ended_q || (taken_q != popped_q) || (last_pushed_q && (in_flight == '0)));

  assign lemma_watch = !watch_live_q || ((watch_offset < in_flight)
      && (u_track.entry_q[watch_num_q[PTR_W-1:0]] == watch_entry_q) && !flushed_q);

  assign lemma_slots = flushed_q || (&slot_marks);

  assign lemma_iter = (u_track.stop_taken_q == stop_seen)
      && (u_track.waiting_q == pending)
      && (!iter_flight_q || (iter_open_q && !owed_q && !flushed_q && (iter_offset < in_flight)))
      && (!owed_q || (iter_open_q && !stop_seen_q))
      && (!out_valid_q || !out_entry_q.iter_end || (iter_open_q && !iter_flight_q && !owed_q));

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  // Every result taken pops exactly one entry, the one with its vector number
  a_pair : assert property (@(posedge clk_i)
    !rst_ni || !watch_pop || (u_track.head == watch_entry_q));
  a_pop : assert property (@(posedge clk_i)
    !rst_ni || (u_track.pop == take_ok));
  a_result_count : assert property (@(posedge clk_i)
    !rst_ni || (result_count == taken_q));
  a_result_error : assert property (@(posedge clk_i)
    !rst_ni || ((result_err.valid == error_exp_q) && (!result_err.valid || (result_err.code == ERR_TG))));
  a_run_done : assert property (@(posedge clk_i)
    !rst_ni || (run_done == done_exp_q));

  // Never overflows, and full exactly at 63 or more in flight
  a_no_overflow : assert property (@(posedge clk_i)
    !rst_ni || ((u_track.level_q <= LEVEL_W'(TRACK_DEPTH))
    && (!u_track.push || (u_track.level_q < LEVEL_W'(TRACK_DEPTH)))));
  a_full : assert property (@(posedge clk_i)
    !rst_ni || flushed_q || (track_full == (in_flight >= VNUM_W'(TRACK_FULL_LEVEL))));

  // One decision per iteration end, only while its verdict waits
  a_decision_owed : assert property (@(posedge clk_i)
    !rst_ni || !decision.valid || pending_prev_q);
  a_decision_due : assert property (@(posedge clk_i)
    !rst_ni || !due_q || decision.valid || stop_take);
  a_decision_pass : assert property (@(posedge clk_i)
    !rst_ni || !decision.valid || local_q || (decision.pass == pass_exp_q));
  a_match_wait : assert property (@(posedge clk_i)
    !rst_ni || (match_wait == pending));
  a_verdict_ready : assert property (@(posedge clk_i)
    !rst_ni || (verdict_ready == (!running_q || local_q || stop_seen || pending)));

  // Lemmas
  a_lemma_emit : assert property (@(posedge clk_i) !rst_ni || lemma_emit);
  a_lemma_queue : assert property (@(posedge clk_i) !rst_ni || lemma_queue);
  a_lemma_results : assert property (@(posedge clk_i) !rst_ni || lemma_results);
  a_lemma_watch : assert property (@(posedge clk_i) !rst_ni || lemma_watch);
  a_lemma_slots : assert property (@(posedge clk_i) !rst_ni || lemma_slots);
  a_lemma_iter : assert property (@(posedge clk_i) !rst_ni || lemma_iter);

  // Reachability
  c_watch_pop : cover property (@(posedge clk_i)
    rst_ni && watch_pop && (watch_num_q != '0) && (in_flight > VNUM_W'(2)));
  c_decision_sync : cover property (@(posedge clk_i)
    rst_ni && decision.valid && !local_q && pending_long_q);
  c_decision_local : cover property (@(posedge clk_i)
    rst_ni && decision.valid && local_q);
  c_stop_in_wait : cover property (@(posedge clk_i)
    rst_ni && stop_take && owed_q);
  c_iter_after_stop : cover property (@(posedge clk_i)
    rst_ni && iter_result && stop_seen);
  c_restart_after_wait : cover property (@(posedge clk_i)
    rst_ni && start_q && abandoned_q);
`else
  `TMU_ASSERT(a_pair, watch_pop |-> u_track.head == watch_entry_q, clk_i, rst_ni)
  `TMU_ASSERT(a_pop, u_track.pop == take_ok, clk_i, rst_ni)
  `TMU_ASSERT(a_result_count, result_count == taken_q, clk_i, rst_ni)
  `TMU_ASSERT(a_result_error, take_ref && res_error_i |=> result_err.valid
              && result_err.code == ERR_TG, clk_i, rst_ni)
  `TMU_ASSERT(a_result_error_only, !(take_ref && res_error_i) |=> !result_err.valid, clk_i,
              rst_ni)
  `TMU_ASSERT(a_run_done, take_ok && res_last |=> run_done, clk_i, rst_ni)
  `TMU_ASSERT(a_run_done_only, !(take_ok && res_last) |=> !run_done, clk_i, rst_ni)
  `TMU_ASSERT(a_no_overflow, u_track.level_q <= LEVEL_W'(TRACK_DEPTH), clk_i, rst_ni)
  `TMU_ASSERT(a_no_push_full, u_track.push |-> u_track.level_q < LEVEL_W'(TRACK_DEPTH), clk_i,
              rst_ni)
  `TMU_ASSERT(a_full, !flushed_q |-> track_full == (in_flight >= VNUM_W'(TRACK_FULL_LEVEL)),
              clk_i, rst_ni)
  `TMU_ASSERT(a_decision_owed, decision.valid |-> $past(pending), clk_i, rst_ni)
  `TMU_ASSERT(a_decision_due, pending && running_q && !flush && (local_q || decision_valid_i)
              |=> decision.valid || stop_take, clk_i, rst_ni)
  `TMU_ASSERT(a_decision_pass, decision.valid && !local_q |-> decision.pass == $past(
              decision_pass_i), clk_i, rst_ni)
  `TMU_ASSERT(a_match_wait, match_wait == pending, clk_i, rst_ni)
  `TMU_ASSERT(a_verdict_ready, verdict_ready == (!running_q || local_q || stop_seen || pending),
              clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_emit, lemma_emit, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_queue, lemma_queue, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_results, lemma_results, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_watch, lemma_watch, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_slots, lemma_slots, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_iter, lemma_iter, clk_i, rst_ni)
`endif

endmodule
