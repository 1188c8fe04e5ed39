// ============================================================================
// tmu_fifo.sv : synchronous flop FIFO with valid/ready ports
// ============================================================================

`include "tmu_assert.svh"

module tmu_fifo #(
  parameter  int unsigned WIDTH   = 8,
  parameter  int unsigned DEPTH   = 4,
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               flush_i,
  input  logic               in_valid_i,
  input  logic [  WIDTH-1:0] in_data_i,
  output logic               in_ready_o,
  output logic               out_valid_o,
  output logic [  WIDTH-1:0] out_data_o,
  input  logic               out_ready_i,
  output logic [LEVEL_W-1:0] level_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [  WIDTH-1:0] mem_q    [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [LEVEL_W-1:0] level_q;
  logic               push;
  logic               pop;

  assign in_ready_o  = (level_q != LEVEL_W'(DEPTH));
  assign out_valid_o = (level_q != '0);
  assign out_data_o  = mem_q[rd_ptr_q];
  assign level_o     = level_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // Pointers and level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      level_q <= level_q + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // Storage, data only
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  `TMU_ASSERT(a_level_range, level_q <= LEVEL_W'(DEPTH), clk_i, rst_ni)
  `TMU_ASSERT(a_out_hold, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable
                          (out_data_o), clk_i, rst_ni)

endmodule
