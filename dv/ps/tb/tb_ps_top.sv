// ============================================================================
// tb_ps_top.sv : case-driven testbench of two pattern sequencers
// ============================================================================

`timescale 1fs / 1fs

module tb_ps_top;

  import tmu_ps_pkg::ps_vector_t;
  import tmu_ps_pkg::ps_result_t;
  import tb_ps_pkg::*;

  // Edge 0 is the first rising edge. Inputs change early in a cycle and
  // outputs are read late in it, so both sides see settled values.
  localparam longint EDGE0_FS = PERIOD_FS / 2;
  localparam longint HIGH_FS = PERIOD_FS / 2;
  localparam longint DRIVE_AT_FS = PERIOD_FS / 8;
  localparam longint SAMPLE_AT_FS = PERIOD_FS * 7 / 8;

  logic                 clk;

  // Match and stop ports of every instance, for the chip-level gates
  logic [INSTANCES-1:0] verdict_ready;
  logic [INSTANCES-1:0] verdict_pass;
  logic [INSTANCES-1:0] stop_request;
  logic [INSTANCES-1:0] decision_valid;
  logic [INSTANCES-1:0] decision_pass;
  logic [INSTANCES-1:0] stop;

  // --------------------------------------------------------------------------
  // Instances
  // --------------------------------------------------------------------------
  for (genvar id = 0; id < INSTANCES; id++) begin : g_instance
    logic                          rst_n;
    logic                          psel;
    logic                          penable;
    logic                          pwrite;
    logic       [  APB_ADDR_W-1:0] paddr;
    logic       [  APB_DATA_W-1:0] pwdata;
    logic       [APB_DATA_W/8-1:0] pstrb;
    logic       [             2:0] pprot;
    logic                          pready;
    logic       [  APB_DATA_W-1:0] prdata;
    logic                          pslverr;
    logic                          ps_vec_valid;
    logic                          ps_vec_ready;
    ps_vector_t                    ps_vec_data;
    logic                          stub_vec_valid;
    logic                          stub_vec_ready;
    logic       [      WORD_W-1:0] stub_vec_data;
    logic                          vec_valid;
    logic                          vec_ready;
    logic       [      WORD_W-1:0] vec_data;
    logic                          res_valid;
    ps_result_t                    res_data;
    logic                          res_last;
    logic                          trig;
    logic                          irq;

    // Vector port of the TG model, from the sequencer or from the stub
    assign vec_valid      = source_stub ? stub_vec_valid : ps_vec_valid;
    assign vec_data       = source_stub ? stub_vec_data : ps_vec_data;
    assign ps_vec_ready   = !source_stub && vec_ready;
    assign stub_vec_ready = source_stub && vec_ready;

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
      .vec_valid_o     (ps_vec_valid),
      .vec_ready_i     (ps_vec_ready),
      .vec_data_o      (ps_vec_data),
      .res_valid_i     (res_valid),
      .res_data_i      (res_data),
      .res_last_i      (res_last),
      .verdict_ready_o (verdict_ready[id]),
      .verdict_pass_o  (verdict_pass[id]),
      .decision_valid_i(decision_valid[id]),
      .decision_pass_i (decision_pass[id]),
      .stop_req_o      (stop_request[id]),
      .stop_i          (stop[id]),
      .irq_o           (irq)
    );

    tb_ps_reset #(.INSTANCE(id)) u_reset (.rst_no(rst_n));

    tb_ps_apb #(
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

    tb_ps_stub #(
      .INSTANCE(id)
    ) u_stub (
      .vec_valid_o(stub_vec_valid),
      .vec_data_o (stub_vec_data),
      .vec_ready_i(stub_vec_ready)
    );

    tb_ps_tg #(
      .INSTANCE(id)
    ) u_tg (
      .vec_valid_i(vec_valid),
      .vec_data_i (vec_data),
      .vec_ready_o(vec_ready),
      .res_valid_o(res_valid),
      .res_data_o (res_data),
      .res_last_o (res_last),
      .trig_o     (trig)
    );

    tb_ps_monitor #(
      .INSTANCE(id)
    ) u_monitor (
      .vec_valid_i     (vec_valid),
      .vec_ready_i     (vec_ready),
      .vec_data_i      (vec_data),
      .res_valid_i     (res_valid),
      .res_data_i      (res_data),
      .res_last_i      (res_last),
      .trig_i          (trig),
      .verdict_ready_i (verdict_ready[id]),
      .verdict_pass_i  (verdict_pass[id]),
      .decision_valid_i(decision_valid[id]),
      .decision_pass_i (decision_pass[id]),
      .stop_request_i  (stop_request[id]),
      .stop_i          (stop[id]),
      .irq_i           (irq)
    );
  end

  // --------------------------------------------------------------------------
  // Chip-level match and stop gates
  // --------------------------------------------------------------------------
  always_comb begin
    case (sync_mode)
      SYNC_AND: begin
        decision_valid = {INSTANCES{&verdict_ready}};
        decision_pass  = {INSTANCES{&verdict_pass}};
        stop           = {INSTANCES{|stop_request}};
      end
      SYNC_LOOP: begin
        decision_valid = verdict_ready;
        decision_pass  = verdict_pass;
        stop           = stop_request;
      end
      default: begin
        decision_valid = '0;
        decision_pass  = '0;
        stop           = '0;
      end
    endcase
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
    g_instance[0].u_stub.init();
    g_instance[1].u_stub.init();
    g_instance[0].u_tg.init();
    g_instance[1].u_tg.init();
  endfunction

  function automatic void drive_all(longint cycle);
    g_instance[0].u_reset.drive(cycle);
    g_instance[1].u_reset.drive(cycle);
    g_instance[0].u_apb.drive(cycle);
    g_instance[1].u_apb.drive(cycle);
    g_instance[0].u_stub.drive(cycle);
    g_instance[1].u_stub.drive(cycle);
    g_instance[0].u_tg.drive(cycle);
    g_instance[1].u_tg.drive(cycle);
  endfunction

  // Auto-started TG models start alone, or in sync mode together once each
  // of them is ready to
  function automatic void auto_starts();
    bit ready    [INSTANCES];
    bit together;
    ready[0] = tg_auto_level[0] != 0 && g_instance[0].u_tg.ready_to_start();
    ready[1] = tg_auto_level[1] != 0 && g_instance[1].u_tg.ready_to_start();
    together = sync_mode == SYNC_AND && tg_auto_level[0] != 0 && tg_auto_level[1] != 0;
    g_instance[0].u_tg.auto_start = together ? ready[0] && ready[1] : ready[0];
    g_instance[1].u_tg.auto_start = together ? ready[0] && ready[1] : ready[1];
  endfunction

  function automatic void sample_all(longint cycle);
    auto_starts();
    g_instance[0].u_apb.sample(cycle);
    g_instance[0].u_monitor.sample(cycle);
    g_instance[0].u_stub.sample(cycle);
    g_instance[0].u_tg.sample(cycle);
    g_instance[1].u_apb.sample(cycle);
    g_instance[1].u_monitor.sample(cycle);
    g_instance[1].u_stub.sample(cycle);
    g_instance[1].u_tg.sample(cycle);
  endfunction

  // Every transfer and TG command of the case must have completed by the
  // last cycle. A hang is reported here instead of by a wall-clock time-out.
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
    if (g_instance[0].u_tg.pending()) begin
      log_fail($sformatf("watchdog: TG command of instance 0 not done by cycle %0d", cycle));
    end
    if (g_instance[1].u_tg.pending()) begin
      log_fail($sformatf("watchdog: TG command of instance 1 not done by cycle %0d", cycle));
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
    g_instance[0].u_reset.power_up();
    g_instance[1].u_reset.power_up();
    clear_case();
    init_all();
    #1;
    g_instance[0].u_reset.power_on_reset();
    g_instance[1].u_reset.power_on_reset();

    if (!$value$plusargs("case=%s", case_path) || !$value$plusargs("log=%s", log_path)) begin
      $fatal(1, "tb_ps_top: +case=FILE and +log=FILE are required");
    end
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "tb_ps_top: cannot write %s", log_path);

    if (load_case(case_path)) begin
      random_seed(case_seed);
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
    if (fail_count != 0) $display("tb_ps_top: %0d failures", fail_count);
    $finish;
  end

endmodule
