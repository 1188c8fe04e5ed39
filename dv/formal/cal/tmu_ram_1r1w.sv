// ============================================================================
// tmu_ram_1r1w.sv : proof stand-in with unconstrained read data
// ============================================================================

module tmu_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 48,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Left undriven on purpose, the proof script turns it into a free input
  logic [WIDTH-1:0] free_data;

  assign rdata_o = free_data;

endmodule
