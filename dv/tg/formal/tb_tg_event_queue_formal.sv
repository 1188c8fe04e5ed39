// ============================================================================
// tb_tg_event_queue_formal.sv : random run of the event queue proof harness
// ============================================================================

`timescale 1ns / 1ps

module tb_tg_event_queue_formal;
  import tmu_tg_pkg::*;

  localparam int unsigned CYCLES = 1_000_000;

  logic                clk;
  logic                rst_n;
  logic                flush;
  logic [CYCLE_W-1:0]  now;
  logic                offer_valid;
  logic [CYCLE_W-1:0]  offer_cycle;
  logic [CODE_W-1:0]   offer_code;
  logic [ACTION_W-1:0] offer_action;
  logic                watch;

  tmu_tg_event_queue_formal u_harness (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .flush_i        (flush),
    .now_i          (now),
    .offer_valid_i  (offer_valid),
    .offer_cycle_i  (offer_cycle),
    .offer_code_i   (offer_code),
    .offer_action_i (offer_action),
    .watch_i        (watch)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Most offers follow the last one by 0 to 2 cycles, so the queue fills and
  // now and then sees two events in one cycle. A few lie in the past or far
  // ahead, across the signed limit of the compare.
  function automatic logic [CYCLE_W-1:0] draw_cycle(logic [CYCLE_W-1:0] base,
                                                    logic [CYCLE_W-1:0] now_cycle);
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 10) begin
      return base;
    end else if (pick < 85) begin
      return base + CYCLE_W'($urandom_range(2, 1));
    end else if (pick < 93) begin
      return now_cycle + CYCLE_W'($urandom_range(6, 1));
    end else if (pick < 98) begin
      return now_cycle - CYCLE_W'($urandom_range(3));
    end else begin
      return now_cycle + CYCLE_W'((1 << (CYCLE_W - 1)) - 2 + $urandom_range(3));
    end
  endfunction

  logic [CYCLE_W-1:0] last_offer;
  int unsigned        seed;
  int unsigned        watched;
  int unsigned        flushed;
  int unsigned        errors_seen [4];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    watched     = 0;
    flushed     = 0;
    errors_seen = '{default: 0};

    rst_n        = 1'b0;
    flush        = 1'b0;
    now          = CYCLE_W'($urandom);
    last_offer   = now;
    offer_valid  = 1'b0;
    offer_cycle  = '0;
    offer_code   = '0;
    offer_action = '0;
    watch        = 1'b0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      now = now + 1'b1;

      // Resets are rare, flushes more common
      rst_n = (cycle >= 3) && ($urandom_range(9999) != 0);
      flush = ($urandom_range(63) == 0);

      // Offer
      if ((last_offer - now) > CYCLE_W'(8)) begin
        last_offer = now;
      end
      offer_valid  = ($urandom_range(2) != 0);
      offer_cycle  = draw_cycle(last_offer, now);
      offer_code   = CODE_W'($urandom);
      offer_action = ACTION_W'($urandom);
      watch        = offer_valid && !u_harness.watch_live_q && ($urandom_range(3) == 0);
      if (offer_valid) begin
        last_offer = offer_cycle;
      end

      // Counts, half a cycle later with every input settled
      #0.5;
      if (rst_n) begin
        if (u_harness.watch_leaves) begin
          watched++;
        end
        if (flush && (u_harness.pending_q != '0)) begin
          flushed++;
        end
        if (offer_valid && u_harness.offer_error) begin
          errors_seen[u_harness.offer_cause]++;
        end
      end
    end

    // Every kind of event must have been seen, or the run shows nothing
    $display("event queue: %0d watched events left, %0d flushes with events, errors %0d %0d %0d",
             watched, flushed, errors_seen[0], errors_seen[1], errors_seen[2]);
    if ((watched == 0) || (flushed == 0) || (errors_seen[0] == 0) || (errors_seen[1] == 0)
        || (errors_seen[2] == 0)) begin
      $display("FAIL tg-event-queue-formal: a case was not reached");
      $fatal(1);
    end
    $display("PASS tg-event-queue-formal");
    $finish;
  end

endmodule
