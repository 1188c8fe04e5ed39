// ============================================================================
// tmu_edge_seq_bind.sv : binds the progress checks into every sequencer
// ============================================================================

// EDGE_W is the width of one slot edge record of tmu_edge_slots (four flags,
// count, two code flags, span, two stamps and pair flag). It is spelled out
// from the package widths because Verilator cannot size a bind parameter from
// a signal inside a child instance. A wrong width shifts the flags that the
// slot lemma reads, so it fails rather than passes.

// The proof narrows the copied timeout and repetition count to keep the
// budget multiplier small. Simulation keeps the full widths.
`ifndef EDGE_SEQ_CHECK_TIMEOUT_W
`define EDGE_SEQ_CHECK_TIMEOUT_W tmu_pkg::TIMEOUT_W
`endif
`ifndef EDGE_SEQ_CHECK_REPS_W
`define EDGE_SEQ_CHECK_REPS_W tmu_pkg::REPS_W
`endif

bind tmu_edge_seq tmu_edge_seq_progress #(
  .CHECK_TIMEOUT_W(`EDGE_SEQ_CHECK_TIMEOUT_W),
  .CHECK_REPS_W   (`EDGE_SEQ_CHECK_REPS_W),
  .DELAY_W        (DELAY_W),
  .SLOT_W         (SLOT_W),
  .NUM_SLOTS      (NUM_SLOTS),
  .EDGE_W         (4 + tmu_pkg::COUNT_W + 2 + tmu_pkg::SPAN_W + 2 * tmu_pkg::STAMP_W + 1),
  .CNT_STAGES     (tmu_pkg::DEC_LAT - 1)
) u_progress (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .pop_i(pop),
  .head_job_i(head_job_i),
  .meas_valid_i(meas_valid_o),
  .meas_i(meas_o),
  .busy_i(busy_o),
  .settle_i(state_q == JOB_SETTLE),
  .wait_trig_i(state_q == JOB_WAIT_TRIG),
  .trig_delay_i(state_q == JOB_TRIG_DELAY),
  .run_i(state_q == JOB_RUN),
  .live_i(state_q inside {JOB_SETTLE, JOB_WAIT_TRIG, JOB_TRIG_DELAY, JOB_RUN}),
  .drain_i(state_q == JOB_DRAIN),
  .rep_arm_i(rep_arm),
  .retry_arm_i(retry_arm),
  .arm_pend_i(arm_pend_q),
  .rep_active_i(rep_active_q),
  .complete_i(complete_now),
  .end_now_i(end_now),
  .expire_edge_i(expire_edge),
  .expire_trig_i(expire_trig),
  .end_emit_i(end_emit),
  .credit_ready_i(end_credit_q || (credit_q != '0)),
  .job_i(job_q),
  .timer_i(timer_q),
  .timer_run_i(timer_run_q),
  .reps_done_i(reps_done_q),
  .delay_i(delay_q),
  .cur_slot_i(cur_slot_q),
  .alloc_slot_i(alloc_slot_q),
  .emit_slot_i(u_slots.emit_slot_q),
  .used_i(used),
  .line_state_i({
    g_line[2].u_line_ctrl.state_q, g_line[1].u_line_ctrl.state_q, g_line[0].u_line_ctrl.state_q
  }),
  .captured_i(captured_cur),
  .chained_i(chained),
  .slot_busy_i(u_slots.slot_busy_q),
  .slot_done_i(u_slots.slot_done_q),
  .edge_i(u_slots.edge_q),
  .match_pend_i(u_slots.match_pend_q),
  .match_slot_i(u_slots.match_slot_q),
  .cnt_valid_i(u_slots.cnt_valid_q),
  .cnt_slot_i(u_slots.cnt_slot_q),
  .pair_valid_i(u_slots.pair_pipe_valid_q),
  .pair_slot_i(u_slots.pair_pipe_slot_q)
);
