// ============================================================================
// tmu_tg_period_formal.sv : period generator issue loop proof harness
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_period_formal
  import tmu_tg_pkg::*;
(
  input logic           clk_i,
  input logic           rst_ni,
  input tg_cmd_t        cmd_i,
  input logic           start_i,
  input logic           vec_valid_i,
  input tg_vector_t     vec_data_i,
  input tg_period_wr_t  period_wr_i,
  input tg_cal_cfg_t    cal_cfg_i,
  input tg_cal_vector_t cal_vector_i,
  input logic           pins_idle_i,
  input logic           trig_idle_i,
  input logic           last_result_i,
  input logic           fatal_i
);

  localparam int unsigned DRAIN_W = $clog2(RETURN_LAT + 2);

  // ==========================================================================
  // Unit under test
  // ==========================================================================
  logic [SET_W-1:0]        period_rd_set_q;
  logic                    vec_ready;
  logic [PERIOD_W-1:0]     period_rd_data;
  tg_issue_t               issue;
  logic                    issue_trig;
  logic [CYCLE_W-1:0]      now;
  tg_state_e               state;
  logic [FIFO_LEVEL_W-1:0] fifo_level;
  logic                    end_taken;
  logic                    abort;
  logic                    drivers_off;
  logic                    run_done;
  logic                    cal_start;
  logic                    cal_done;
  tg_error_t               underrun_err;
  tg_error_t               abort_err;

  tmu_tg_period u_period (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cmd_i            (cmd_i),
    .start_i          (start_i),
    .vec_valid_i      (vec_valid_i),
    .vec_ready_o      (vec_ready),
    .vec_data_i       (vec_data_i),
    .period_wr_i      (period_wr_i),
    .period_rd_set_i  (period_rd_set_q),
    .period_rd_data_o (period_rd_data),
    .cal_cfg_i        (cal_cfg_i),
    .cal_vector_i     (cal_vector_i),
    .pins_idle_i      (pins_idle_i),
    .trig_idle_i      (trig_idle_i),
    .last_result_i    (last_result_i),
    .fatal_i          (fatal_i),
    .issue_o          (issue),
    .issue_trig_o     (issue_trig),
    .now_o            (now),
    .state_o          (state),
    .fifo_level_o     (fifo_level),
    .end_taken_o      (end_taken),
    .abort_o          (abort),
    .drivers_off_o    (drivers_off),
    .run_done_o       (run_done),
    .cal_start_o      (cal_start),
    .cal_done_o       (cal_done),
    .underrun_err_o   (underrun_err),
    .abort_err_o      (abort_err)
  );

  // ==========================================================================
  // Reference start times
  // ==========================================================================
  // The period of the last issued vector is read back through the table
  // port. The table cannot change while a run is active.
  logic                running;
  logic                calibrating;
  logic                run_issue;
  logic                cal_issue;
  logic [T0_W-1:0]     issue_t0;
  logic [T0_W-1:0]     start_t0;
  logic [T0_W-1:0]     next_t0;
  logic [T0_W-1:0]     issue_lead;
  logic [CYCLE_W-1:0]  now_q;
  logic                first_q;
  logic [T0_W-1:0]     last_t0_q;
  logic [PERIOD_W-1:0] cal_period_q;
  logic                end_issued_q;
  logic                cal_last_q;
  logic [SEQ_W-1:0]    seq_q;
  logic [DRAIN_W-1:0]  drain_age_q;

  assign running     = (state == ST_RUNNING);
  assign calibrating = (state == ST_CALIBRATING);
  assign run_issue   = issue.valid && !issue.cal;
  assign cal_issue   = issue.valid && issue.cal;
  assign issue_t0    = {issue.t0_cycle, issue.t0_frac};
  assign issue_lead  = issue_t0 - {now, FRAC_W'(0)};

  // First vector at s + LEAD, every further one a period after the last
  assign start_t0 = {now_q + CYCLE_W'(LEAD), FRAC_W'(0)};
  assign next_t0  = last_t0_q + T0_W'(calibrating ? cal_period_q : period_rd_data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q           <= '0;
      first_q         <= 1'b0;
      last_t0_q       <= '0;
      period_rd_set_q <= '0;
      cal_period_q    <= '0;
      end_issued_q    <= 1'b0;
      cal_last_q      <= 1'b0;
      seq_q           <= '0;
      drain_age_q     <= '0;
    end else begin
      now_q   <= now;

      // Start cycle s is the last ARMED or CAL_ARMED cycle
      if (((state == ST_ARMED) || (state == ST_CAL_ARMED)) && !issue.valid) begin
        first_q      <= 1'b1;
        end_issued_q <= 1'b0;
        cal_last_q   <= 1'b0;
        cal_period_q <= PERIOD_W'(cal_cfg_i.period) << FRAC_W;
      end else if (issue.valid) begin
        first_q         <= 1'b0;
        last_t0_q       <= issue_t0;
        period_rd_set_q <= issue.set;
        end_issued_q    <= end_issued_q || (run_issue && issue.last);
        cal_last_q      <= cal_last_q || (cal_issue && issue.last);
      end

      // Vector numbers count from the arm
      if (state == ST_IDLE) begin
        seq_q <= '0;
      end else if (issue.valid) begin
        seq_q <= seq_q + 1'b1;
      end

      // Cycles since the abort cycle
      if (abort) begin
        drain_age_q <= DRAIN_W'(1);
      end else if ((drain_age_q != '0) && (drain_age_q <= DRAIN_W'(RETURN_LAT))) begin
        drain_age_q <= drain_age_q + 1'b1;
      end else begin
        drain_age_q <= '0;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The register file accepts one command at a time, each only in its own
  // states, table writes only in IDLE and calibration periods in range. Error
  // reports of this unit come back as fatal in the next cycle.
  logic env_cmd;
  logic env_table;
  logic env_fatal;

  assign env_cmd   = ($countones(cmd_i) <= 1)
                     && (!(cmd_i.arm || cmd_i.cal_arm) || (state == ST_IDLE))
                     && (!cmd_i.start || (state == ST_ARMED) || (state == ST_CAL_ARMED))
                     && (cal_cfg_i.period >= CAL_PERIOD_W'(CAL_PERIOD_MIN));
  assign env_table = !period_wr_i.valid
                     || ((state == ST_IDLE) && (period_wr_i.value >= PERIOD_MIN));
  assign env_fatal = fatal_i || !(underrun_err.valid || abort_err.valid);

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
    assume (env_cmd);
    assume (env_table);
    assume (env_fatal);
  end
`else
  `TMU_ASSERT(a_env_cmd, env_cmd, clk_i, rst_ni)
  `TMU_ASSERT(a_env_table, env_table, clk_i, rst_ni)
  `TMU_ASSERT(a_env_fatal, env_fatal, clk_i, rst_ni)
`endif

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================
  // These tie the next-vector time, the FIFO and the run flags to the
  // reference so that the properties become inductive. Each is an invariant
  // of the design.
  localparam int unsigned FIFO_PTR_W  = $clog2(FIFO_DEPTH);
  localparam int unsigned CODES_W     = TG_PINS * PIN_CODE_W;

  localparam logic [NEXT_W-1:0] NEXT_LEAD = NEXT_W'(LEAD) << FRAC_W;

  tg_issue_t           held;
  logic                active;
  logic [T0_W-1:0]     held_t0;
  logic [PERIOD_W-1:0] held_period;
  logic [T0_W-1:0]     expected_next;
  logic [T0_W-1:0]     loop_next;
  logic [FIFO_DEPTH-1:0] slot_period;
  logic                lemma_seq;
  logic                lemma_held;
  logic                lemma_loop;
  logic                lemma_first;
  logic                lemma_flags;
  logic                lemma_drain;
  logic                lemma_fifo;

  // The issue register before the abort mask
  assign held        = u_period.issue_q;
  assign active      = running || calibrating;
  assign held_t0     = {held.t0_cycle, held.t0_frac};
  assign held_period = held.cal ? (PERIOD_W'(u_period.cal_period_q) << FRAC_W)
                                : u_period.period_q[held.set];

  // Start time of the next vector as the loop holds it
  assign loop_next     = {now, FRAC_W'(0)} + T0_W'(u_period.next_q);
  assign expected_next = held.valid ? held_t0 + T0_W'(held_period) : next_t0;

  for (genvar slot = 0; slot < FIFO_DEPTH; slot++) begin : g_slot
    logic [FIFO_PTR_W-1:0] offset;
    logic [SET_W-1:0]      set;
    logic [PERIOD_W-1:0]   period_less_one;

    assign offset          = FIFO_PTR_W'(slot) - u_period.u_fifo.rd_ptr_q;
    assign period_less_one = u_period.u_fifo.mem_q[slot][PERIOD_W-1:0];
    assign set             = u_period.u_fifo.mem_q[slot][PERIOD_W+CODES_W+:SET_W];

    assign slot_period[slot] = ((FIFO_LEVEL_W)'(offset) >= u_period.u_fifo.level_q)
                               || (period_less_one == u_period.period_q[set] - PERIOD_MIN);
  end

  // Every period of the table is at least T
  logic [TG_SETS-1:0] table_floor;

  for (genvar set = 0; set < TG_SETS; set++) begin : g_table
    assign table_floor[set] = (u_period.period_q[set] >= PERIOD_MIN);
  end

  assign lemma_seq   = (state == ST_IDLE) || (drain_age_q != '0)
                       || ((u_period.seq_q == seq_q + SEQ_W'(held.valid))
                       && (!held.valid || (held.seq == seq_q)) && (now == now_q + 1'b1));
  assign lemma_held  = !held.valid || (state == ST_DRAINING)
                       || (running && !held.cal) || (calibrating && held.cal);
  assign lemma_loop  = !active || u_period.stall_q || u_period.end_issued_q
                       || u_period.cal_last_issued_q || (first_q && !held.valid)
                       || ((loop_next == expected_next)
                       && (u_period.next_q[NEXT_W-1:FRAC_W] >= (NEXT_W - FRAC_W)'(LEAD)));
  assign lemma_first = !first_q || (((state != ST_ARMED) && (state != ST_CAL_ARMED))
                       || ((u_period.next_q == NEXT_LEAD) && !held.valid))
                       && (!active || u_period.stall_q || (drain_age_q != '0)
                       || (held.valid && (held_t0 == start_t0)));
  assign lemma_flags = !active
                       || ((!u_period.stall_q || running) && (!u_period.end_issued_q || running)
                       && (!u_period.cal_last_issued_q || calibrating)
                       && (!calibrating || ((cal_period_q == (PERIOD_W'(u_period.cal_period_q) << FRAC_W))
                       && (u_period.cal_period_q >= CAL_PERIOD_W'(CAL_PERIOD_MIN))))
                       && (u_period.end_issued_q == (end_issued_q
                       || (held.valid && !held.cal && held.last)))
                       && (u_period.cal_last_issued_q == (cal_last_q
                       || (held.valid && held.cal && held.last))));
  assign lemma_drain = (state != ST_DRAINING)
                       || (u_period.drain_q == DRAIN_W'(RETURN_LAT) - drain_age_q);
  assign lemma_fifo  = (&table_floor) && (u_period.u_fifo.wr_ptr_q
                       == u_period.u_fifo.rd_ptr_q + FIFO_PTR_W'(u_period.u_fifo.level_q))
                       && (u_period.u_fifo.level_q <= FIFO_LEVEL_W'(FIFO_DEPTH))
                       && (((state != ST_ARMED) && !running) || (&slot_period))
                       && ((state == ST_ARMED) || running
                       || ((u_period.u_fifo.level_q == '0) && !u_period.stage_valid_q));

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic issue_source;
  logic issue_time;
  logic issue_window;
  logic issue_after_end;
  logic issue_trig_run;
  logic run_end_idle;
  logic drain_exact;

  // One source per cycle, and none in the abort cycle
  assign issue_source = !issue.valid || (!abort && ((running && !issue.cal)
                        || (calibrating && issue.cal)));

  // Exact start time, and i + LEAD - 1 <= t0 < i + LEAD
  assign issue_time   = !issue.valid || (issue_t0 == (first_q ? start_t0 : next_t0));
  assign issue_window = !issue.valid || ((issue_lead >= (T0_W'(LEAD - 1) << FRAC_W))
                        && (issue_lead < (T0_W'(LEAD) << FRAC_W)));

  // Nothing after the END vector or the last calibration vector
  assign issue_after_end = !(run_issue && end_issued_q) && !(cal_issue && cal_last_q);

  // A trigger only on an issued run vector, and no run end before the
  // pins and the trigger output are idle
  assign issue_trig_run = !issue_trig || (issue.valid && !issue.cal);
  assign run_end_idle   = !run_done || (pins_idle_i && trig_idle_i);

  // DRAINING for exactly RETURN_LAT cycles after the abort cycle
  assign drain_exact = ((state == ST_DRAINING) == ((drain_age_q != '0)
                       && (drain_age_q <= DRAIN_W'(RETURN_LAT))))
                       && ((drain_age_q != DRAIN_W'(RETURN_LAT + 1)) || (state == ST_IDLE));

`ifdef FORMAL
  a_issue_source : assert property (@(posedge clk_i) !rst_ni || issue_source);
  a_issue_time : assert property (@(posedge clk_i) !rst_ni || issue_time);
  a_issue_window : assert property (@(posedge clk_i) !rst_ni || issue_window);
  a_issue_seq : assert property (@(posedge clk_i) !rst_ni || !issue.valid || (issue.seq == seq_q));
  a_issue_after_end : assert property (@(posedge clk_i) !rst_ni || issue_after_end);
  a_issue_trig_run : assert property (@(posedge clk_i) !rst_ni || issue_trig_run);
  a_run_end_idle : assert property (@(posedge clk_i) !rst_ni || run_end_idle);
  a_drain_exact : assert property (@(posedge clk_i) !rst_ni || drain_exact);

  a_lemma_seq : assert property (@(posedge clk_i) !rst_ni || lemma_seq);
  a_lemma_held : assert property (@(posedge clk_i) !rst_ni || lemma_held);
  a_lemma_loop : assert property (@(posedge clk_i) !rst_ni || lemma_loop);
  a_lemma_first : assert property (@(posedge clk_i) !rst_ni || lemma_first);
  a_lemma_flags : assert property (@(posedge clk_i) !rst_ni || lemma_flags);
  a_lemma_drain : assert property (@(posedge clk_i) !rst_ni || lemma_drain);
  a_lemma_fifo : assert property (@(posedge clk_i) !rst_ni || lemma_fifo);

  c_run_issues : cover property (@(posedge clk_i)
    rst_ni && run_issue && !first_q && (seq_q == SEQ_W'(3)));
  c_cal_issues : cover property (@(posedge clk_i)
    rst_ni && cal_issue && !first_q);
  c_drain_end : cover property (@(posedge clk_i)
    rst_ni && (drain_age_q == DRAIN_W'(RETURN_LAT + 1)));
`else
  `TMU_ASSERT(a_issue_source, issue.valid |-> !abort && ((running && !issue.cal)
              || (calibrating && issue.cal)), clk_i, rst_ni)
  `TMU_ASSERT(a_issue_time, issue.valid |-> issue_t0 == (first_q ? start_t0 : next_t0),
              clk_i, rst_ni)
  `TMU_ASSERT(a_issue_window, issue.valid |-> issue_lead >= (T0_W'(LEAD - 1) << FRAC_W)
              && issue_lead < (T0_W'(LEAD) << FRAC_W), clk_i, rst_ni)
  `TMU_ASSERT(a_issue_seq, issue.valid |-> issue.seq == seq_q, clk_i, rst_ni)
  `TMU_ASSERT(a_issue_after_end, end_issued_q |-> !run_issue, clk_i, rst_ni)
  `TMU_ASSERT(a_issue_after_cal_end, cal_last_q |-> !cal_issue, clk_i, rst_ni)
  `TMU_ASSERT(a_issue_trig_run, issue_trig |-> issue.valid && !issue.cal, clk_i, rst_ni)
  `TMU_ASSERT(a_run_end_idle, run_done |-> pins_idle_i && trig_idle_i, clk_i, rst_ni)
  `TMU_ASSERT(a_drain_start, abort |=> state == ST_DRAINING, clk_i, rst_ni)
  `TMU_ASSERT(a_drain_end, abort |-> ##(RETURN_LAT + 1) state == ST_IDLE, clk_i, rst_ni)
  `TMU_ASSERT(a_drain_exact, drain_exact, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_seq, lemma_seq, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_held, lemma_held, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_loop, lemma_loop, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_first, lemma_first, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_flags, lemma_flags, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_drain, lemma_drain, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_fifo, lemma_fifo, clk_i, rst_ni)
`endif

endmodule
