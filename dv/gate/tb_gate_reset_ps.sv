// ============================================================================
// tb_gate_reset_ps.sv : pattern sequencer netlist reset from unknown state
// ============================================================================

`timescale 1ps / 1fs

module tb_gate_reset_ps;

  import tmu_ps_pkg::*;

  // ==========================================================================
  // Sizes and timing
  // ==========================================================================
  localparam int unsigned VECTOR_W = $bits(ps_vector_t);
  localparam int unsigned RESULT_W = $bits(ps_result_t);

  localparam realtime PERIOD = 2777.778;  // 360 MHz
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 256;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                    clk;
  logic                    rst_n;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_ADDR_W-1:0] paddr;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [             2:0] pprot;
  wire                     pready;
  wire  [  APB_DATA_W-1:0] prdata;
  wire                     pslverr;
  wire                     vec_valid;
  logic                    vec_ready;
  wire  [    VECTOR_W-1:0] vec_data;
  logic                    res_valid;
  logic [    RESULT_W-1:0] res_data;
  logic                    res_last;
  wire                     verdict_ready;
  wire                     verdict_pass;
  logic                    decision_valid;
  logic                    decision_pass;
  wire                     stop_req;
  logic                    stop;
  wire                     irq;

  tmu_ps_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .vec_valid_o     (vec_valid),
      .vec_ready_i     (vec_ready),
      .vec_data_o      (vec_data),
      .res_valid_i     (res_valid),
      .res_data_i      (res_data),
      .res_last_i      (res_last),
      .verdict_ready_o (verdict_ready),
      .verdict_pass_o  (verdict_pass),
      .decision_valid_i(decision_valid),
      .decision_pass_i (decision_pass),
      .stop_req_o      (stop_req),
      .stop_i          (stop),
      .irq_o           (irq)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  localparam int unsigned CHECKED_BITS = 7;

  string       bit_name       [CHECKED_BITS];
  int unsigned unknown_cycles [CHECKED_BITS];
  longint      first_unknown  [CHECKED_BITS];
  int unsigned checked_cycles;

  task automatic check_bit(input string name, input logic value, input int unsigned index,
                           input longint cycle);
    bit_name[index] = name;
    if (value !== 1'b0 && value !== 1'b1) begin
      if (unknown_cycles[index] == 0) begin
        first_unknown[index] = cycle;
        $display("gate-reset-ps: cycle %0d %s is %b", cycle, name, value);
      end
      unknown_cycles[index]++;
    end
  endtask

  // The vector word is left out, as it is only defined while vec_valid_o is high
  task automatic check_outputs(input longint cycle);
    check_bit("pready_o", pready, 0, cycle);
    check_bit("pslverr_o", pslverr, 1, cycle);
    check_bit("vec_valid_o", vec_valid, 2, cycle);
    check_bit("verdict_ready_o", verdict_ready, 3, cycle);
    check_bit("verdict_pass_o", verdict_pass, 4, cycle);
    check_bit("stop_req_o", stop_req, 5, cycle);
    check_bit("irq_o", irq, 6, cycle);
    checked_cycles++;
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  task automatic wait_until(input realtime time_ps);
    if (time_ps > $realtime) #(time_ps - $realtime);
  endtask

  // The reset is low from time 0 and rises at T/3 after edge 8. Outputs are
  // sampled at 15T/16 of every cycle from the first clock edge on, so the
  // values held in reset are checked as well as those after the release.
  initial begin : run
    realtime     base;
    int unsigned failed;

    clk            = 1'b0;
    rst_n          = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;
    vec_ready      = 1'b0;
    res_valid      = 1'b0;
    res_data       = '0;
    res_last       = 1'b0;
    decision_valid = 1'b0;
    decision_pass  = 1'b0;
    stop           = 1'b0;
    checked_cycles = 0;
    for (int index = 0; index < CHECKED_BITS; index++) unknown_cycles[index] = 0;

    for (longint cycle = 0; cycle <= RESET_CYCLES + CHECK_CYCLES; cycle++) begin
      base = cycle * PERIOD;
      wait_until(base);
      if (cycle > 0) clk = 1'b1;
      wait_until(base + PERIOD / 3.0);
      if (cycle == RESET_CYCLES) rst_n = 1'b1;
      wait_until(base + PERIOD / 2.0);
      clk = 1'b0;
      wait_until(base + PERIOD * 15.0 / 16.0);
      if (cycle > 0) check_outputs(cycle);
    end

    // Summary, one line per output bit that was ever unknown
    failed = 0;
    for (int index = 0; index < CHECKED_BITS; index++) begin
      if (unknown_cycles[index] != 0) begin
        $display("gate-reset-ps: %s unknown in %0d of %0d cycles, first in cycle %0d",
                 bit_name[index], unknown_cycles[index], checked_cycles, first_unknown[index]);
        failed++;
      end
    end
    if (checked_cycles != RESET_CYCLES + CHECK_CYCLES) begin
      $display("gate-reset-ps: FAIL, %0d cycles checked instead of %0d", checked_cycles,
               RESET_CYCLES + CHECK_CYCLES);
    end else if (failed != 0) begin
      $display("gate-reset-ps: FAIL, %0d of %0d control output bits unknown", failed, CHECKED_BITS);
    end else begin
      $display(
          "gate-reset-ps: PASS, all %0d control output bits known in %0d cycles in reset and %0d from the release",
          CHECKED_BITS, RESET_CYCLES - 1, CHECK_CYCLES + 1);
    end
    $finish;
  end

endmodule
