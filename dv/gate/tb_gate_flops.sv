// ============================================================================
// tb_gate_flops.sv : two-state flop models against the platform cells
// ============================================================================

`timescale 1ps / 1ps

module tb_gate_flops;

  localparam int unsigned STEPS = 20000;
  localparam int unsigned SETTLE_STEPS = 4;

  logic clk;
  logic d;
  logic reset_n;
  logic set_n;
  wire  q_cell;
  wire  q_model;
  wire  qn_cell;
  wire  qn_model;

  // The models are renamed to *_model by gate.mk so that both can be loaded
  DFFHQx4_ASAP7_75t_R u_dff_cell (
      .Q  (q_cell),
      .D  (d),
      .CLK(clk)
  );

  DFFHQx4_model u_dff_model (
      .Q  (q_model),
      .D  (d),
      .CLK(clk)
  );

  DFFASRHQNx1_ASAP7_75t_R u_dffsr_cell (
      .QN    (qn_cell),
      .D     (d),
      .RESETN(reset_n),
      .SETN  (set_n),
      .CLK   (clk)
  );

  DFFASRHQNx1_model u_dffsr_model (
      .QN    (qn_model),
      .D     (d),
      .RESETN(reset_n),
      .SETN  (set_n),
      .CLK   (clk)
  );

  // Random data, clock, reset and set steps. SETN rises only while RESETN is
  // high, the case the model leaves out.
  initial begin : run
    int unsigned mismatches;

    clk        = 1'b0;
    d          = 1'b0;
    reset_n    = 1'b0;
    set_n      = 1'b1;
    mismatches = 0;
    #10 reset_n = 1'b1;

    for (int step = 0; step < STEPS; step++) begin
      #7 d = $urandom;
      if ($urandom % 13 == 0) reset_n = 1'b0;
      else if ($urandom % 3 == 0) reset_n = 1'b1;
      if ($urandom % 29 == 0) set_n = 1'b0;
      else if ($urandom % 2 == 0 && reset_n) set_n = 1'b1;
      #7 clk = ~clk;
      #1;
      if (step > SETTLE_STEPS && (q_cell !== q_model || qn_cell !== qn_model)) begin
        mismatches++;
        if (mismatches <= 10) begin
          $display("gate-flops: step %0d D %b RESETN %b SETN %b, Q %b against %b, QN %b against %b",
                   step, d, reset_n, set_n, q_cell, q_model, qn_cell, qn_model);
        end
      end
    end

    if (mismatches == 0) $display("gate-flops: PASS, %0d steps", STEPS);
    else $display("gate-flops: FAIL, %0d of %0d steps differ", mismatches, STEPS);
    $finish;
  end

endmodule
