// ============================================================================
// tb_ps_monitor.sv : port log of one sequencer and its TG model
// ============================================================================

`timescale 1fs / 1fs

module tb_ps_monitor
  import tb_ps_pkg::*;
#(
  parameter int unsigned INSTANCE = 0
) (
  input logic              vec_valid_i,
  input logic              vec_ready_i,
  input logic [WORD_W-1:0] vec_data_i,
  input logic              res_valid_i,
  input logic [WORD_W-1:0] res_data_i,
  input logic              res_last_i,
  input logic              trig_i,
  input logic              verdict_ready_i,
  input logic              verdict_pass_i,
  input logic              decision_valid_i,
  input logic              decision_pass_i,
  input logic              stop_request_i,
  input logic              stop_i,
  input logic              irq_i
);

  typedef struct packed {
    logic vec_valid;
    logic vec_ready;
    logic verdict_ready;
    logic verdict_pass;
    logic decision_valid;
    logic decision_pass;
    logic stop_request;
    logic stop;
    logic irq;
  } levels_t;

  levels_t last;

  // Late in each cycle: transfers, then the levels that changed
  function automatic void sample (longint cycle);
    levels_t now;
    bit      first;

    first = cycle == 0;
    now = '{
        vec_valid: vec_valid_i,
        vec_ready: vec_ready_i,
        verdict_ready: verdict_ready_i,
        verdict_pass: verdict_pass_i,
        decision_valid: decision_valid_i,
        decision_pass: decision_pass_i,
        stop_request: stop_request_i,
        stop: stop_i,
        irq: irq_i
    };

    if (vec_valid_i && vec_ready_i) begin
      log_line($sformatf("vec %0d %0d 0x%08x", INSTANCE, cycle, vec_data_i));
    end
    if (res_valid_i) begin
      log_line($sformatf("res %0d %0d 0x%08x %0d", INSTANCE, cycle, res_data_i, res_last_i));
    end
    if (trig_i) log_line($sformatf("trig %0d %0d", INSTANCE, cycle));

    if (first || now.vec_valid != last.vec_valid || now.vec_ready != last.vec_ready) begin
      log_line($sformatf("port %0d %0d %0d %0d", INSTANCE, cycle, now.vec_valid, now.vec_ready));
    end
    if (first || now.verdict_ready != last.verdict_ready ||
        now.verdict_pass != last.verdict_pass) begin
      log_line($sformatf(
               "verdict %0d %0d %0d %0d", INSTANCE, cycle, now.verdict_ready, now.verdict_pass));
    end
    if (first || now.decision_valid != last.decision_valid ||
        now.decision_pass != last.decision_pass) begin
      log_line($sformatf(
               "decision %0d %0d %0d %0d", INSTANCE, cycle, now.decision_valid, now.decision_pass));
    end
    if (first || now.stop_request != last.stop_request) begin
      log_line($sformatf("stopreq %0d %0d %0d", INSTANCE, cycle, now.stop_request));
    end
    if (first || now.stop != last.stop) begin
      log_line($sformatf("stop %0d %0d %0d", INSTANCE, cycle, now.stop));
    end
    if (first || now.irq != last.irq) begin
      log_line($sformatf("irq %0d %0d %0d", INSTANCE, cycle, now.irq));
    end
    last = now;
  endfunction

endmodule
