// ============================================================================
// tmu_ram_1p.sv : proof stand-in with unconstrained read data
// ============================================================================

module tmu_ram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 18,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Left undriven on purpose, the proof script turns it into a free input
  logic [WIDTH-1:0] free_data;

  assign rdata_o = free_data;

endmodule
