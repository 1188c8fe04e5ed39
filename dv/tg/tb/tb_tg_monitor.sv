// ============================================================================
// tb_tg_monitor.sv : result, trigger, fixture and interrupt log of one instance
// ============================================================================

`timescale 1fs / 1fs

module tb_tg_monitor
  import tmu_tg_pkg::*;
  import tb_tg_pkg::*;
#(
    parameter int unsigned INSTANCE = 0
) (
    input logic       res_valid_i,
    input tg_result_t res_data_i,
    input logic       res_last_i,
    input logic       trig_i,
    input fixture_e   fixture_i,
    input logic       irq_i
);

  fixture_e fixture_last;
  logic     irq_last;

  function automatic void sample (longint cycle);
    if (res_valid_i) begin
      log_line($sformatf("res %0d %0d 0x%08x %0d", INSTANCE, cycle, res_data_i, res_last_i));
    end
    if (trig_i) begin
      log_line($sformatf("trig %0d %0d", INSTANCE, cycle));
    end
    if (cycle == 0 || fixture_i != fixture_last) begin
      log_line($sformatf("fix %0d %0d %0d", INSTANCE, cycle, fixture_i));
    end
    if (cycle == 0 || irq_i != irq_last) begin
      log_line($sformatf("irq %0d %0d %0d", INSTANCE, cycle, irq_i));
    end
    fixture_last = fixture_i;
    irq_last     = irq_i;
  endfunction

endmodule
