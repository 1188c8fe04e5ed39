// ============================================================================
// DFFASRHQNx1_ASAP7_75t_R.sv : two-state set-reset flop model for Verilator
// ============================================================================

module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);

  // SETN wins over RESETN, as in the cell's own table. A rise of SETN while
  // RESETN is still low is not modelled. Synthesis ties SETN high.
  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

endmodule
