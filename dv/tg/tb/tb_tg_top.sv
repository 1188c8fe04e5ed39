// ============================================================================
// tb_tg_top.sv : case-driven testbench of two timing generators
// ============================================================================

`timescale 1fs / 1fs

module tb_tg_top;

  import tmu_tg_pkg::*;
  import tb_tg_pkg::*;

  // Edge 0 is the first rising edge. Inputs change early in a cycle and
  // outputs are read late in it, so both sides see settled values.
  localparam longint EDGE0_FS = PERIOD_FS / 2;
  localparam longint HIGH_FS = PERIOD_FS / 2;
  localparam longint DRIVE_AT_FS = PERIOD_FS / 8;
  localparam longint SAMPLE_AT_FS = PERIOD_FS * 7 / 8;

  logic clk;
  logic start;

  // --------------------------------------------------------------------------
  // Instances
  // --------------------------------------------------------------------------
  for (genvar id = 0; id < INSTANCES; id++) begin : g_instance
    logic                                        rst_n;
    logic                                        psel;
    logic                                        penable;
    logic                                        pwrite;
    logic       [  APB_ADDR_W-1:0]               paddr;
    logic       [  APB_DATA_W-1:0]               pwdata;
    logic       [APB_DATA_W/8-1:0]               pstrb;
    logic       [             2:0]               pprot;
    logic                                        pready;
    logic       [  APB_DATA_W-1:0]               prdata;
    logic                                        pslverr;
    logic                                        vec_valid;
    logic                                        vec_ready;
    tg_vector_t                                  vec_data;
    logic                                        res_valid;
    tg_result_t                                  res_data;
    logic                                        res_last;
    tg_event_t  [     TG_PINS-1:0][TG_CHANS-1:0] events;
    tg_event_t                                   ref_event;
    tg_return_t [     TG_PINS-1:0][TG_LANES-1:0] returns;
    fixture_e                                    fixture;
    logic                                        trig;
    logic                                        irq;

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

    tb_tg_reset #(.INSTANCE(id)) u_reset (.rst_no(rst_n));

    tb_tg_apb #(
        .INSTANCE(id)
    ) u_apb (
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

    tb_tg_source #(
        .INSTANCE(id)
    ) u_source (
        .vec_valid_o(vec_valid),
        .vec_data_o (vec_data),
        .vec_ready_i(vec_ready)
    );

    tb_tg_macro #(
        .INSTANCE(id)
    ) u_macro (
        .event_i    (events),
        .ref_event_i(ref_event),
        .fixture_i  (fixture),
        .return_o   (returns)
    );

    tb_tg_monitor #(
        .INSTANCE(id)
    ) u_monitor (
        .res_valid_i(res_valid),
        .res_data_i (res_data),
        .res_last_i (res_last),
        .trig_i     (trig),
        .fixture_i  (fixture),
        .irq_i      (irq)
    );
  end

  // --------------------------------------------------------------------------
  // Clock
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    #(EDGE0_FS);
    forever begin
      clk = 1'b1;
      #(HIGH_FS);
      clk = 1'b0;
      #(PERIOD_FS - HIGH_FS);
    end
  end

  // --------------------------------------------------------------------------
  // Cycle steps, both instances in order
  // --------------------------------------------------------------------------
  function automatic void init_all();
    g_instance[0].u_apb.init();
    g_instance[1].u_apb.init();
    g_instance[0].u_source.init();
    g_instance[1].u_source.init();
    g_instance[0].u_macro.init();
    g_instance[1].u_macro.init();
  endfunction

  function automatic void drive_all(longint cycle);
    g_instance[0].u_reset.drive(cycle);
    g_instance[1].u_reset.drive(cycle);
    start = start_at.exists(cycle);
    if (start) log_line($sformatf("start %0d", cycle));
    g_instance[0].u_apb.drive(cycle);
    g_instance[1].u_apb.drive(cycle);
    g_instance[0].u_source.drive(cycle);
    g_instance[1].u_source.drive(cycle);
    g_instance[0].u_macro.drive(cycle);
    g_instance[1].u_macro.drive(cycle);
  endfunction

  function automatic void sample_all(longint cycle);
    g_instance[0].u_apb.sample(cycle);
    g_instance[0].u_source.sample(cycle);
    g_instance[0].u_macro.sample(cycle);
    g_instance[0].u_monitor.sample(cycle);
    g_instance[1].u_apb.sample(cycle);
    g_instance[1].u_source.sample(cycle);
    g_instance[1].u_macro.sample(cycle);
    g_instance[1].u_monitor.sample(cycle);
  endfunction

  // Every transfer of the case must have completed by the last cycle. A
  // hang is reported here instead of by a wall-clock time-out.
  function automatic void watchdog(longint cycle);
    if (g_instance[0].u_apb.pending()) begin
      log_fail($sformatf(
               "watchdog: apb of instance 0 from case line %0d not done by cycle %0d",
               g_instance[0].u_apb.pending_line(),
               cycle
               ));
    end
    if (g_instance[1].u_apb.pending()) begin
      log_fail($sformatf(
               "watchdog: apb of instance 1 from case line %0d not done by cycle %0d",
               g_instance[1].u_apb.pending_line(),
               cycle
               ));
    end
  endfunction

  task automatic wait_until(longint time_fs);
    longint now;
    now = longint'($time);
    // verilator lint_off ZERODLY
    if (time_fs > now) #(time_fs - now);
    // verilator lint_on ZERODLY
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  initial begin
    string  case_path;
    string  log_path;
    longint cycle;

    // Flops that start at a random value and miss the reset edge are only
    // cleared by edge 0, so assertions are checked from cycle 0 on.
    $assertoff;
    start = 1'b0;
    g_instance[0].u_reset.power_up();
    g_instance[1].u_reset.power_up();
    init_all();
    #1;
    g_instance[0].u_reset.power_on_reset();
    g_instance[1].u_reset.power_on_reset();

    if (!$value$plusargs("case=%s", case_path) || !$value$plusargs("log=%s", log_path)) begin
      $fatal(1, "tb_tg_top: +case=FILE and +log=FILE are required");
    end
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "tb_tg_top: cannot write %s", log_path);

    if (load_case(case_path)) begin
      jitter_seed(case_seed);
      init_all();
      for (cycle = 0; cycle <= case_cycles; cycle++) begin
        wait_until(EDGE0_FS + cycle * PERIOD_FS + DRIVE_AT_FS);
        if (cycle == 0) $asserton;
        drive_all(cycle);
        wait_until(EDGE0_FS + cycle * PERIOD_FS + SAMPLE_AT_FS);
        sample_all(cycle);
      end
      watchdog(case_cycles);
      log_line($sformatf("end %0d", case_cycles));
    end

    $fclose(log_fd);
    log_fd = 0;
    if (fail_count != 0) $display("tb_tg_top: %0d failures", fail_count);
    $finish;
  end

endmodule
