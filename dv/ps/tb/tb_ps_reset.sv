// ============================================================================
// tb_ps_reset.sv : reset driver of one sequencer
// ============================================================================

`timescale 1fs / 1fs

module tb_ps_reset
  import tb_ps_pkg::*;
#(
  parameter int unsigned INSTANCE = 0
) (
  output logic rst_no
);

  // Power-on: high at time 0 and low from 1 fs, so the asynchronous reset
  // sees a falling edge whatever the random initial value of the net was
  function automatic void power_up();
    rst_no = 1'b1;
  endfunction

  function automatic void power_on_reset();
    rst_no = 1'b0;
  endfunction

  // Overlapping resets merge into one low interval. The sequencer stays in
  // reset while the stub drives its TG model.
  function automatic void drive(longint cycle);
    bit low;
    low = cycle < RESET_CYCLES || source_stub;
    foreach (reset_q[INSTANCE][i]) begin
      if (cycle >= reset_q[INSTANCE][i].cycle &&
          cycle < reset_q[INSTANCE][i].cycle + reset_q[INSTANCE][i].length) begin
        low = 1'b1;
      end
    end
    if (cycle == 0 || rst_no != !low) begin
      rst_no = !low;
      log_line($sformatf("rst %0d %0d %0d", INSTANCE, cycle, rst_no));
    end
  endfunction

endmodule
