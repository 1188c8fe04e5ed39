// ============================================================================
// tb_ps_tg_top.sv : pattern sequencer in front of the timing generator
// ============================================================================

`timescale 1fs / 1fs

module tb_ps_tg_top;

  import tmu_ps_pkg::ps_vector_t;
  import tmu_ps_pkg::ps_result_t;
  import tmu_tg_pkg::tg_vector_t;
  import tmu_tg_pkg::tg_result_t;
  import tmu_tg_pkg::tg_event_t;
  import tmu_tg_pkg::tg_return_t;
  import tmu_tg_pkg::fixture_e;
  import tmu_tg_pkg::TG_PINS;
  import tmu_tg_pkg::TG_CHANS;
  import tmu_tg_pkg::TG_LANES;

  // Both testbench packages run on this clock and share the instance number
  localparam longint PERIOD_FS = tb_tg_pkg::PERIOD_FS;
  localparam int unsigned INSTANCE = 0;
  localparam int unsigned APB_ADDR_W = tb_ps_pkg::APB_ADDR_W;
  localparam int unsigned APB_DATA_W = tb_ps_pkg::APB_DATA_W;
  localparam int unsigned WORD_W = tb_ps_pkg::WORD_W;

  // Edge 0 is the first rising edge. Inputs change early in a cycle and
  // outputs are read late in it, so both sides see settled values.
  localparam longint EDGE0_FS = PERIOD_FS / 2;
  localparam longint HIGH_FS = PERIOD_FS / 2;
  localparam longint DRIVE_AT_FS = PERIOD_FS / 8;
  localparam longint SAMPLE_AT_FS = PERIOD_FS * 7 / 8;

  logic                                        clk;
  logic                                        start;

  // --------------------------------------------------------------------------
  // Pattern sequencer
  // --------------------------------------------------------------------------
  logic                                        ps_rst_n;
  logic                                        ps_psel;
  logic                                        ps_penable;
  logic                                        ps_pwrite;
  logic       [  APB_ADDR_W-1:0]               ps_paddr;
  logic       [  APB_DATA_W-1:0]               ps_pwdata;
  logic       [APB_DATA_W/8-1:0]               ps_pstrb;
  logic       [             2:0]               ps_pprot;
  logic                                        ps_pready;
  logic       [  APB_DATA_W-1:0]               ps_prdata;
  logic                                        ps_pslverr;
  ps_vector_t                                  ps_vec_data;
  ps_result_t                                  ps_res_data;
  logic                                        verdict_ready;
  logic                                        verdict_pass;
  logic                                        stop_request;
  logic                                        ps_irq;

  // --------------------------------------------------------------------------
  // Timing generator and its macro
  // --------------------------------------------------------------------------
  logic                                        tg_rst_n;
  logic                                        tg_psel;
  logic                                        tg_penable;
  logic                                        tg_pwrite;
  logic       [  APB_ADDR_W-1:0]               tg_paddr;
  logic       [  APB_DATA_W-1:0]               tg_pwdata;
  logic       [APB_DATA_W/8-1:0]               tg_pstrb;
  logic       [             2:0]               tg_pprot;
  logic                                        tg_pready;
  logic       [  APB_DATA_W-1:0]               tg_prdata;
  logic                                        tg_pslverr;
  tg_vector_t                                  tg_vec_data;
  tg_result_t                                  tg_res_data;
  tg_event_t  [     TG_PINS-1:0][TG_CHANS-1:0] events;
  tg_event_t                                   ref_event;
  tg_return_t [     TG_PINS-1:0][TG_LANES-1:0] returns;
  fixture_e                                    fixture;
  logic                                        tg_irq;

  // --------------------------------------------------------------------------
  // Streams between the blocks
  // --------------------------------------------------------------------------
  logic                                        vec_valid;
  logic                                        vec_ready;
  logic                                        res_valid;
  logic                                        res_last;
  logic                                        trig;

  assign tg_vec_data = tg_vector_t'(ps_vec_data);
  assign ps_res_data = ps_result_t'(tg_res_data);

  // --------------------------------------------------------------------------
  // Instances
  // --------------------------------------------------------------------------
  // Local mode decides from its own verdict, so the decision and stop inputs
  // are looped back as one instance's chip gates would be.
  tmu_ps_top u_ps (
    .clk_i           (clk),
    .rst_ni          (ps_rst_n),
    .psel_i          (ps_psel),
    .penable_i       (ps_penable),
    .pwrite_i        (ps_pwrite),
    .paddr_i         (ps_paddr),
    .pwdata_i        (ps_pwdata),
    .pstrb_i         (ps_pstrb),
    .pprot_i         (ps_pprot),
    .pready_o        (ps_pready),
    .prdata_o        (ps_prdata),
    .pslverr_o       (ps_pslverr),
    .vec_valid_o     (vec_valid),
    .vec_ready_i     (vec_ready),
    .vec_data_o      (ps_vec_data),
    .res_valid_i     (res_valid),
    .res_data_i      (ps_res_data),
    .res_last_i      (res_last),
    .verdict_ready_o (verdict_ready),
    .verdict_pass_o  (verdict_pass),
    .decision_valid_i(verdict_ready),
    .decision_pass_i (verdict_pass),
    .stop_req_o      (stop_request),
    .stop_i          (stop_request),
    .irq_o           (ps_irq)
  );

  tmu_tg_top u_tg (
    .clk_i      (clk),
    .rst_ni     (tg_rst_n),
    .psel_i     (tg_psel),
    .penable_i  (tg_penable),
    .pwrite_i   (tg_pwrite),
    .paddr_i    (tg_paddr),
    .pwdata_i   (tg_pwdata),
    .pstrb_i    (tg_pstrb),
    .pprot_i    (tg_pprot),
    .pready_o   (tg_pready),
    .prdata_o   (tg_prdata),
    .pslverr_o  (tg_pslverr),
    .vec_valid_i(vec_valid),
    .vec_ready_o(vec_ready),
    .vec_data_i (tg_vec_data),
    .start_i    (start),
    .res_valid_o(res_valid),
    .res_data_o (tg_res_data),
    .res_last_o (res_last),
    .event_o    (events),
    .ref_event_o(ref_event),
    .return_i   (returns),
    .fixture_o  (fixture),
    .trig_o     (trig),
    .irq_o      (tg_irq)
  );

  // --------------------------------------------------------------------------
  // Sequencer side of the testbench
  // --------------------------------------------------------------------------
  tb_ps_reset #(.INSTANCE(INSTANCE)) u_ps_reset (.rst_no(ps_rst_n));

  tb_ps_apb #(
    .INSTANCE(INSTANCE)
  ) u_ps_apb (
    .psel_o   (ps_psel),
    .penable_o(ps_penable),
    .pwrite_o (ps_pwrite),
    .paddr_o  (ps_paddr),
    .pwdata_o (ps_pwdata),
    .pstrb_o  (ps_pstrb),
    .pprot_o  (ps_pprot),
    .pready_i (ps_pready),
    .prdata_i (ps_prdata),
    .pslverr_i(ps_pslverr)
  );

  tb_ps_monitor #(
    .INSTANCE(INSTANCE)
  ) u_ps_monitor (
    .vec_valid_i     (vec_valid),
    .vec_ready_i     (vec_ready),
    .vec_data_i      (WORD_W'(ps_vec_data)),
    .res_valid_i     (res_valid),
    .res_data_i      (WORD_W'(tg_res_data)),
    .res_last_i      (res_last),
    .trig_i          (trig),
    .verdict_ready_i (verdict_ready),
    .verdict_pass_i  (verdict_pass),
    .decision_valid_i(verdict_ready),
    .decision_pass_i (verdict_pass),
    .stop_request_i  (stop_request),
    .stop_i          (stop_request),
    .irq_i           (ps_irq)
  );

  // --------------------------------------------------------------------------
  // Timing generator side of the testbench
  // --------------------------------------------------------------------------
  tb_tg_reset #(.INSTANCE(INSTANCE)) u_tg_reset (.rst_no(tg_rst_n));

  tb_tg_apb #(
    .INSTANCE(INSTANCE)
  ) u_tg_apb (
    .psel_o   (tg_psel),
    .penable_o(tg_penable),
    .pwrite_o (tg_pwrite),
    .paddr_o  (tg_paddr),
    .pwdata_o (tg_pwdata),
    .pstrb_o  (tg_pstrb),
    .pprot_o  (tg_pprot),
    .pready_i (tg_pready),
    .prdata_i (tg_prdata),
    .pslverr_i(tg_pslverr)
  );

  tb_tg_macro #(
    .INSTANCE(INSTANCE)
  ) u_macro (
    .event_i    (events),
    .ref_event_i(ref_event),
    .fixture_i  (fixture),
    .return_o   (returns)
  );

  tb_tg_monitor #(
    .INSTANCE(INSTANCE)
  ) u_tg_monitor (
    .res_valid_i(res_valid),
    .res_data_i (tg_res_data),
    .res_last_i (res_last),
    .fixture_i  (fixture),
    .trig_i     (trig),
    .irq_i      (tg_irq)
  );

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
  // Case file
  // --------------------------------------------------------------------------
  // Lines that start with "tg" belong to the timing generator testbench and
  // the others to the sequencer testbench. Lines of the behavioral TG model
  // and of the stub have no meaning here and are refused.
  function automatic string system_line(int line_no, string text);
    string kind;
    kind = tb_ps_pkg::words[0];
    if (kind == "tg") begin
      tb_tg_pkg::split_words(text);
      void'(tb_tg_pkg::words.pop_front());
      if (tb_tg_pkg::words.size() == 0) return "tg line without a command";
      case (tb_tg_pkg::words[0])
        "skew", "device", "jitter", "reset", "apb", "start", "drop", "spurious":
        return tb_tg_pkg::parse_line(line_no);
        default: return {"tg ", tb_tg_pkg::words[0], " is not used in the system testbench"};
      endcase
    end
    case (kind)
      "cycles", "seed", "reset", "apb", "poll": return tb_ps_pkg::parse_line(line_no);
      default: return {kind, " is not used in the system testbench"};
    endcase
  endfunction

  function automatic bit load_system_case(string path);
    int    fd;
    int    line_no;
    string text;
    string problem;
    bit    cycles_given;

    tb_ps_pkg::clear_case();
    tb_tg_pkg::case_cycles    = 0;
    tb_tg_pkg::case_seed      = 1;
    tb_tg_pkg::case_jitter_fs = 0;
    cycles_given              = 1'b0;
    fd                        = $fopen(path, "r");
    if (fd == 0) begin
      tb_ps_pkg::log_fail({"cannot open case ", path});
      return 1'b0;
    end
    line_no = 0;
    while ($fgets(
        text, fd
    ) > 0) begin
      line_no++;
      tb_ps_pkg::split_words(text);
      if (tb_ps_pkg::words.size() == 0) continue;
      if (tb_ps_pkg::words[0] == "cycles") cycles_given = 1'b1;
      problem = system_line(line_no, text);
      if (problem != "") begin
        tb_ps_pkg::log_fail($sformatf("case line %0d: %s", line_no, problem));
        $fclose(fd);
        return 1'b0;
      end
    end
    $fclose(fd);
    if (!cycles_given) begin
      tb_ps_pkg::log_fail("case has no cycles line");
      return 1'b0;
    end
    tb_tg_pkg::case_cycles = tb_ps_pkg::case_cycles;
    tb_tg_pkg::case_seed   = tb_ps_pkg::case_seed;
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle steps
  // --------------------------------------------------------------------------
  function automatic void init_all();
    u_ps_apb.init();
    u_tg_apb.init();
    u_macro.init();
  endfunction

  function automatic void drive_all(longint cycle);
    u_ps_reset.drive(cycle);
    u_tg_reset.drive(cycle);
    start = tb_tg_pkg::start_at.exists(cycle);
    if (start) tb_tg_pkg::log_line($sformatf("start %0d", cycle));
    u_ps_apb.drive(cycle);
    u_tg_apb.drive(cycle);
    u_macro.drive(cycle);
  endfunction

  // The take line of the TG log is written here, in place of its source
  function automatic void sample_all(longint cycle);
    string take;
    u_ps_apb.sample(cycle);
    u_ps_monitor.sample(cycle);
    u_tg_apb.sample(cycle);
    if (vec_valid && vec_ready) begin
      take = $sformatf("take %0d %0d 0x%08x", INSTANCE, cycle, APB_DATA_W'(tg_vec_data));
      tb_tg_pkg::log_line(take);
    end
    u_macro.sample(cycle);
    u_tg_monitor.sample(cycle);
  endfunction

  // Every transfer of the case must have completed by the last cycle. A
  // hang is reported here instead of by a wall-clock time-out.
  function automatic void watchdog(longint cycle);
    if (u_ps_apb.pending()) begin
      tb_ps_pkg::log_fail($sformatf(
                          "watchdog: sequencer apb from case line %0d not done by cycle %0d",
                          u_ps_apb.pending_line(),
                          cycle
                          ));
    end
    if (u_tg_apb.pending()) begin
      tb_ps_pkg::log_fail($sformatf(
                          "watchdog: timing generator apb from case line %0d not done by cycle %0d",
                          u_tg_apb.pending_line(),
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
    string  ps_log_path;
    string  tg_log_path;
    longint cycle;
    int     failures;

    // Flops that start at a random value and miss the reset edge are only
    // cleared by edge 0, so assertions are checked from cycle 0 on.
    $assertoff;
    start = 1'b0;
    u_ps_reset.power_up();
    u_tg_reset.power_up();
    tb_ps_pkg::clear_case();
    init_all();
    #1;
    u_ps_reset.power_on_reset();
    u_tg_reset.power_on_reset();

    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "tb_ps_tg_top: +case=FILE is required");
    if (!$value$plusargs("log=%s", ps_log_path)) $fatal(1, "tb_ps_tg_top: +log=FILE is required");
    if (!$value$plusargs("tglog=%s", tg_log_path)) begin
      $fatal(1, "tb_ps_tg_top: +tglog=FILE is required");
    end
    tb_ps_pkg::log_fd = $fopen(ps_log_path, "w");
    if (tb_ps_pkg::log_fd == 0) $fatal(1, "tb_ps_tg_top: cannot write %s", ps_log_path);
    tb_tg_pkg::log_fd = $fopen(tg_log_path, "w");
    if (tb_tg_pkg::log_fd == 0) $fatal(1, "tb_ps_tg_top: cannot write %s", tg_log_path);

    if (load_system_case(case_path)) begin
      tb_tg_pkg::jitter_seed(tb_tg_pkg::case_seed);
      init_all();
      for (cycle = 0; cycle <= tb_ps_pkg::case_cycles; cycle++) begin
        wait_until(EDGE0_FS + cycle * PERIOD_FS + DRIVE_AT_FS);
        if (cycle == 0) $asserton;
        drive_all(cycle);
        wait_until(EDGE0_FS + cycle * PERIOD_FS + SAMPLE_AT_FS);
        sample_all(cycle);
      end
      watchdog(tb_ps_pkg::case_cycles);
      tb_ps_pkg::log_line($sformatf("end %0d", tb_ps_pkg::case_cycles));
      tb_tg_pkg::log_line($sformatf("end %0d", tb_ps_pkg::case_cycles));
    end

    $fclose(tb_ps_pkg::log_fd);
    $fclose(tb_tg_pkg::log_fd);
    tb_ps_pkg::log_fd = 0;
    tb_tg_pkg::log_fd = 0;
    failures          = tb_ps_pkg::fail_count + tb_tg_pkg::fail_count;
    if (failures != 0) $display("tb_ps_tg_top: %0d failures", failures);
    $finish;
  end

endmodule
