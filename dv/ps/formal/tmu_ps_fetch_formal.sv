// ============================================================================
// tmu_ps_fetch_formal.sv : fetch unit delivery proof harness
// ============================================================================

`include "tmu_assert.svh"

module tmu_ps_fetch_formal
  import tmu_ps_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   start_cmd_i,
  input logic                   flush_i,
  input logic                   end_i,
  input logic [LINE_ADDR_W-1:0] start_addr_i,
  input logic                   decision_valid_i,
  input logic                   decision_pass_i,
  input logic                   stop_take_i,
  input logic                   pop_i
);

  localparam int unsigned LQ_PTR_W   = $clog2(LQ_DEPTH);
  localparam int unsigned ROOM_LEVEL = LQ_DEPTH - LQ_PUSH_MAX;

  // ==========================================================================
  // Unit under test
  // ==========================================================================
  ps_ctrl_t                      ctrl;
  ps_decision_t                  decision;
  logic                          stop_take;
  logic                          lq_valid;
  ps_lq_entry_t                  lq_entry;
  logic                          lq_pop;
  ps_pm_req_t                    pm_req;
  logic                          pm_ready;
  logic         [APB_DATA_W-1:0] pm_rdata;

  // Memory access is left out. The stand-in RAM returns a free word on
  // every read, so the contents need no loading.
  assign pm_req = '0;

  tmu_ps_fetch u_fetch (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ctrl_i       (ctrl),
    .start_addr_i (start_addr_i),
    .decision_i   (decision),
    .stop_take_i  (stop_take),
    .lq_valid_o   (lq_valid),
    .lq_entry_o   (lq_entry),
    .lq_pop_i     (lq_pop),
    .pm_req_i     (pm_req),
    .pm_ready_o   (pm_ready),
    .pm_rdata_o   (pm_rdata)
  );

  // ==========================================================================
  // Run control
  // ==========================================================================
  // START only while idle. A flush or a normal end can come in any running
  // cycle but that of the start pulse.
  logic running_q;
  logic start_q;
  logic start_cmd;
  logic flush;
  logic run_end;

  assign start_cmd = start_cmd_i && !running_q;
  assign flush     = flush_i && running_q && !start_q;
  assign run_end   = end_i && running_q && !start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      start_q   <= 1'b0;
    end else begin
      start_q <= start_cmd;
      if (start_cmd) begin
        running_q <= 1'b1;
      end else if (flush || run_end) begin
        running_q <= 1'b0;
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
  // Emitter and tracker side
  // ==========================================================================
  // The emitter pops only a valid head. A decision comes only for a match
  // wait whose ENDMATCH line has left the queue, once, and never with a stop.
  logic halt_head;
  logic wait_head;
  logic waiting_q;

  assign halt_head = lq_entry.error || (lq_entry.line.op == OP_END)
      || (lq_entry.line.op == OP_ENDMATCH);
  assign wait_head = !lq_entry.error && (lq_entry.line.op == OP_ENDMATCH);

  assign lq_pop         = pop_i && lq_valid;
  assign stop_take      = stop_take_i && running_q && !start_q;
  assign decision.valid = decision_valid_i && waiting_q && !stop_take;
  assign decision.pass  = decision_pass_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
    end else if (!running_q || start_q || flush || stop_take || decision.valid) begin
      waiting_q <= 1'b0;
    end else if (lq_pop && wait_head) begin
      waiting_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Delivery reference
  // ==========================================================================
  // flowing_q is set from the cycle after a line is first at the head, and
  // cleared when the line that halts the fetch (END, ENDMATCH or a pattern
  // error) leaves the head, or on a stop, flush, START or run end.
  logic cut;
  logic flowing_q;
  logic start_line_q;
  logic resume_line_q;
  logic start_due_q;
  logic resume_due_q;

  assign cut = !running_q || start_q || flush || stop_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flowing_q     <= 1'b0;
      start_line_q  <= 1'b0;
      resume_line_q <= 1'b0;
      start_due_q   <= 1'b0;
      resume_due_q  <= 1'b0;
    end else begin
      flowing_q     <= !cut && !(lq_pop && halt_head) && (flowing_q || lq_valid);
      start_line_q  <= start_q;
      resume_line_q <= decision.valid && !flush;
      start_due_q   <= start_line_q && !cut;
      resume_due_q  <= resume_line_q && !cut;
    end
  end

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================
  // Each lemma is an invariant of the design and is asserted as well.
  logic [LQ_DEPTH-1:0] slot_live;
  logic [LQ_DEPTH-1:0] slot_halt;
  logic [LQ_DEPTH-1:0] slot_ok;
  logic                halt_queued;
  logic [LQ_PTR_W-1:0] last_slot;
  ps_lq_entry_t        last_entry;
  logic                last_halts;
  logic                lemma_queue;
  logic                lemma_read;
  logic                lemma_slots;
  logic                lemma_wait;

  assign last_slot  = u_fetch.lq_wr_q - LQ_PTR_W'(1);
  assign last_entry = u_fetch.lq_q[last_slot];
  assign last_halts = last_entry.error || (last_entry.line.op == OP_END)
      || (last_entry.line.op == OP_ENDMATCH);

  for (genvar slot = 0; slot < LQ_DEPTH; slot++) begin : g_slot
    logic [LQ_PTR_W-1:0] offset;
    ps_lq_entry_t        entry;

    assign offset          = LQ_PTR_W'(slot) - u_fetch.lq_rd_q;
    assign entry           = u_fetch.lq_q[slot];
    assign slot_live[slot] = ({1'b0, offset} < u_fetch.lq_level_q);
    assign slot_halt[slot] = entry.error || (entry.line.op == OP_END)
        || (entry.line.op == OP_ENDMATCH);

    // A halting line is the last one in the queue and the fetch has stopped
    assign slot_ok[slot] = !slot_live[slot] || !slot_halt[slot]
        || ((LQ_PTR_W'(slot) == last_slot) && !u_fetch.rd_valid_q
        && (entry.error || (entry.line.op != OP_ENDMATCH) || u_fetch.wait_q));
  end

  assign halt_queued = |(slot_live & slot_halt);

  assign lemma_queue = (u_fetch.lq_level_q <= LQ_LEVEL_W'(LQ_DEPTH))
      && (u_fetch.lq_valid_q == (u_fetch.lq_level_q != '0))
      && (u_fetch.lq_room_q == (u_fetch.lq_level_q <= LQ_LEVEL_W'(ROOM_LEVEL)))
      && (u_fetch.lq_wr_q == (u_fetch.lq_rd_q + u_fetch.lq_level_q[LQ_PTR_W-1:0]));

  assign lemma_read = !u_fetch.rd_valid_q
      || (u_fetch.pos_q == (LINES_PER_WORD'(1) << u_fetch.rd_addr_q[POS_W-1:0]));

  assign lemma_slots = (&slot_ok)
      && (!flowing_q || u_fetch.rd_valid_q || ((u_fetch.lq_level_q != '0) && last_halts));

  assign lemma_wait = (!u_fetch.wait_q || !u_fetch.rd_valid_q)
      && (!waiting_q || (u_fetch.wait_q && (u_fetch.lq_level_q == '0)));

  // ==========================================================================
  // Properties
  // ==========================================================================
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
  end

  // No bubble at the head from the first line to the line that halts
  a_flow : assert property (@(posedge clk_i)
    !rst_ni || !flowing_q || lq_valid);

  // The first line is at the head two cycles after a start or decision pulse
  a_line_due : assert property (@(posedge clk_i)
    !rst_ni || !(start_due_q || resume_due_q) || lq_valid);

  // With four free places and no halting line queued, at least one line
  // enters the queue in every cycle of the flow
  a_deliver : assert property (@(posedge clk_i)
    !rst_ni || !flowing_q || halt_queued || !u_fetch.lq_room_q || stop_take || flush
    || (u_fetch.push_count != '0));

  // A read in flight with four free places pushes at least one line
  a_push : assert property (@(posedge clk_i)
    !rst_ni || !u_fetch.rd_valid_q || !u_fetch.lq_room_q || stop_take || flush
    || (u_fetch.push_count != '0));

  // Never more lines than places
  a_no_overflow : assert property (@(posedge clk_i)
    !rst_ni || (u_fetch.push_count == '0) || (u_fetch.lq_level_q <= LQ_LEVEL_W'(ROOM_LEVEL)));

  // Lemmas
  a_lemma_queue : assert property (@(posedge clk_i) !rst_ni || lemma_queue);
  a_lemma_read : assert property (@(posedge clk_i) !rst_ni || lemma_read);
  a_lemma_slots : assert property (@(posedge clk_i) !rst_ni || lemma_slots);
  a_lemma_wait : assert property (@(posedge clk_i) !rst_ni || lemma_wait);

  // Reachability
  c_flow_full : cover property (@(posedge clk_i)
    rst_ni && flowing_q && (u_fetch.lq_level_q == LQ_LEVEL_W'(LQ_DEPTH)));
  c_flow_one : cover property (@(posedge clk_i)
    rst_ni && flowing_q && (u_fetch.lq_level_q == LQ_LEVEL_W'(1)) && lq_pop && !halt_head);
  c_resume : cover property (@(posedge clk_i)
    rst_ni && resume_due_q);
  c_halt_pop : cover property (@(posedge clk_i)
    rst_ni && flowing_q && lq_pop && halt_head && !wait_head);
`else
  `TMU_ASSERT(a_flow, flowing_q |-> lq_valid, clk_i, rst_ni)
  `TMU_ASSERT(a_start_line, start_q ##1 !cut |=> lq_valid, clk_i, rst_ni)
  `TMU_ASSERT(a_resume_line, decision.valid && !flush ##1 !cut |=> lq_valid, clk_i, rst_ni)
  `TMU_ASSERT(a_deliver, flowing_q && !halt_queued && u_fetch.lq_room_q && !stop_take && !flush
              |-> u_fetch.push_count != '0, clk_i, rst_ni)
  `TMU_ASSERT(a_push, u_fetch.rd_valid_q && u_fetch.lq_room_q && !stop_take && !flush
              |-> u_fetch.push_count != '0, clk_i, rst_ni)
  `TMU_ASSERT(a_no_overflow, u_fetch.push_count != '0 |-> u_fetch.lq_level_q
              <= LQ_LEVEL_W'(ROOM_LEVEL), clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_queue, lemma_queue, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_read, lemma_read, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_slots, lemma_slots, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_wait, lemma_wait, clk_i, rst_ni)
`endif

endmodule
