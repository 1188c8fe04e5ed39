// ============================================================================
// tb_gate_reset.sv : reset of the synthesized netlist from unknown state
// ============================================================================

`timescale 1ps / 1fs

module tb_gate_reset;

  // ==========================================================================
  // Sizes and timing
  // ==========================================================================
  localparam int unsigned NUM_LINES = 3;
  localparam int unsigned CHAN_W = 4;
  localparam int unsigned NUM_TAPS = 256;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  localparam realtime PERIOD = 2777.778;  // 360 MHz
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 256;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                          clk;
  logic                          rst_n;
  logic                          clk_ps;
  logic                          rst_ps_n;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic [        APB_ADDR_W-1:0] paddr;
  logic [        APB_DATA_W-1:0] pwdata;
  logic [      APB_DATA_W/8-1:0] pstrb;
  logic [                   2:0] pprot;
  wire                           pready;
  wire  [        APB_DATA_W-1:0] prdata;
  wire                           pslverr;
  wire                           tvalid;
  logic                          tready;
  wire  [                  63:0] tdata;
  wire                           tlast;
  logic                          trigger;
  wire                           irq;
  wire  [  NUM_LINES*CHAN_W-1:0] line_sel;
  wire  [         NUM_LINES-1:0] line_invert;
  wire  [         NUM_LINES-1:0] line_osc;
  wire  [         NUM_LINES-1:0] line_clear;
  logic [NUM_LINES*NUM_TAPS-1:0] line_word;
  logic [         NUM_LINES-1:0] line_level;

  tmu_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .clk_ps_i     (clk_ps),
      .rst_ps_ni    (rst_ps_n),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .pready_o     (pready),
      .prdata_o     (prdata),
      .pslverr_o    (pslverr),
      .tvalid_o     (tvalid),
      .tready_i     (tready),
      .tdata_o      (tdata),
      .tlast_o      (tlast),
      .trigger_i    (trigger),
      .irq_o        (irq),
      .line_sel_o   (line_sel),
      .line_invert_o(line_invert),
      .line_osc_o   (line_osc),
      .line_clear_o (line_clear),
      .line_word_i  (line_word),
      .line_level_i (line_level)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  localparam int unsigned CHECKED_BITS = 5 + NUM_LINES * (CHAN_W + 3);

  string       bit_name       [CHECKED_BITS];
  int unsigned unknown_cycles [CHECKED_BITS];
  longint      first_unknown  [CHECKED_BITS];
  int unsigned checked_cycles;

  // Bits of one output, from index `first` of the tables above
  task automatic check_bits(input string name, input logic [CHAN_W-1:0] value,
                            input int unsigned width, input int unsigned first,
                            input longint cycle);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (width == 1) bit_name[first+bit_index] = name;
      else bit_name[first+bit_index] = $sformatf("%s[%0d]", name, bit_index);
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        if (unknown_cycles[first+bit_index] == 0) begin
          first_unknown[first+bit_index] = cycle;
          $display("gate-reset: cycle %0d %s is %b", cycle, bit_name[first+bit_index],
                   value[bit_index]);
        end
        unknown_cycles[first+bit_index]++;
      end
    end
  endtask

  task automatic check_outputs(input longint cycle);
    int unsigned first;

    check_bits("pready_o", CHAN_W'(pready), 1, 0, cycle);
    check_bits("pslverr_o", CHAN_W'(pslverr), 1, 1, cycle);
    check_bits("tvalid_o", CHAN_W'(tvalid), 1, 2, cycle);
    check_bits("tlast_o", CHAN_W'(tlast), 1, 3, cycle);
    check_bits("irq_o", CHAN_W'(irq), 1, 4, cycle);
    first = 5;
    for (int line = 0; line < NUM_LINES; line++) begin
      check_bits($sformatf("line_sel_o[%0d]", line), line_sel[line*CHAN_W+:CHAN_W], CHAN_W, first,
                 cycle);
      check_bits($sformatf("line_invert_o[%0d]", line), CHAN_W'(line_invert[line]), 1,
                 first + CHAN_W, cycle);
      check_bits($sformatf("line_osc_o[%0d]", line), CHAN_W'(line_osc[line]), 1, first + CHAN_W + 1,
                 cycle);
      check_bits($sformatf("line_clear_o[%0d]", line), CHAN_W'(line_clear[line]), 1,
                 first + CHAN_W + 2, cycle);
      first += CHAN_W + 3;
    end
    checked_cycles++;
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  task automatic wait_until(input realtime time_ps);
    if (time_ps > $realtime) #(time_ps - $realtime);
  endtask

  // Both resets are low from time 0 and rise at T/3 after main edge 8, as in
  // the top-level testbench. Outputs are sampled at 15T/16 of every cycle.
  initial begin : run
    realtime     base;
    int unsigned failed;

    clk            = 1'b0;
    clk_ps         = 1'b0;
    rst_n          = 1'b0;
    rst_ps_n       = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;
    tready         = 1'b1;
    trigger        = 1'b0;
    line_word      = '0;
    line_level     = '0;
    checked_cycles = 0;
    for (int index = 0; index < CHECKED_BITS; index++) unknown_cycles[index] = 0;

    for (longint cycle = 0; cycle <= RESET_CYCLES + CHECK_CYCLES; cycle++) begin
      base = cycle * PERIOD;
      wait_until(base);
      if (cycle > 0) clk = 1'b1;
      wait_until(base + PERIOD / 4.0);
      clk_ps = 1'b1;
      wait_until(base + PERIOD / 3.0);
      if (cycle == RESET_CYCLES) begin
        rst_n    = 1'b1;
        rst_ps_n = 1'b1;
      end
      wait_until(base + PERIOD / 2.0);
      clk = 1'b0;
      wait_until(base + PERIOD * 3.0 / 4.0);
      clk_ps = 1'b0;
      wait_until(base + PERIOD * 15.0 / 16.0);
      if (cycle >= RESET_CYCLES) check_outputs(cycle);
    end

    // Summary, one line per output bit that was ever unknown
    failed = 0;
    for (int index = 0; index < CHECKED_BITS; index++) begin
      if (unknown_cycles[index] != 0) begin
        $display("gate-reset: %s unknown in %0d of %0d cycles, first in cycle %0d",
                 bit_name[index], unknown_cycles[index], checked_cycles, first_unknown[index]);
        failed++;
      end
    end
    if (checked_cycles != CHECK_CYCLES + 1) begin
      $display("gate-reset: FAIL, %0d cycles checked instead of %0d", checked_cycles,
               CHECK_CYCLES + 1);
    end else if (failed != 0) begin
      $display("gate-reset: FAIL, %0d of %0d control output bits unknown after the release",
               failed, CHECKED_BITS);
    end else begin
      $display(
          "gate-reset: PASS, all %0d control output bits known in the %0d cycles from the release",
          CHECKED_BITS, checked_cycles);
    end
    $finish;
  end

endmodule
