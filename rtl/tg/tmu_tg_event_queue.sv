// ============================================================================
// tmu_tg_event_queue.sv : event queue of one edge channel
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_event_queue
  import tmu_tg_pkg::*;
#(
  parameter int unsigned DEPTH = EVQ_DEPTH,
  parameter int unsigned TAG_W = 1
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     flush_i,
  input  logic      [ CYCLE_W-1:0] now_i,
  input  logic                     offer_valid_i,
  input  logic      [ CYCLE_W-1:0] offer_cycle_i,
  input  logic      [  CODE_W-1:0] offer_code_i,
  input  logic      [ACTION_W-1:0] offer_action_i,
  input  logic      [   TAG_W-1:0] offer_tag_i,
  output logic                     offer_error_o,
  output logic      [         3:0] offer_cause_o,
  output tg_event_t                event_o,
  output logic      [   TAG_W-1:0] event_tag_o,
  output logic                     empty_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // With every check passed the cause reads as the next cause number, so a
  // caller with one further check of its own keeps the checking order.
  localparam logic [3:0] CAUSE_NONE = CAUSE_FULL + 4'd1;

  typedef struct packed {
    logic [CYCLE_W-1:0]  cycle;
    logic [CODE_W-1:0]   code;
    logic [ACTION_W-1:0] action;
    logic [TAG_W-1:0]    tag;
  } entry_t;

  // ==========================================================================
  // State
  // ==========================================================================
  entry_t                  entry_q        [DEPTH];
  logic      [  PTR_W-1:0] head_q;
  logic      [  PTR_W-1:0] tail_q;
  logic      [COUNT_W-1:0] count_q;
  logic      [CYCLE_W-1:0] newest_cycle_q;
  tg_event_t               event_q;
  logic      [  TAG_W-1:0] event_tag_q;

  entry_t                  head;
  entry_t                  offer;
  logic      [CYCLE_W-1:0] next_cycle;
  logic      [CYCLE_W-1:0] lead_now;
  logic      [CYCLE_W-1:0] lead_newest;
  logic                    stored;
  logic                    past;
  logic                    order;
  logic                    full;
  logic                    take;
  logic                    head_due;
  logic                    bypass;
  logic                    push;
  logic                    pop;

  assign head = entry_q[head_q];
  assign offer = '{
          cycle: offer_cycle_i,
          code: offer_code_i,
          action: offer_action_i,
          tag: offer_tag_i
      };
  assign next_cycle = now_i + CYCLE_W'(1);
  assign stored = (count_q != '0);

  // ==========================================================================
  // Entry checks
  // ==========================================================================
  // Every stored event fires after the current cycle and the store is in fire
  // order, so the newest stored event stands for the last one taken. Once the
  // store is empty the past check covers the order check, and a long gap
  // cannot wrap the signed difference.
  assign lead_now = offer_cycle_i - now_i;
  assign lead_newest = offer_cycle_i - newest_cycle_q;

  assign past = lead_now[CYCLE_W-1] || (lead_now == '0);
  assign order = stored && (lead_newest[CYCLE_W-1] || (lead_newest == '0));
  assign full = (count_q == COUNT_W'(DEPTH));

  always_comb begin
    if (past) begin
      offer_cause_o = CAUSE_PAST;
    end else if (order) begin
      offer_cause_o = CAUSE_ORDER;
    end else if (full) begin
      offer_cause_o = CAUSE_FULL;
    end else begin
      offer_cause_o = CAUSE_NONE;
    end
  end

  assign offer_error_o = offer_valid_i && (past || order || full);

  // ==========================================================================
  // Store and release
  // ==========================================================================
  assign take          = offer_valid_i && !(past || order || full) && !flush_i;
  assign head_due      = stored && (head.cycle == next_cycle);
  assign bypass        = take && !stored && (offer_cycle_i == next_cycle);
  assign push          = take && !bypass;
  assign pop           = head_due && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      tail_q         <= '0;
      count_q        <= '0;
      newest_cycle_q <= '0;
    end else if (flush_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q         <= (tail_q == PTR_W'(DEPTH - 1)) ? '0 : tail_q + 1'b1;
        newest_cycle_q <= offer_cycle_i;
      end
      if (pop) begin
        head_q <= (head_q == PTR_W'(DEPTH - 1)) ? '0 : head_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Storage, data only
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[tail_q] <= offer;
    end
  end

  // Output in the fire cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q     <= '0;
      event_tag_q <= '0;
    end else if (flush_i) begin
      event_q     <= '0;
      event_tag_q <= '0;
    end else if (pop) begin
      event_q     <= '{valid: 1'b1, code: head.code, action: head.action};
      event_tag_q <= head.tag;
    end else if (bypass) begin
      event_q     <= '{valid: 1'b1, code: offer_code_i, action: offer_action_i};
      event_tag_q <= offer_tag_i;
    end else begin
      event_q     <= '0;
      event_tag_q <= '0;
    end
  end

  assign event_o     = event_q;
  assign event_tag_o = event_tag_q;
  assign empty_o     = flush_i || (!stored && !offer_valid_i);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [CYCLE_W-1:0] event_cycle_q;
  logic [CYCLE_W-1:0] head_lead;

  always_ff @(posedge clk_i) begin
    event_cycle_q <= pop ? head.cycle : offer_cycle_i;
  end

  assign head_lead = head.cycle - now_i;
`endif

  `TMU_ASSERT(a_count_bound, count_q <= COUNT_W'(DEPTH), clk_i, rst_ni)
  `TMU_ASSERT(a_push_room, push |-> !full, clk_i, rst_ni)
  `TMU_ASSERT(a_stored_ahead, stored |-> !head_lead[CYCLE_W-1] && head_lead != '0, clk_i, rst_ni)
  `TMU_ASSERT(a_one_source, !(pop && bypass), clk_i, rst_ni)
  `TMU_ASSERT(a_fire_cycle, event_o.valid |-> event_cycle_q == now_i, clk_i, rst_ni)
  `TMU_ASSERT(a_flush_clears, flush_i |=> !event_o.valid && count_q == '0, clk_i, rst_ni)


  `TMU_COVER(c_at_depth, full, clk_i, rst_ni)
  `TMU_COVER(c_bypass, bypass, clk_i, rst_ni)
  `TMU_COVER(c_cycle_wrap, take && (offer_cycle_i < now_i), clk_i, rst_ni)

endmodule
