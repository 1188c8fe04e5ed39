// ============================================================================
// tb_gate_reset_tg.sv : timing generator netlist reset from unknown state
// ============================================================================

`timescale 1ps / 1fs

module tb_gate_reset_tg;

  import tmu_tg_pkg::*;

  // ==========================================================================
  // Sizes and timing
  // ==========================================================================
  localparam int unsigned EVENT_W = $bits(tg_event_t);
  localparam int unsigned RETURN_W = $bits(tg_return_t);
  localparam int unsigned VECTOR_W = $bits(tg_vector_t);
  localparam int unsigned RESULT_W = $bits(tg_result_t);
  localparam int unsigned FIXTURE_W = $bits(fixture_e);
  localparam int unsigned EVENTS = TG_PINS * TG_CHANS;
  localparam int unsigned RETURNS = TG_PINS * TG_LANES;

  // The valid flag is the top bit of an event
  localparam int unsigned EVENT_VALID = EVENT_W - 1;

  localparam realtime PERIOD = 2777.778;  // 360 MHz
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 256;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                        clk;
  logic                        rst_n;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [      APB_ADDR_W-1:0] paddr;
  logic [      APB_DATA_W-1:0] pwdata;
  logic [    APB_DATA_W/8-1:0] pstrb;
  logic [                 2:0] pprot;
  wire                         pready;
  wire  [      APB_DATA_W-1:0] prdata;
  wire                         pslverr;
  logic                        vec_valid;
  wire                         vec_ready;
  logic [        VECTOR_W-1:0] vec_data;
  logic                        start;
  wire                         res_valid;
  wire  [        RESULT_W-1:0] res_data;
  wire                         res_last;
  wire  [  EVENTS*EVENT_W-1:0] events;
  wire  [         EVENT_W-1:0] ref_event;
  logic [RETURNS*RETURN_W-1:0] returns;
  wire  [       FIXTURE_W-1:0] fixture;
  wire                         trig;
  wire                         irq;

  tmu_tg_top u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .pstrb_i    (pstrb),
      .pprot_i    (pprot),
      .pready_o   (pready),
      .prdata_o   (prdata),
      .pslverr_o  (pslverr),
      .vec_valid_i(vec_valid),
      .vec_ready_o(vec_ready),
      .vec_data_i (vec_data),
      .start_i    (start),
      .res_valid_o(res_valid),
      .res_data_o (res_data),
      .res_last_o (res_last),
      .event_o    (events),
      .ref_event_o(ref_event),
      .return_i   (returns),
      .fixture_o  (fixture),
      .trig_o     (trig),
      .irq_o      (irq)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  localparam int unsigned SINGLE_BITS = 7;
  localparam int unsigned CHECKED_BITS = SINGLE_BITS + FIXTURE_W + 1 + EVENTS;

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
        $display("gate-reset-tg: cycle %0d %s is %b", cycle, name, value);
      end
      unknown_cycles[index]++;
    end
  endtask

  task automatic check_outputs(input longint cycle);
    int unsigned index;

    check_bit("pready_o", pready, 0, cycle);
    check_bit("pslverr_o", pslverr, 1, cycle);
    check_bit("vec_ready_o", vec_ready, 2, cycle);
    check_bit("res_valid_o", res_valid, 3, cycle);
    check_bit("res_last_o", res_last, 4, cycle);
    check_bit("irq_o", irq, 5, cycle);
    check_bit("trig_o", trig, 6, cycle);
    index = SINGLE_BITS;
    for (int bit_index = 0; bit_index < FIXTURE_W; bit_index++) begin
      check_bit($sformatf("fixture_o[%0d]", bit_index), fixture[bit_index], index, cycle);
      index++;
    end
    check_bit("ref_event_o.valid", ref_event[EVENT_VALID], index, cycle);
    index++;
    for (int pin = 0; pin < TG_PINS; pin++) begin
      for (int chan = 0; chan < TG_CHANS; chan++) begin
        check_bit($sformatf("event_o[%0d][%0d].valid", pin, chan),
                  events[(pin*TG_CHANS+chan)*EVENT_W+EVENT_VALID], index, cycle);
        index++;
      end
    end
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
    vec_valid      = 1'b0;
    vec_data       = '0;
    start          = 1'b0;
    returns        = '0;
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
        $display("gate-reset-tg: %s unknown in %0d of %0d cycles, first in cycle %0d",
                 bit_name[index], unknown_cycles[index], checked_cycles, first_unknown[index]);
        failed++;
      end
    end
    if (checked_cycles != RESET_CYCLES + CHECK_CYCLES) begin
      $display("gate-reset-tg: FAIL, %0d cycles checked instead of %0d", checked_cycles,
               RESET_CYCLES + CHECK_CYCLES);
    end else if (failed != 0) begin
      $display("gate-reset-tg: FAIL, %0d of %0d control output bits unknown", failed, CHECKED_BITS);
    end else begin
      $display(
          "gate-reset-tg: PASS, all %0d control output bits known in %0d cycles in reset and %0d from the release",
          CHECKED_BITS, RESET_CYCLES - 1, CHECK_CYCLES + 1);
    end
    $finish;
  end

endmodule
