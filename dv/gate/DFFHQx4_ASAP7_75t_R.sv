// ============================================================================
// DFFHQx4_ASAP7_75t_R.sv : two-state flop model for Verilator runs
// ============================================================================

module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) begin
    Q <= D;
  end

endmodule
