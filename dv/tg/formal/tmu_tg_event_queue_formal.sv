// ============================================================================
// tmu_tg_event_queue_formal.sv : event queue proof harness
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_event_queue_formal
  import tmu_tg_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input logic                flush_i,
  input logic [CYCLE_W-1:0]  now_i,
  input logic                offer_valid_i,
  input logic [CYCLE_W-1:0]  offer_cycle_i,
  input logic [CODE_W-1:0]   offer_code_i,
  input logic [ACTION_W-1:0] offer_action_i,
  input logic                watch_i
);

  localparam int unsigned DEPTH   = EVQ_DEPTH;
  localparam int unsigned PEND_W  = $clog2(DEPTH + 1) + 1;

  // ==========================================================================
  // Queue under test
  // ==========================================================================
  // The tag marks the one watched event of the trace.
  logic       offer_error;
  logic [3:0] offer_cause;
  tg_event_t  event_out;
  logic       event_watched;
  logic       empty;

  tmu_tg_event_queue #(
    .DEPTH (DEPTH),
    .TAG_W (1)
  ) u_queue (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flush_i        (flush_i),
    .now_i          (now_i),
    .offer_valid_i  (offer_valid_i),
    .offer_cycle_i  (offer_cycle_i),
    .offer_code_i   (offer_code_i),
    .offer_action_i (offer_action_i),
    .offer_tag_i    (watch_i),
    .offer_error_o  (offer_error),
    .offer_cause_o  (offer_cause),
    .event_o        (event_out),
    .event_tag_o    (event_watched),
    .empty_o        (empty)
  );

  // ==========================================================================
  // Reference checks
  // ==========================================================================
  logic                last_live_q;
  logic [CYCLE_W-1:0]  last_cycle_q;
  logic [PEND_W-1:0]   pending_q;
  logic [PEND_W-1:0]   pending_after;
  logic [CYCLE_W-1:0]  lead_now;
  logic [CYCLE_W-1:0]  lead_last;
  logic                past_ref;
  logic                order_ref;
  logic                full_ref;
  logic                error_ref;
  logic [3:0]          cause_ref;
  logic                take_ref;

  // Events pending in this cycle that are still pending in the next
  assign pending_after = pending_q - PEND_W'(event_out.valid);

  assign lead_now  = offer_cycle_i - now_i;
  assign lead_last = offer_cycle_i - last_cycle_q;
  assign past_ref  = lead_now[CYCLE_W-1] || (lead_now == '0);
  assign order_ref = last_live_q && (lead_last[CYCLE_W-1] || (lead_last == '0));
  assign full_ref  = (pending_after >= PEND_W'(DEPTH));
  assign error_ref = offer_valid_i && (past_ref || order_ref || full_ref);
  assign take_ref  = offer_valid_i && !(past_ref || order_ref || full_ref) && !flush_i;

  always_comb begin
    if (past_ref) begin
      cause_ref = CAUSE_PAST;
    end else if (order_ref) begin
      cause_ref = CAUSE_ORDER;
    end else if (full_ref) begin
      cause_ref = CAUSE_FULL;
    end else begin
      cause_ref = CAUSE_FULL + 4'd1;
    end
  end

  // Last event taken in this run, pending through its fire cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_live_q  <= 1'b0;
      last_cycle_q <= '0;
    end else if (flush_i) begin
      last_live_q  <= 1'b0;
    end else if (take_ref) begin
      last_live_q  <= 1'b1;
      last_cycle_q <= offer_cycle_i;
    end else if (last_cycle_q == now_i) begin
      last_live_q  <= 1'b0;
    end
  end

  // Taken and not yet left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (flush_i) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_after + PEND_W'(take_ref);
    end
  end

  // ==========================================================================
  // Watched event
  // ==========================================================================
  logic                watch_live_q;
  logic [CYCLE_W-1:0]  watch_cycle_q;
  logic [CODE_W-1:0]   watch_code_q;
  logic [ACTION_W-1:0] watch_action_q;
  logic                watch_leaves;
  logic [CYCLE_W-1:0]  watch_lead;

  assign watch_leaves = event_out.valid && event_watched;
  assign watch_lead   = offer_cycle_i - watch_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_live_q   <= 1'b0;
      watch_cycle_q  <= '0;
      watch_code_q   <= '0;
      watch_action_q <= '0;
    end else if (flush_i || watch_leaves) begin
      watch_live_q   <= 1'b0;
    end else if (take_ref && watch_i) begin
      watch_live_q   <= 1'b1;
      watch_cycle_q  <= offer_cycle_i;
      watch_code_q   <= offer_code_i;
      watch_action_q <= offer_action_i;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic               flush_q;
  logic [CYCLE_W-1:0] now_q;
  logic               now_known_q;
  logic               env_now;
  logic               env_watch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q     <= 1'b0;
      now_q       <= '0;
      now_known_q <= 1'b0;
    end else begin
      flush_q     <= flush_i;
      now_q       <= now_i;
      now_known_q <= 1'b1;
    end
  end

  // The cycle counter advances by one, and one event at a time is watched
  assign env_now   = !now_known_q || (now_i == now_q + 1'b1);
  assign env_watch = !watch_i || (offer_valid_i && !watch_live_q);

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
    assume (env_now);
    assume (env_watch);
  end
`else
  `TMU_ASSERT(a_env_now, env_now, clk_i, rst_ni)
  `TMU_ASSERT(a_env_watch, env_watch, clk_i, rst_ni)
`endif

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================
  // These tie the queue's store to the reference counts so that the
  // properties become inductive. Each is an invariant of the design.
  localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [PTR_W-1:0]   store_head;
  logic [PTR_W-1:0]   store_tail;
  logic [PTR_W-1:0]   store_newest;
  logic [COUNT_W-1:0] store_count;
  logic [CYCLE_W-1:0] last_lead;
  logic [CYCLE_W-1:0] watch_ahead;
  logic [DEPTH-1:0]   slot_valid;
  logic [DEPTH-1:0]   slot_ahead;
  logic [DEPTH-1:0]   slot_order;
  logic [DEPTH-1:0]   slot_watch;
  logic [DEPTH-1:0]   slot_watch_match;
  logic               lemma_count;
  logic               lemma_tail;
  logic               lemma_newest;
  logic               lemma_last;
  logic               lemma_slots;
  logic               lemma_tag_idle;
  logic               lemma_watch_found;
  logic               lemma_watch_unique;
  logic               lemma_watch_lead;

  assign store_head   = u_queue.head_q;
  assign store_tail   = u_queue.tail_q;
  assign store_count  = u_queue.count_q;
  assign store_newest = store_tail - 1'b1;
  assign last_lead    = last_cycle_q - now_i;
  assign watch_ahead  = watch_cycle_q - now_i;

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    localparam int unsigned NEXT = (slot + 1) % DEPTH;

    logic [PTR_W-1:0]   offset;
    logic [CYCLE_W-1:0] lead;
    logic [CYCLE_W-1:0] next_lead;

    assign offset    = PTR_W'(slot) - store_head;
    assign lead      = u_queue.entry_q[slot].cycle - now_i;
    assign next_lead = u_queue.entry_q[NEXT].cycle - now_i;

    assign slot_valid[slot] = (COUNT_W'(offset) < store_count);
    assign slot_ahead[slot] = !slot_valid[slot] || (!lead[CYCLE_W-1] && (lead != '0));
    assign slot_order[slot] = !slot_valid[slot] || !slot_valid[NEXT]
                              || (offset == PTR_W'(DEPTH - 1)) || (lead < next_lead);
    assign slot_watch[slot] = slot_valid[slot] && u_queue.entry_q[slot].tag;
    assign slot_watch_match[slot] = !slot_watch[slot] || (watch_live_q
                                    && (u_queue.entry_q[slot].cycle == watch_cycle_q)
                                    && (u_queue.entry_q[slot].code == watch_code_q)
                                    && (u_queue.entry_q[slot].action == watch_action_q));
  end

  assign lemma_count  = (PEND_W'(store_count) == pending_after);
  assign lemma_tail   = (store_tail == store_head + PTR_W'(store_count));
  assign lemma_newest = (store_count == '0)
                        || (u_queue.newest_cycle_q == u_queue.entry_q[store_newest].cycle);
  assign lemma_last   = ((store_count == '0) || (last_live_q
                        && (last_cycle_q == u_queue.newest_cycle_q)))
                        && ((store_count != '0) || !last_live_q
                        || (event_out.valid && (last_cycle_q == now_i)))
                        && (!last_live_q || !last_lead[CYCLE_W-1]);
  assign lemma_slots  = (&slot_ahead) && (&slot_order);

  assign lemma_tag_idle     = event_out.valid || !event_watched;
  assign lemma_watch_found  = (&slot_watch_match)
                              && (!watch_live_q || watch_leaves || (|slot_watch));
  assign lemma_watch_unique = ($countones({slot_watch, watch_leaves}) <= 1);
  assign lemma_watch_lead   = !watch_live_q || (last_live_q && !watch_ahead[CYCLE_W-1]
                              && (watch_ahead <= last_lead));

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  // Checks exactly as specified, so a failing offer is never taken
  a_error_exact : assert property (@(posedge clk_i)
    !rst_ni || (offer_error == error_ref));
  a_cause_exact : assert property (@(posedge clk_i)
    !rst_ni || !offer_valid_i || (offer_cause == cause_ref));

  // Occupancy
  a_pending_bound : assert property (@(posedge clk_i)
    !rst_ni || (pending_q <= PEND_W'(DEPTH)));
  a_leave_pending : assert property (@(posedge clk_i)
    !rst_ni || !event_out.valid || (pending_q != '0));

  // The watched event leaves once, in its fire cycle and unchanged
  a_watch_once : assert property (@(posedge clk_i)
    !rst_ni || !watch_leaves || (watch_live_q && (now_i == watch_cycle_q)
    && (event_out.code == watch_code_q) && (event_out.action == watch_action_q)));
  a_watch_kept : assert property (@(posedge clk_i)
    !rst_ni || !(watch_live_q && (now_i == watch_cycle_q)) || watch_leaves);

  // Events are taken in strictly increasing fire cycles
  a_fire_order : assert property (@(posedge clk_i)
    !rst_ni || !(take_ref && watch_live_q) || (!watch_lead[CYCLE_W-1] && (watch_lead != '0)));

  // Flush and empty
  a_flush_empties : assert property (@(posedge clk_i)
    !rst_ni || !flush_q || (!event_out.valid && (pending_q == '0)));
  a_empty_exact : assert property (@(posedge clk_i)
    !rst_ni || (empty == (flush_i || (!offer_valid_i && (pending_after == '0)))));

  a_lemma_store : assert property (@(posedge clk_i)
    !rst_ni || (lemma_count && lemma_tail && lemma_newest && lemma_last && lemma_slots));
  a_lemma_watch : assert property (@(posedge clk_i)
    !rst_ni || (lemma_tag_idle && lemma_watch_found && lemma_watch_unique && lemma_watch_lead));

  // Reachability
  c_watch_stored : cover property (@(posedge clk_i)
    rst_ni && watch_leaves && (pending_q == PEND_W'(DEPTH)));
  c_order_error : cover property (@(posedge clk_i)
    rst_ni && offer_valid_i && (offer_cause == CAUSE_ORDER));
  c_full_error : cover property (@(posedge clk_i)
    rst_ni && offer_valid_i && (offer_cause == CAUSE_FULL));
  c_flush_full : cover property (@(posedge clk_i)
    rst_ni && flush_i && (pending_after == PEND_W'(DEPTH)));
`else
  `TMU_ASSERT(a_error_exact, offer_error == error_ref, clk_i, rst_ni)
  `TMU_ASSERT(a_cause_exact, offer_valid_i |-> offer_cause == cause_ref, clk_i, rst_ni)
  `TMU_ASSERT(a_pending_bound, pending_q <= PEND_W'(DEPTH), clk_i, rst_ni)
  `TMU_ASSERT(a_leave_pending, event_out.valid |-> pending_q != '0, clk_i, rst_ni)
  `TMU_ASSERT(a_watch_once, watch_leaves |-> watch_live_q && now_i == watch_cycle_q
              && event_out.code == watch_code_q && event_out.action == watch_action_q,
              clk_i, rst_ni)
  `TMU_ASSERT(a_watch_kept, watch_live_q && now_i == watch_cycle_q |-> watch_leaves,
              clk_i, rst_ni)
  `TMU_ASSERT(a_fire_order, take_ref && watch_live_q
              |-> !watch_lead[CYCLE_W-1] && watch_lead != '0, clk_i, rst_ni)
  `TMU_ASSERT(a_flush_empties, flush_i |=> !event_out.valid && pending_q == '0,
              clk_i, rst_ni)
  `TMU_ASSERT(a_empty_exact, empty == (flush_i || (!offer_valid_i && pending_after == '0)),
              clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_store, lemma_count && lemma_tail && lemma_newest && lemma_last
              && lemma_slots, clk_i, rst_ni)
  `TMU_ASSERT(a_lemma_watch, lemma_tag_idle && lemma_watch_found && lemma_watch_unique
              && lemma_watch_lead, clk_i, rst_ni)
`endif

endmodule
