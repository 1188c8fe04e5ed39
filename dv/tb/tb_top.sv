// ============================================================================
// tb_top.sv : case-driven top-level testbench of tmu_top
// ============================================================================

`timescale 1fs / 1fs

`ifndef TB_COARSE_W
`define TB_COARSE_W 24
`endif
`ifndef TB_HITS
`define TB_HITS 23
`endif

module tb_top;

  import tmu_pkg::*;
  import tb_pkg::*;

  // Cycles after a main reset release before every access must complete
  // without wait states. The block needs two, one more is allowed for the
  // edge at which the release is seen.
  localparam longint MAIN_UP_CYCLES = 4;
  localparam longint WATCHDOG_CYCLES = 1000;
  localparam longint INITIAL_RESET_CYCLES = 8;
  localparam int unsigned BUILD_COARSE_W = `TB_COARSE_W;
  localparam int unsigned BUILD_HITS_LOG2 = `TB_HITS;

  // --------------------------------------------------------------------------
  // Design signals
  // --------------------------------------------------------------------------
  logic                                  clk;
  logic                                  rst_n;
  logic                                  clk_ps;
  logic                                  rst_ps_n;
  logic                                  psel;
  logic                                  penable;
  logic                                  pwrite;
  logic [  APB_ADDR_W-1:0]               paddr;
  logic [  APB_DATA_W-1:0]               pwdata;
  logic [APB_DATA_W/8-1:0]               pstrb;
  logic [             2:0]               pprot;
  logic                                  pready;
  logic [  APB_DATA_W-1:0]               prdata;
  logic                                  pslverr;
  logic                                  tvalid;
  logic                                  tready;
  logic [            63:0]               tdata;
  logic                                  tlast;
  logic                                  trigger;
  logic                                  irq;
  logic [   NUM_LINES-1:0][  CHAN_W-1:0] line_sel;
  logic [   NUM_LINES-1:0]               line_invert;
  logic [   NUM_LINES-1:0]               line_osc;
  logic [   NUM_LINES-1:0]               line_clear;
  logic [   NUM_LINES-1:0][NUM_TAPS-1:0] line_word;
  logic [   NUM_LINES-1:0]               line_level;

  tmu_top #(
      .COARSE_W     (BUILD_COARSE_W),
      .CAL_HITS_LOG2(BUILD_HITS_LOG2)
  ) u_dut (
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

  // --------------------------------------------------------------------------
  // Models
  // --------------------------------------------------------------------------
  tb_apb u_apb (
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  tb_stream u_stream (
      .tvalid_i(tvalid),
      .tready_o(tready),
      .tdata_i (tdata),
      .tlast_i (tlast)
  );

  tb_macro u_macro (
      .line_sel_i   (line_sel),
      .line_invert_i(line_invert),
      .line_osc_i   (line_osc),
      .line_clear_i (line_clear),
      .line_word_o  (line_word),
      .line_level_o (line_level)
  );

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------
  // Offsets of the actions within one clock period
  longint      at_drive;
  longint      at_word;
  longint      at_ps_rise;
  longint      at_reset;
  longint      at_fall;
  longint      at_ps_fall;
  longint      at_level;
  longint      at_monitor;

  longint      main_assert_cycle;
  longint      main_release_cycle;
  longint      ps_assert_cycle;
  longint      ps_release_cycle;
  bit          main_low_in_cycle;
  longint      main_up_cycles;
  int          command_index;
  bit          run_over;

  // Event counters, read back from the line coverage
  int unsigned main_release_accesses;
  int unsigned ps_release_accesses;
  int unsigned ps_resets_between_clean_pairs;
  longint      rule_sum_fs;
  int unsigned skew_limit_early_cases;
  int unsigned skew_limit_late_cases;
  bit          clean_pair_seen;
  bit          ps_reset_after_clean_pair;

  task automatic wait_until(longint time_fs);
    longint now;
    now = longint'($time);
    // verilator lint_off ZERODLY
    if (time_fs > now) #(time_fs - now);
    // verilator lint_on ZERODLY
  endtask

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  // A reset command during a reset of the same domain extends it.
  function automatic void schedule_reset(bit phase_shifted, longint cycle, longint length);
    if (!phase_shifted) begin
      if (!rst_n || main_assert_cycle == cycle) begin
        if (cycle + length > main_release_cycle) main_release_cycle = cycle + length;
      end else begin
        main_assert_cycle  = cycle;
        main_release_cycle = cycle + length;
      end
    end else begin
      if (!rst_ps_n || ps_assert_cycle == cycle) begin
        if (cycle + length > ps_release_cycle) ps_release_cycle = cycle + length;
      end else begin
        ps_assert_cycle  = cycle;
        ps_release_cycle = cycle + length;
      end
    end
  endfunction

  function automatic void apply_resets(longint cycle);
    if (main_assert_cycle == cycle) rst_n = 1'b0;
    else if (main_release_cycle == cycle) rst_n = 1'b1;
    if (ps_assert_cycle == cycle) rst_ps_n = 1'b0;
    else if (ps_release_cycle == cycle) rst_ps_n = 1'b1;
    main_low_in_cycle |= !rst_n;
  endfunction

  // --------------------------------------------------------------------------
  // Command execution, after each clock edge
  // --------------------------------------------------------------------------
  function automatic void drive_cycle(longint cycle);
    case_cmd_t command;

    main_low_in_cycle = !rst_n;
    trigger = 1'b0;
    u_apb.advance();

    if (cycle > end_cycle + WATCHDOG_CYCLES) begin
      log_error($sformatf(
                "watchdog at cycle %0d, case command at line %0d not reached",
                cycle,
                commands[command_index].line_no
                ));
      run_over = 1'b1;
      return;
    end

    while (command_index < commands.size() && !u_apb.busy()) begin
      command = commands[command_index];
      if (command.cycle > cycle) break;
      command_index++;
      case (command.op)
        OP_WRITE, OP_WRITE_ERR, OP_WRITE_STRB, OP_READ, OP_READ_ERR: u_apb.start(command);
        OP_TRIGGER: trigger = 1'b1;
        OP_TREADY: u_stream.set_policy(command.value, command.data, command.addr, command.strb);
        OP_RESET_MAIN: schedule_reset(1'b0, cycle, command.value);
        OP_RESET_PS: schedule_reset(1'b1, cycle, command.value);
        OP_IRQ: begin
          if (irq !== command.value[0]) begin
            log_error($sformatf(
                      "irq in cycle %0d is %0d, expected %0d (case line %0d)",
                      cycle,
                      irq,
                      command.value[0],
                      command.line_no
                      ));
          end
        end
        default: begin
          out_line($sformatf("done %0d", cycle));
          run_over = 1'b1;
          return;
        end
      endcase
    end

    u_stream.drive();
  endfunction

  // --------------------------------------------------------------------------
  // Monitors, late in each cycle
  // --------------------------------------------------------------------------
  function automatic void monitor_cycle(longint cycle);
    main_low_in_cycle |= !rst_n;
    if (main_low_in_cycle) main_up_cycles = 0;
    else main_up_cycles++;
    u_apb.sample(cycle, main_up_cycles >= MAIN_UP_CYCLES);
    u_stream.sample(cycle, main_up_cycles < MAIN_UP_CYCLES);

    // Transfers seen by the first edge after a reset release
    if (psel && cycle == main_release_cycle) begin
      main_release_accesses++;
    end
    if (psel && cycle == ps_release_cycle) begin
      ps_release_accesses++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Phase-shifted reset between two clean stamp pairs
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n || (u_dut.pair_valid & ~u_dut.pair_ok) != '0) begin
      clean_pair_seen           = 1'b0;
      ps_reset_after_clean_pair = 1'b0;
    end else if (u_dut.pair_valid != '0) begin
      if (ps_reset_after_clean_pair) begin
        ps_resets_between_clean_pairs++;
      end
      clean_pair_seen           = 1'b1;
      ps_reset_after_clean_pair = 1'b0;
    end
    if (!rst_ps_n && clean_pair_seen) ps_reset_after_clean_pair = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Main loop
  // --------------------------------------------------------------------------
  initial begin : run
    string  case_path;
    string  out_path;
    longint base;
    bit     loaded;

    clk                           = 1'b0;
    clk_ps                        = 1'b0;
    rst_n                         = 1'b1;
    rst_ps_n                      = 1'b1;
    trigger                       = 1'b0;
    main_assert_cycle             = -1;
    main_release_cycle            = INITIAL_RESET_CYCLES;
    ps_assert_cycle               = -1;
    ps_release_cycle              = INITIAL_RESET_CYCLES;
    main_low_in_cycle             = 1'b1;
    main_up_cycles                = 0;
    command_index                 = 0;
    run_over                      = 1'b0;
    main_release_accesses         = 0;
    ps_release_accesses           = 0;
    ps_resets_between_clean_pairs = 0;
    skew_limit_early_cases        = 0;
    skew_limit_late_cases         = 0;
    clean_pair_seen               = 1'b0;
    ps_reset_after_clean_pair     = 1'b0;
    u_apb.init();
    u_stream.init();
    u_macro.init($test$plusargs("trace"));

    // Both resets fall 1 fs after time 0. A reset that starts low from a
    // random initial value gives no falling edge, and the asynchronous
    // resets would then wait for the first clock edge.
    #1;
    rst_n    = 1'b0;
    rst_ps_n = 1'b0;

    if (!$value$plusargs("out=%s", out_path)) out_path = "tb_top.out";
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "tb_top: cannot write %s", out_path);
    if (!$value$plusargs("case=%s", case_path)) begin
      log_error("no +case=<file> given");
      loaded = 1'b0;
    end else begin
      loaded = load_case(case_path);
    end

    if (loaded) begin
      if (build_coarse_w >= 0 &&
          (build_coarse_w != BUILD_COARSE_W || build_hits_log2 != BUILD_HITS_LOG2)) begin
        log_error($sformatf(
                  "case needs build %0d %0d, simulator has %0d %0d",
                  build_coarse_w,
                  build_hits_log2,
                  BUILD_COARSE_W,
                  BUILD_HITS_LOG2
                  ));
      end

      // The phase error of clk_ps must keep its edge between the level
      // presentation at T/8 and the reset action at T/3.
      if (skew_fs <= -period_fs / 12 || skew_fs >= period_fs / 12) begin
        log_error($sformatf("skew %0d fs outside the testbench range of T/12", skew_fs));
      end

      // Sampler rule within one step of T/64 of its limit, by sign of the skew
      rule_sum_fs = (offset_fs < 0 ? -offset_fs : offset_fs) + window_fs
          + (skew_fs < 0 ? -skew_fs : skew_fs);
      if (rule_sum_fs > period_fs / 8 - period_fs / 64 && skew_fs < 0) begin
        skew_limit_early_cases++;
      end
      if (rule_sum_fs > period_fs / 8 - period_fs / 64 && skew_fs > 0) begin
        skew_limit_late_cases++;
      end

      at_drive   = period_fs / 16;
      at_word    = period_fs / 8;
      at_ps_rise = period_fs / 4 + skew_fs;
      at_reset   = period_fs / 3;
      at_fall    = period_fs / 2;
      at_ps_fall = period_fs / 4 + period_fs / 2 + skew_fs;
      at_level   = (7 * period_fs) / 8;
      at_monitor = (15 * period_fs) / 16;

      for (longint cycle = 0; !run_over; cycle++) begin
        base = cycle * period_fs;
        // Edge 0 is left out. At time 0 the concurrent assertions would
        // sample the random initial resets before the testbench drives them.
        wait_until(base);
        if (cycle > 0) clk = 1'b1;
        wait_until(base + at_drive);
        drive_cycle(cycle);
        if (run_over) break;
        wait_until(base + at_word);
        u_macro.record_controls(cycle);
        u_macro.present_words(cycle);
        u_macro.present_level(1'b1, cycle);
        wait_until(base + at_ps_rise);
        clk_ps = 1'b1;
        wait_until(base + at_reset);
        apply_resets(cycle);
        wait_until(base + at_fall);
        clk = 1'b0;
        wait_until(base + at_ps_fall);
        clk_ps = 1'b0;
        wait_until(base + at_level);
        u_macro.present_level(1'b0, cycle + 1);
        wait_until(base + at_monitor);
        monitor_cycle(cycle);
      end
    end

    $fclose(out_fd);
    out_fd = 0;
    $finish;
  end

endmodule
