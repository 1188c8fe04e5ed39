// ============================================================================
// tb_cal.sv : unit testbench of the code-density calibration
// ============================================================================

module tb_cal;
  import tmu_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned H = 16;
  localparam int unsigned FULL = 1 << H;
  localparam int unsigned TIME_BUDGET = FULL + 1000;
  localparam int unsigned GRANT_DELAY = 6;
  localparam int unsigned REC_BEATS = NUM_LINES * (CAL_BEATS + 1);
  localparam int unsigned MAX_CYCLES = 2_000_000;
  localparam real PERIOD_PS = 2777.778;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                         clk;
  logic                                         rst_ni;
  logic                                         start_i;
  logic                                         stop_i;
  logic                                         swap_i;
  logic                                         continuous_i;
  logic                                         report_i;
  logic            [TAP_NOM_W-1:0]              tap_nominal_i;
  tmu_cal_status_t                              status_o;
  logic            [   HITS_W-1:0]              hits_o;
  logic                                         done_o;
  logic                                         want_o;
  logic                                         grant_i;
  logic            [NUM_LINES-1:0][COUNT_W-1:0] dec_count_i;
  logic                                         swap_pending_o;
  logic                                         job_boundary_i;
  logic                                         lookup_idle_i;
  logic                                         lookup_valid_i;
  logic            [NUM_LINES-1:0][COUNT_W-1:0] lookup_count_i;
  logic            [NUM_LINES-1:0][ FINE_W-1:0] lookup_fine_o;
  logic                                         rec_valid_o;
  logic            [         63:0]              rec_data_o;
  logic                                         rec_last_o;
  logic                                         rec_ready_i;
  logic                                         rec_held_i;

  tmu_cal #(
      .HITS_LOG2(H)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .stop_i        (stop_i),
      .swap_i        (swap_i),
      .continuous_i  (continuous_i),
      .report_i      (report_i),
      .tap_nominal_i (tap_nominal_i),
      .status_o      (status_o),
      .hits_o        (hits_o),
      .done_o        (done_o),
      .want_o        (want_o),
      .grant_i       (grant_i),
      .dec_count_i   (dec_count_i),
      .swap_pending_o(swap_pending_o),
      .job_boundary_i(job_boundary_i),
      .lookup_idle_i (lookup_idle_i),
      .lookup_valid_i(lookup_valid_i),
      .lookup_count_i(lookup_count_i),
      .lookup_fine_o (lookup_fine_o),
      .rec_valid_o   (rec_valid_o),
      .rec_data_o    (rec_data_o),
      .rec_last_o    (rec_last_o),
      .rec_ready_i   (rec_ready_i),
      .rec_held_i    (rec_held_i)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Test bookkeeping
  // ==========================================================================
  int unsigned errors;
  int unsigned cycle;
  int unsigned phase_errors;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 30) begin
      $display("FAIL [cycle %0d] %s", cycle, msg);
    end
  endfunction

  task automatic phase_begin();
    phase_errors = errors;
  endtask

  task automatic phase_end(input string name);
    if (errors == phase_errors) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s (%0d errors)", name, errors - phase_errors);
    end
  endtask

  // ==========================================================================
  // Oscillator and word source
  // ==========================================================================
  typedef enum int {
    SRC_OSC,
    SRC_RANDOM
  } source_e;

  typedef enum int {
    BURST_SAME,
    BURST_PAIR,
    BURST_OVERRUN
  } burst_e;

  real                                      tap_end    [NUM_LINES] [NUM_TAPS+1];
  real                                      osc_phase  [NUM_LINES];
  real                                      osc_step   [NUM_LINES];
  source_e                                  source     [NUM_LINES];
  int unsigned                              rand_max   [NUM_LINES];
  int unsigned                              burst_left [NUM_LINES];
  burst_e                                   burst_kind [NUM_LINES];
  int unsigned                              burst_val  [NUM_LINES];
  int unsigned                              burst_rate;
  int unsigned                              last_value [NUM_LINES];
  int unsigned                              above_bins;

  logic        [NUM_LINES-1:0][COUNT_W-1:0] word_count;
  logic        [NUM_LINES-1:0][COUNT_W-1:0] dec_pipe   [  DEC_LAT];

  // Tap profile: nominal width, spread in thousandths of a tap, outliers
  task automatic build_profile(input int line, input real nominal, input int spread,
                               input int outlier_taps[], input real outlier_dnl[]);
    real width[NUM_TAPS];
    for (int k = 0; k < NUM_TAPS; k++) begin
      width[k] = nominal * (1.0 + real'(int'($urandom_range(2 * spread, 0)) - spread) / 1000.0);
    end
    width[0] = nominal;
    foreach (outlier_taps[i]) begin
      width[outlier_taps[i]] = nominal * (1.0 + outlier_dnl[i]);
    end
    tap_end[line][0] = 0.0;
    for (int k = 0; k < NUM_TAPS; k++) begin
      tap_end[line][k+1] = tap_end[line][k] + width[k];
    end
  endtask

  // Ones count of an edge at time t: the number of elements it has passed
  function automatic int unsigned osc_count(input int line, input real t);
    int unsigned low = 0;
    int unsigned high = NUM_TAPS;
    while (low < high) begin
      int unsigned mid = (low + high + 1) / 2;
      if (tap_end[line][mid] <= t) begin
        low = mid;
      end else begin
        high = mid - 1;
      end
    end
    return low;
  endfunction

  function automatic int unsigned next_count(input int line);
    int unsigned value;
    // Bursts repeat a bin the source has reached, so the bins above its
    // range stay empty, and overruns come only from the full random source
    if (burst_left[line] == 0 && burst_rate != 0 && ($urandom_range(burst_rate - 1, 0) == 0)) begin
      burst_left[line] = $urandom_range(24, 2);
      burst_kind[line] = burst_e'($urandom_range(2, 0));
      burst_val[line]  = bin_of(last_value[line]) & ~1;
      if (burst_kind[line] == BURST_OVERRUN
          && !(source[line] == SRC_RANDOM && rand_max[line] == NUM_TAPS)) begin
        burst_kind[line] = BURST_SAME;
      end
    end
    if (burst_left[line] != 0) begin
      burst_left[line]--;
      unique case (burst_kind[line])
        BURST_SAME: value = burst_val[line];
        BURST_PAIR: value = burst_val[line] ^ (burst_left[line] & 1);
        default:    value = (burst_left[line] & 1) ? NUM_TAPS : NUM_TAPS - 1;
      endcase
      return value;
    end
    if (source[line] == SRC_OSC) begin
      osc_phase[line] += osc_step[line];
      if (osc_phase[line] >= 1.0) begin
        osc_phase[line] -= 1.0;
      end
      value = osc_count(line, osc_phase[line] * PERIOD_PS);
    end else begin
      value = $urandom_range(rand_max[line], 0);
    end
    last_value[line] = value;
    return value;
  endfunction

  // Word of cycle c reaches the calibration unit in cycle c + DEC_LAT
  always @(posedge clk) begin
    for (int line = 0; line < NUM_LINES; line++) begin
      word_count[line] <= COUNT_W'(next_count(line));
    end
    dec_pipe[0] <= word_count;
    for (int stage = 1; stage < DEC_LAT; stage++) begin
      dec_pipe[stage] <= dec_pipe[stage-1];
    end
  end

  assign dec_count_i = dec_pipe[DEC_LAT-1];

  // ==========================================================================
  // Sequencer, assembler and stream models
  // ==========================================================================
  logic        job_active;
  logic        hold_busy;
  int unsigned want_cycles;
  int unsigned lookup_mode;
  int unsigned sweep_count;
  bit          ready_random;

  // Grant after GRANT_DELAY cycles of want with no job, registered
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_i     <= 1'b0;
      want_cycles <= 0;
    end else begin
      if (want_o && !job_active) begin
        want_cycles <= want_cycles + 1;
      end else begin
        want_cycles <= 0;
      end
      grant_i <= want_o && !job_active && (want_cycles >= GRANT_DELAY - 1);
    end
  end

  assign job_boundary_i = !job_active;
  assign lookup_idle_i  = !hold_busy;

  // Lookups: off, random every cycle, or a sweep of every count
  always @(posedge clk) begin
    lookup_valid_i <= 1'b0;
    if (lookup_mode == 1) begin
      lookup_valid_i <= 1'b1;
      for (int line = 0; line < NUM_LINES; line++) begin
        lookup_count_i[line] <= COUNT_W'($urandom_range(NUM_TAPS, 0));
      end
    end else if (lookup_mode == 2) begin
      lookup_valid_i <= 1'b1;
      for (int line = 0; line < NUM_LINES; line++) begin
        lookup_count_i[line] <= COUNT_W'((sweep_count + 97 * line) % (NUM_TAPS + 1));
      end
      if (sweep_count == NUM_TAPS) begin
        lookup_mode = 0;
        sweep_count = 0;
      end else begin
        sweep_count++;
      end
    end
    rec_ready_i <= ready_random ? ($urandom_range(2, 0) != 0) : 1'b1;
  end

  // Output buffer of the stream. Every beat taken enters it, and it sends
  // one beat a cycle unless the drain is stalled or, with random
  // backpressure, at random. The held flag is registered as in the design.
  int unsigned buffer_beats;
  bit          drain_stall;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_beats <= 0;
      rec_held_i   <= 1'b0;
    end else begin
      int unsigned next;
      next = buffer_beats;
      if (rec_valid_o && rec_ready_i) begin
        next++;
      end
      if ((buffer_beats != 0) && !drain_stall && (!ready_random || ($urandom_range(3, 0) != 0)))
      begin
        next--;
      end
      buffer_beats <= next;
      rec_held_i   <= (next != 0);
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================
  int unsigned        ref_hist        [NUM_LINES] [ NUM_TAPS];
  int unsigned        cal_hist        [NUM_LINES] [ NUM_TAPS];
  int unsigned        cal_center      [NUM_LINES] [ NUM_TAPS];
  int unsigned        bank_table      [        2] [NUM_LINES] [NUM_TAPS];
  bit                 bank_valid      [        2];
  bit                 ref_active;
  bit                 ref_pending;
  bit                 ref_collecting;
  bit                 ref_waiting;
  int unsigned        ref_hits;
  bit                 report_expected;
  bit                 measure_time;
  int unsigned        start_cycle;
  int unsigned        done_count;
  int unsigned        swap_count;
  int unsigned        swap_mark;
  int unsigned        clear_left;
  int unsigned        last_duration;
  int unsigned        done_mark;

  // Lookup expectations, two cycles deep
  bit                 exp_valid       [        2];
  int unsigned        exp_fine        [        2] [NUM_LINES];

  // Record tracking
  int unsigned        rec_beat;
  int unsigned        rec_line;
  int unsigned        rec_total;
  bit                 rec_prev_stall;
  logic        [63:0] rec_prev_data;
  logic               rec_prev_last;

  function automatic int unsigned bin_of(input int unsigned count);
    return (count >= NUM_TAPS) ? NUM_TAPS - 1 : count;
  endfunction

  function automatic int unsigned linear_center(input int unsigned bin, input int unsigned tap);
    longint unsigned product = longint'(2 * bin + 1) * longint'(tap);
    return int'((product + 256) >> 9);
  endfunction

  // Centers from the completed histogram, with the highest hit bin found
  // by an explicit search
  function automatic void compute_centers();
    for (int line = 0; line < NUM_LINES; line++) begin
      int              highest = -1;
      longint unsigned sum = 0;
      longint unsigned center0 = 0;
      for (int k = 0; k < NUM_TAPS; k++) begin
        if (ref_hist[line][k] != 0) begin
          highest = k;
        end
      end
      above_bins += NUM_TAPS - 1 - highest;
      for (int k = 0; k < NUM_TAPS; k++) begin
        longint unsigned hits = ref_hist[line][k];
        longint unsigned center;
        if (k <= highest) begin
          center = (2 * sum + hits + (longint'(1) << (H - 16))) >> (H - 15);
        end else begin
          center = 65536 + center0;
        end
        if (k == 0) begin
          center0 = center;
        end
        cal_hist[line][k]   = int'(hits);
        cal_center[line][k] = int'(center);
        sum += hits;
      end
    end
  endfunction

  function automatic void clear_ref_hist();
    for (int line = 0; line < NUM_LINES; line++) begin
      for (int k = 0; k < NUM_TAPS; k++) begin
        ref_hist[line][k] = 0;
      end
    end
  endfunction

  function automatic void begin_collection();
    clear_ref_hist();
    ref_collecting = 1'b1;
    ref_hits       = 0;
    rec_total      = 0;
    start_cycle    = cycle;
  endfunction

  function automatic int unsigned expected_fine(input int line, input int unsigned count);
    int unsigned bin = bin_of(count);
    if (bank_valid[ref_active]) begin
      return bank_table[ref_active][line][bin];
    end
    return linear_center(bin, tap_nominal_i);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end

    if (!rst_ni) begin
      ref_collecting = 1'b0;
      ref_waiting    = 1'b0;
      ref_hits       = 0;
      clear_left     = 128;
      ref_active     = 1'b0;
      ref_pending    = 1'b0;
      bank_valid[0]  = 1'b0;
      bank_valid[1]  = 1'b0;
      exp_valid[0]   = 1'b0;
      exp_valid[1]   = 1'b0;
      rec_beat       = 0;
      rec_line       = 0;
      rec_total      = 0;
      rec_prev_stall = 1'b0;
    end else begin

      // Status
      if (status_o.paused != (status_o.collecting && !grant_i)) begin
        fail("paused is not collecting without grant");
      end
      if (status_o.collecting != want_o) begin
        fail("collecting differs from want");
      end
      if (want_o && (!ref_collecting || clear_left != 0)) begin
        fail("want without a collection");
      end
      if (status_o.swap_pending != swap_pending_o) begin
        fail("status swap_pending differs from the port");
      end
      if (status_o.table_valid != bank_valid[ref_active]) begin
        fail($sformatf("table_valid %0d, expected %0d", status_o.table_valid, bank_valid[ref_active]
             ));
      end
      if (hits_o != HITS_W'(ref_hits)) begin
        fail($sformatf("hits_o %0d, expected %0d", hits_o, ref_hits));
      end
      if (swap_pending_o != (ref_pending || done_o)) begin
        fail($sformatf("swap_pending %0d, expected %0d", swap_pending_o, ref_pending || done_o));
      end

      // Lookups issued two cycles ago
      if (exp_valid[1]) begin
        for (int line = 0; line < NUM_LINES; line++) begin
          if (lookup_fine_o[line] != FINE_W'(exp_fine[1][line])) begin
            fail($sformatf(
                 "lookup line %0d: %0d, expected %0d", line, lookup_fine_o[line], exp_fine[1][line]
                 ));
          end
        end
      end
      exp_valid[1] = exp_valid[0];
      exp_fine[1]  = exp_fine[0];
      exp_valid[0] = lookup_valid_i;
      if (lookup_valid_i) begin
        for (int line = 0; line < NUM_LINES; line++) begin
          exp_fine[0][line] = expected_fine(line, lookup_count_i[line]);
        end
      end

      // Records
      if (rec_prev_stall && (!rec_valid_o || rec_data_o != rec_prev_data
                             || rec_last_o != rec_prev_last)) begin
        fail("record beat changed while stalled");
      end
      if (rec_valid_o && !report_expected) begin
        fail("record without reporting");
      end
      if (rec_valid_o && rec_ready_i) begin
        rec_total++;
        if (rec_beat == 0) begin
          tmu_rec_hdr_t header;
          header = rec_data_o;
          if (header.rtype != REC_CAL || header.mode != 4'(rec_line) || header.tag != '0
              || header.rep != '0 || header.beats != 9'(CAL_BEATS) || header.code != ERR_NONE
              || header.edge_idx != '0 || header.flags != '0 || header.reserved != '0) begin
            fail($sformatf("header of line %0d: %016h", rec_line, rec_data_o));
          end
          if (rec_last_o) begin
            fail("last on a header");
          end
        end else begin
          int unsigned k;
          k = rec_beat - 1;
          if (rec_data_o[63:56] != 8'(k) || rec_data_o[55:32] != 24'(cal_hist[rec_line][k])
              || rec_data_o[31:18] != '0 || rec_data_o[17:0] != 18'(cal_center[rec_line][k])
              || rec_last_o != (k == NUM_TAPS - 1)) begin
            fail($sformatf(
                 "line %0d bin %0d: %016h last %0d, expected hits %0d center %0d",
                 rec_line,
                 k,
                 rec_data_o,
                 rec_last_o,
                 cal_hist[rec_line][k],
                 cal_center[rec_line][k]
                 ));
          end
        end
        if (rec_beat == CAL_BEATS) begin
          rec_beat = 0;
          rec_line = (rec_line + 1) % NUM_LINES;
        end else begin
          rec_beat++;
        end
      end
      rec_prev_stall = rec_valid_o && !rec_ready_i;
      rec_prev_data  = rec_data_o;
      rec_prev_last  = rec_last_o;

      // Commands of this cycle take effect in the next one
      if (stop_i && !ref_waiting) begin
        ref_collecting = 1'b0;
        ref_hits       = 0;
      end
      if (stop_i && !ref_waiting) begin
        clear_left = 128;
      end

      // Hits, none while the histograms are cleared
      if (clear_left != 0) begin
        clear_left--;
      end else if (ref_collecting && grant_i) begin
        for (int line = 0; line < NUM_LINES; line++) begin
          ref_hist[line][bin_of(word_count[line])]++;
        end
        ref_hits++;
        if (ref_hits == FULL) begin
          ref_collecting = 1'b0;
          ref_waiting    = 1'b1;
          compute_centers();
          bank_valid[!ref_active] = 1'b0;
        end
      end

      if (start_i && !ref_collecting && !ref_waiting) begin
        begin_collection();
      end

      if (swap_i && bank_valid[!ref_active] && !ref_waiting) begin
        ref_pending = 1'b1;
      end

      // End of calibration
      if (done_o) begin
        if (!ref_waiting) begin
          fail("done without a finished collection");
        end
        if (rec_total != (report_expected ? REC_BEATS : 0)) begin
          fail($sformatf(
               "%0d record beats before done, expected %0d",
               rec_total,
               report_expected ? REC_BEATS : 0
               ));
        end
        if (buffer_beats != 0) begin
          fail($sformatf("done with %0d record beats still in the stream buffer", buffer_beats));
        end
        last_duration = cycle - start_cycle;
        if (measure_time && last_duration > TIME_BUDGET) begin
          fail($sformatf("calibration took %0d clocks, budget %0d", last_duration, TIME_BUDGET));
        end
        ref_waiting = 1'b0;
        for (int line = 0; line < NUM_LINES; line++) begin
          for (int k = 0; k < NUM_TAPS; k++) begin
            bank_table[!ref_active][line][k] = cal_center[line][k];
          end
        end
        bank_valid[!ref_active] = 1'b1;
        ref_pending = 1'b1;
        done_count++;
      end

      // Swap at a job boundary with no lookup in flight
      if (swap_pending_o && job_boundary_i && lookup_idle_i) begin
        ref_active  = !ref_active;
        ref_pending = 1'b0;
        swap_count++;
        if (continuous_i && !ref_collecting && !ref_waiting) begin
          begin_collection();
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  task automatic tick(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_ni      = 1'b0;
    start_i     = 1'b0;
    stop_i      = 1'b0;
    swap_i      = 1'b0;
    job_active  = 1'b0;
    hold_busy   = 1'b0;
    lookup_mode = 0;
    sweep_count = 0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
  endtask

  task automatic cmd_start();
    @(posedge clk);
    start_i <= 1'b1;
    @(posedge clk);
    start_i <= 1'b0;
  endtask

  task automatic cmd_stop(input bit with_start);
    @(posedge clk);
    stop_i  <= 1'b1;
    start_i <= with_start;
    @(posedge clk);
    stop_i  <= 1'b0;
    start_i <= 1'b0;
  endtask

  task automatic cmd_swap();
    swap_mark = swap_count;
    @(posedge clk);
    swap_i <= 1'b1;
    @(posedge clk);
    swap_i <= 1'b0;
  endtask

  task automatic wait_done(input int unsigned limit);
    int unsigned seen = done_count;
    int unsigned waited = 0;
    swap_mark = swap_count;
    while (done_count == seen) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail("calibration did not finish");
        return;
      end
    end
  endtask

  task automatic wait_swap(input int unsigned limit);
    int unsigned waited = 0;
    while (swap_count == swap_mark) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail("swap did not happen");
        return;
      end
    end
  endtask

  task automatic sweep();
    @(negedge clk);
    lookup_mode = 2;
    sweep_count = 0;
    while (lookup_mode == 2) begin
      @(posedge clk);
    end
    tick(4);
  endtask

  task automatic set_sources(input int variant);
    int  outlier_taps_a[] = '{40, 90, 150, 200};
    real outlier_dnl_a [] = '{4.7, 3.5, -0.8, 2.0};
    int  outlier_taps_b[] = '{17, 120};
    real outlier_dnl_b [] = '{-0.8, 1.5};
    if (variant == 0) begin
      build_profile(0, 11.0, 300, outlier_taps_a, outlier_dnl_a);
      build_profile(1, 10.86, 200, outlier_taps_b, outlier_dnl_b);
      source[2]   = SRC_RANDOM;
      rand_max[2] = NUM_TAPS;
    end else begin
      build_profile(0, 10.86, 200, outlier_taps_b, outlier_dnl_b);
      build_profile(1, 11.0, 300, outlier_taps_a, outlier_dnl_a);
      source[2]   = SRC_RANDOM;
      rand_max[2] = 200;
    end
    source[0]   = SRC_OSC;
    source[1]   = SRC_OSC;
    osc_step[0] = 0.6180339887498949;
    osc_step[1] = 0.4142135623730951;
    osc_step[2] = 0.7320508075688772;
  endtask

  task automatic check_reset_state();
    if (status_o != '0 || swap_pending_o || want_o || done_o || rec_valid_o || hits_o != '0) begin
      fail($sformatf("state after reset: status %05b", status_o));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  initial begin
    void'($urandom(32'd20_260_123));
    rst_ni          = 1'b0;
    start_i         = 1'b0;
    stop_i          = 1'b0;
    swap_i          = 1'b0;
    continuous_i    = 1'b0;
    report_i        = 1'b1;
    tap_nominal_i   = TAP_NOMINAL_RESET;
    job_active      = 1'b0;
    hold_busy       = 1'b0;
    lookup_mode     = 0;
    sweep_count     = 0;
    ready_random    = 1'b0;
    drain_stall     = 1'b0;
    report_expected = 1'b1;
    measure_time    = 1'b0;
    burst_rate      = 48;
    above_bins      = 0;
    for (int line = 0; line < NUM_LINES; line++) begin
      osc_phase[line]  = real'($urandom_range(999, 0)) / 1000.0;
      burst_left[line] = 0;
      burst_kind[line] = BURST_SAME;
      burst_val[line]  = 0;
      last_value[line] = 0;
    end
    set_sources(0);

    // ------------------------------------------------------------------------
    // Linear table, start during the clear after reset, report, swap
    // ------------------------------------------------------------------------
    phase_begin();
    do_reset();
    check_reset_state();
    cmd_start();
    sweep();
    wait_done(TIME_BUDGET + 400);
    wait_swap(20);
    sweep();
    phase_end("start in the first cycle after reset, linear lookups, records, swap");

    // ------------------------------------------------------------------------
    // Time budget without reporting, lookups every cycle during the pass
    // ------------------------------------------------------------------------
    phase_begin();
    set_sources(1);
    report_i        = 1'b0;
    report_expected = 1'b0;
    measure_time    = 1'b1;
    cmd_start();
    wait (ref_waiting);
    job_active <= 1'b1;
    @(negedge clk);
    hold_busy   = 1'b1;
    lookup_mode = 1;
    wait_done(2000);
    $display("INFO parallel calibration took %0d clocks (budget %0d)", last_duration, TIME_BUDGET);
    tick(64);
    if (!swap_pending_o) begin
      fail("swap not pending while lookups are in flight");
    end
    @(negedge clk);
    lookup_mode = 0;
    tick(2);
    @(negedge clk);
    hold_busy = 1'b0;
    tick(50);
    if (!swap_pending_o) begin
      fail("swap not pending during the job");
    end
    job_active <= 1'b0;
    wait_swap(20);
    sweep();
    measure_time = 1'b0;
    phase_end("time budget without reporting, swap held by a job and by lookups in flight");

    // ------------------------------------------------------------------------
    // Time budget with reporting
    // ------------------------------------------------------------------------
    phase_begin();
    set_sources(0);
    report_i        = 1'b1;
    report_expected = 1'b1;
    measure_time    = 1'b1;
    cmd_start();

    // A swap request while the standby table is being written is ignored
    wait (rec_total > 100);
    cmd_swap();
    wait_done(TIME_BUDGET + 200);
    $display("INFO reported calibration took %0d clocks (budget %0d)", last_duration, TIME_BUDGET);
    wait_swap(20);
    sweep();
    measure_time = 1'b0;
    phase_end("time budget with reporting, swap request during the pass");

    // ------------------------------------------------------------------------
    // Pass held while the stream buffer holds the last record beats
    // ------------------------------------------------------------------------
    phase_begin();
    set_sources(1);
    cmd_start();
    wait (ref_waiting);
    wait (rec_total >= REC_BEATS - 10);
    drain_stall = 1'b1;
    done_mark   = done_count;
    wait (rec_total == REC_BEATS);
    tick(300);
    if (done_count != done_mark || !status_o.pass || swap_pending_o || (buffer_beats == 0)) begin
      fail($sformatf(
           "pass not held by %0d beats in the stream buffer: status %05b, %0d done",
           buffer_beats,
           status_o,
           done_count - done_mark
           ));
    end
    drain_stall = 1'b0;
    wait_done(100);
    wait_swap(20);
    sweep();
    phase_end("pass held until the stream buffer has sent the last record beat");

    // ------------------------------------------------------------------------
    // Pauses by jobs, stream backpressure, swap waiting for the job end
    // ------------------------------------------------------------------------
    phase_begin();
    set_sources(1);
    ready_random = 1'b1;
    burst_rate   = 16;
    cmd_start();
    while (ref_collecting && ref_hits < FULL - 4000) begin
      tick($urandom_range(3000, 300));
      job_active <= 1'b1;
      tick($urandom_range(1500, 100));
      job_active <= 1'b0;
    end
    // A pass that ends during a job leaves the swap pending until the job end
    wait (ref_waiting);
    job_active <= 1'b1;
    wait_done(4000);
    @(negedge clk);
    lookup_mode = 1;
    tick(300);
    if (!swap_pending_o) begin
      fail("swap not pending during the job");
    end
    @(negedge clk);
    lookup_mode = 0;
    tick(2);
    job_active <= 1'b0;
    wait_swap(20);
    sweep();

    // Swap request in the middle of a job returns the previous table
    job_active <= 1'b1;
    tick(10);
    cmd_swap();
    @(negedge clk);
    lookup_mode = 1;
    tick(200);
    if (!swap_pending_o) begin
      fail("requested swap not pending during the job");
    end
    @(negedge clk);
    lookup_mode = 0;
    tick(2);
    job_active <= 1'b0;
    wait_swap(20);
    sweep();
    cmd_swap();
    wait_swap(20);
    sweep();
    ready_random = 1'b0;
    burst_rate   = 48;
    phase_end("pause and resume, backpressure, swap held by a job, swap requested mid-job");

    // ------------------------------------------------------------------------
    // Stop in mid-collection, start during the clear, stop with start
    // ------------------------------------------------------------------------
    phase_begin();
    set_sources(0);
    cmd_start();
    wait (ref_hits > 5000);
    cmd_stop(1'b0);
    tick(2);
    if (status_o.collecting || hits_o != '0) begin
      fail("collection still running after stop");
    end
    tick(50);
    cmd_start();
    wait (ref_hits > 3000);
    cmd_stop(1'b1);
    wait_done(TIME_BUDGET + 400);
    wait_swap(20);
    sweep();
    phase_end("stop mid-collection, restart");

    // ------------------------------------------------------------------------
    // Swap request between the last hit and the pass
    // ------------------------------------------------------------------------
    phase_begin();
    set_sources(1);
    cmd_start();
    wait (ref_waiting);
    cmd_swap();
    wait_done(TIME_BUDGET + 400);
    wait_swap(20);
    sweep();
    phase_end("swap request between the last hit and the pass");

    // ------------------------------------------------------------------------
    // Reset in mid-collection
    // ------------------------------------------------------------------------
    phase_begin();
    set_sources(1);
    cmd_start();
    wait (ref_hits > 30000);
    do_reset();
    check_reset_state();
    tap_nominal_i = 18'd65_000;

    // With no calibrated standby table a swap request is ignored
    cmd_swap();
    sweep();
    cmd_start();
    wait_done(TIME_BUDGET + 400);
    wait_swap(20);
    sweep();
    phase_end("reset mid-collection, swap request with no standby table");

    // ------------------------------------------------------------------------
    // Reset in mid-pass while the record is stalled
    // ------------------------------------------------------------------------
    phase_begin();
    set_sources(0);
    ready_random = 1'b1;
    cmd_start();
    wait (ref_waiting);
    wait (rec_total > 300);
    do_reset();
    check_reset_state();
    ready_random = 1'b0;
    sweep();
    tick(140);
    cmd_start();
    wait_done(TIME_BUDGET + 400);
    wait_swap(20);
    sweep();
    phase_end("reset mid-pass");

    // ------------------------------------------------------------------------
    // Continuous mode
    // ------------------------------------------------------------------------
    phase_begin();
    continuous_i = 1'b1;
    set_sources(1);
    cmd_start();
    wait_done(TIME_BUDGET + 200);
    wait_swap(20);
    tick(2);
    if (!status_o.collecting) begin
      fail("no new collection after the swap in continuous mode");
    end
    set_sources(0);
    wait (ref_waiting);
    @(negedge clk);
    hold_busy = 1'b1;
    wait_done(2000);
    @(negedge clk);
    continuous_i = 1'b0;
    hold_busy    = 1'b0;
    wait_swap(20);
    sweep();
    tick(100);
    if (status_o.collecting || status_o.pass) begin
      fail("collection restarted with continuous mode off");
    end
    phase_end("continuous mode");

    // ------------------------------------------------------------------------
    // Summary
    // ------------------------------------------------------------------------
    tick(10);
    $display("INFO %0d calibrations, %0d swaps, %0d cycles", done_count, swap_count, cycle);
    $display("INFO %0d bins above the highest hit bin", above_bins);
    if (above_bins == 0) begin
      fail("no calibration had empty bins above its highest hit bin");
    end
    if (errors != 0) begin
      $display("FAIL tb_cal: %0d errors", errors);
      $fatal(1, "tb_cal failed");
    end
    $display("PASS tb_cal");
    $finish;
  end

endmodule
