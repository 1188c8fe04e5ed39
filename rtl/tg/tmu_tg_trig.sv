// ============================================================================
// tmu_tg_trig.sv : trigger pulse in a vector's start cycle
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_trig
  import tmu_tg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Issued vector
  input logic      [CYCLE_W-1:0] now_i,
  input tg_issue_t               issue_i,
  input logic                    issue_trig_i,
  input logic                    abort_i,

  // Trigger and run end
  output logic trig_o,
  output logic idle_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // A start cycle lies at most LEAD cycles after the issue cycle
  localparam int unsigned WindowW = LEAD;
  localparam int unsigned SlotW = $clog2(WindowW);

  // ==========================================================================
  // Pulse placement
  // ==========================================================================
  // Bit k of the pending mask is a pulse in cycle now + 1 + k.
  logic [CYCLE_W-1:0] distance;
  logic [  SlotW-1:0] slot;
  logic               in_window;
  logic [WindowW-1:0] placed;
  logic [WindowW-1:0] merged;
  logic [WindowW-1:0] pending_q;
  logic [WindowW-1:0] pending_d;
  logic               trig_q;
  logic               trig_d;

  // Start cycle of the issued vector, relative to this cycle
  assign distance  = issue_i.t0_cycle - now_i;
  assign in_window = (distance != '0) && (distance <= CYCLE_W'(WindowW));
  assign slot      = SlotW'(distance - 1'b1);

  always_comb begin
    placed = '0;
    if (issue_trig_i && in_window) begin
      placed[slot] = 1'b1;
    end
  end

  assign merged = pending_q | placed;

  // The pulse of the abort cycle is already in the output flop, so an abort
  // drops only the later ones.
  always_comb begin
    if (abort_i) begin
      pending_d = '0;
      trig_d    = 1'b0;
    end else begin
      pending_d = merged >> 1;
      trig_d    = merged[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      trig_q    <= 1'b0;
    end else begin
      pending_q <= pending_d;
      trig_q    <= trig_d;
    end
  end

  assign trig_o = trig_q;
  assign idle_o = (merged == '0);

  // Fields read by other units only
  logic unused_issue;
  assign unused_issue = ^{issue_i.sample, issue_i.last, issue_i.seq, issue_i.t0_frac, issue_i.set,
                          issue_i.codes};

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT(a_trig_run_vector, issue_trig_i |-> issue_i.valid && !issue_i.cal, clk_i, rst_ni)
  `TMU_ASSERT(a_trig_window, issue_trig_i |-> in_window, clk_i, rst_ni)
  `TMU_ASSERT(a_trig_lead, issue_trig_i |-> distance == CYCLE_W'(LEAD - 1), clk_i, rst_ni)
  `TMU_ASSERT(a_trig_own_cycle, (pending_q & placed) == '0, clk_i, rst_ni)
  `TMU_ASSERT(a_trig_abort, abort_i |=> !trig_o && (pending_q == '0), clk_i, rst_ni)
  `TMU_ASSERT(a_trig_idle, idle_o |=> !trig_o, clk_i, rst_ni)

  `TMU_COVER(c_trig_back_to_back, trig_o ##1 trig_o, clk_i, rst_ni)
  `TMU_COVER(c_trig_abort_cycle, trig_o && abort_i, clk_i, rst_ni)
  `TMU_COVER(c_trig_dropped, abort_i && (merged != '0), clk_i, rst_ni)

endmodule
