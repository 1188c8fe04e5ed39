// ============================================================================
// tmu_job_queue.sv : eight-deep job descriptor queue
// ============================================================================

`include "tmu_assert.svh"

module tmu_job_queue
  import tmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Push from the register file
  input  logic                         push_valid_i,
  input  tmu_job_t                     push_job_i,
  output logic                         full_o,
  output logic     [QUEUE_LEVEL_W-1:0] level_o,

  // Head to the sequencer
  output logic     head_valid_o,
  output tmu_job_t head_job_o,
  input  logic     pop_i,
  input  logic     flush_i
);

  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);

  tmu_job_t                     entry_q  [QUEUE_DEPTH];
  logic     [        PTR_W-1:0] wr_ptr_q;
  logic     [        PTR_W-1:0] rd_ptr_q;
  logic     [QUEUE_LEVEL_W-1:0] level_q;

  assign full_o       = (level_q == QUEUE_LEVEL_W'(QUEUE_DEPTH));
  assign level_o      = level_q;
  assign head_valid_o = (level_q != '0);
  assign head_job_o   = entry_q[rd_ptr_q];

  // Pointers and level. A flush discards the entries queued before it, and a
  // push in the same cycle is kept as the only entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      if (push_valid_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (flush_i) begin
        rd_ptr_q <= wr_ptr_q;
        level_q  <= QUEUE_LEVEL_W'(push_valid_i);
      end else begin
        if (pop_i) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
        level_q <= level_q + QUEUE_LEVEL_W'(push_valid_i) - QUEUE_LEVEL_W'(pop_i);
      end
    end
  end

  // Storage, data only
  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      entry_q[wr_ptr_q] <= push_job_i;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT_INIT(a_depth_pow2, QUEUE_DEPTH == (1 << PTR_W))
  `TMU_ASSERT_INIT(a_level_width, QUEUE_DEPTH < (1 << QUEUE_LEVEL_W))

  `TMU_ASSERT(a_no_overflow, push_valid_i && !flush_i |-> !full_o, clk_i, rst_ni)
  `TMU_ASSERT(a_no_underflow, pop_i |-> head_valid_o, clk_i, rst_ni)
  `TMU_ASSERT(a_level_range, level_q <= QUEUE_LEVEL_W'(QUEUE_DEPTH), clk_i, rst_ni)
  `TMU_ASSERT(a_level_pointers, PTR_W'(wr_ptr_q - rd_ptr_q) == PTR_W'(level_q), clk_i, rst_ni)
  `TMU_ASSERT(a_head_kept, head_valid_o && !pop_i && !flush_i |=> head_valid_o, clk_i, rst_ni)
  `TMU_ASSERT(a_head_stable, head_valid_o && !pop_i && !flush_i |=> $stable(head_job_o), clk_i,
              rst_ni)

  `TMU_COVER(c_full, full_o, clk_i, rst_ni)
  `TMU_COVER(c_push_and_pop, push_valid_i && pop_i, clk_i, rst_ni)
  `TMU_COVER(c_flush_and_push, flush_i && push_valid_i && head_valid_o, clk_i, rst_ni)

  `TMU_COVER(c_flush_queued, flush_i && head_valid_o, clk_i, rst_ni)

endmodule
