// ============================================================================
// tb_assembler.sv : self-checking testbench of the interval assembler
// ============================================================================

`timescale 1ns / 1ps

module tb_assembler;
  import tmu_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  localparam int unsigned COARSE_W = 16;
  localparam int unsigned SEED = 1;
  localparam longint HALF_FINE = 32768;
  localparam longint FREQ_SCALE = 64'd1_000_000_000_000_000;

  typedef logic signed [127:0] wide_t;

  // ==========================================================================
  // Clock, reset and device under test
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                                       meas_valid;
  tmu_meas_t                                  meas;
  logic                                       credit_return;
  logic        [PERIOD_FS_W-1:0]              period_fs;
  logic                                       lookup_valid;
  logic        [  NUM_LINES-1:0][COUNT_W-1:0] lookup_count;
  logic        [  NUM_LINES-1:0][ FINE_W-1:0] lookup_fine;
  logic                                       lookup_idle;
  logic                                       result_valid;
  tmu_result_t                                result;
  logic                                       result_ready;

  tmu_assembler #(
      .COARSE_W(COARSE_W)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .meas_valid_i   (meas_valid),
      .meas_i         (meas),
      .credit_return_o(credit_return),
      .period_fs_i    (period_fs),
      .lookup_valid_o (lookup_valid),
      .lookup_count_o (lookup_count),
      .lookup_fine_i  (lookup_fine),
      .lookup_idle_o  (lookup_idle),
      .result_valid_o (result_valid),
      .result_o       (result),
      .result_ready_i (result_ready)
  );

  // ==========================================================================
  // Fine lookup model
  // ==========================================================================
  // Returns the table entry LOOKUP_LAT cycles after a lookup and noise in
  // every other cycle, so a misaligned read shows up as a wrong value.
  logic [   FINE_W-1:0]              fine_table    [NUM_LINES][NUM_TAPS+1];
  logic                              look_valid_d1;
  logic                              look_valid_d2;
  logic [NUM_LINES-1:0][COUNT_W-1:0] look_count_d1;
  logic [NUM_LINES-1:0][COUNT_W-1:0] look_count_d2;
  logic [NUM_LINES-1:0][ FINE_W-1:0] look_noise;

  always @(posedge clk) begin
    look_valid_d1 <= lookup_valid;
    look_count_d1 <= lookup_count;
    look_valid_d2 <= look_valid_d1;
    look_count_d2 <= look_count_d1;
    for (int line = 0; line < NUM_LINES; line++) begin
      look_noise[line] <= FINE_W'($urandom);
    end
  end

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      lookup_fine[line] = look_valid_d2 ? fine_table[line][look_count_d2[line]] : look_noise[line];
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================
  typedef struct {
    tmu_result_t result;
    bit          value_known;
    tmu_meas_t   token;
  } expect_t;

  function automatic longint ref_coarse(input tmu_edge_t edge_in, input logic [FINE_W-1:0] fine,
                                        output bit err, output bit offset_legal);
    longint offset;
    longint slip;
    offset       = longint'((edge_in.stamp_main - edge_in.stamp_ps) & ((1 << COARSE_W) - 1));
    offset_legal = (offset <= 1);
    err          = !edge_in.pair_ok || !offset_legal;
    if (fine < 18'd32768) begin
      slip = offset;
    end else if (fine >= 18'd57344) begin
      slip = offset - 1;
    end else begin
      slip = 0;
    end
    return longint'(edge_in.span) - slip;
  endfunction

  // Rounds p / 2^16 to nearest with ties away from zero.
  function automatic wide_t round_fine(input wide_t p);
    if (p >= 0) begin
      return (p + HALF_FINE) / 65536;
    end else begin
      return -((-p + HALF_FINE) / 65536);
    end
  endfunction

  function automatic expect_t reference(input tmu_meas_t token, input logic [31:0] period);
    expect_t expected;
    longint  coarse   [NUM_LINES];
    bit      err      [NUM_LINES];
    bit      legal    [NUM_LINES];
    longint  fine     [NUM_LINES];
    bit      ratio;
    int      lines;
    longint  count;
    longint  interval;
    wide_t   fs       [        3];
    bit      fs_bad   [        3];
    wide_t   num;
    wide_t   den;
    wide_t   quot;
    wide_t   limit;

    expected.result.end_of_job = token.end_of_job;
    expected.result.mode       = token.mode;
    expected.result.report     = token.report;
    expected.result.hist_shift = token.hist_shift;
    expected.result.tag        = token.tag;
    expected.result.rep        = token.rep;
    expected.result.flags      = token.flags;
    expected.result.value      = '0;
    expected.result.high_fs    = '0;
    expected.result.period_fs  = '0;
    expected.result.end_code   = token.end_code;
    expected.result.end_edge   = token.end_edge;
    expected.result.retries    = token.retries;
    expected.value_known       = 1'b1;
    expected.token             = token;
    if (token.end_of_job) begin
      return expected;
    end

    ratio = (token.mode == MODE_DUTY) || (token.mode == MODE_FREQ);
    lines = ratio ? 3 : 2;
    limit = wide_t'(1) <<< 47;

    for (int line = 0; line < lines; line++) begin
      fine[line]   = longint'(fine_table[line][(token.edges[line].count > 256) ? 256 :
                                                 token.edges[line].count]);
      coarse[line] = ref_coarse(token.edges[line], FINE_W'(fine[line]), err[line], legal[line]);
      // The count of an edge with a coarse error or a saturated span is the
      // arbiter's own choice, and such a measurement is flagged anyway.
      if (err[line]) begin
        expected.result.flags.coarse = 1'b1;
        expected.value_known         = 1'b0;
      end
      if (token.edges[line].span == SPAN_W'((1 << (COARSE_W + 1)) - 1)) begin
        expected.result.flags.range = 1'b1;
        expected.value_known        = 1'b0;
      end
      if (token.edges[line].nonmono || token.edges[line].overrun) begin
        expected.result.flags.code = 1'b1;
      end
    end

    for (int stop = 1; stop < lines; stop++) begin
      count = coarse[stop] - coarse[0];
      if ((count >= (longint'(1) << COARSE_W)) || (count <= -(longint'(1) << COARSE_W))) begin
        expected.result.flags.range = 1'b1;
      end
      interval = count * 65536 + fine[0] - fine[stop];
      interval = (interval <<< 22) >>> 22;
      fs[stop] = round_fine(wide_t'(interval) * wide_t'({1'b0, period}));
      fs_bad[stop] = (fs[stop] >= limit) || (fs[stop] < -limit);
      if (fs_bad[stop]) begin
        expected.result.flags.range = 1'b1;
        fs[stop] = 0;
      end
    end

    if (!ratio) begin
      expected.result.value = VALUE_W'(fs[1]);
      return expected;
    end

    expected.result.high_fs   = FS_W'(fs[1]);
    expected.result.period_fs = FS_W'(fs[2]);
    if (expected.result.flags.range || (fs[2] <= 0) || (fs[1] < 0)) begin
      expected.result.flags.range = 1'b1;
      return expected;
    end
    num  = (token.mode == MODE_FREQ) ? wide_t'(FREQ_SCALE) * 65536 : fs[1] * 65536;
    den  = fs[2];
    quot = (2 * num + den) / (2 * den);
    if (quot >= limit) begin
      expected.result.flags.range = 1'b1;
    end else begin
      expected.result.value = VALUE_W'(quot);
    end
    return expected;
  endfunction

  // ==========================================================================
  // Token generation
  // ==========================================================================
  function automatic logic [SPAN_W-1:0] pick_span(input logic [SPAN_W-1:0] base);
    int unsigned choice;
    longint      span;
    choice = $urandom_range(99);
    if (choice < 60) begin
      span = longint'(base) + $urandom_range(40);
    end else if (choice < 80) begin
      span = longint'(base) + $urandom_range((1 << COARSE_W) - 1);
    end else if (choice < 90) begin
      span = longint'(base) + (longint'(1) << COARSE_W) - 2 + $urandom_range(3);
    end else if (choice < 95) begin
      span = (longint'(1) << (COARSE_W + 1)) - 1;
    end else begin
      span = $urandom_range(40);
    end
    if (span > (longint'(1) << (COARSE_W + 1)) - 1) begin
      span = (longint'(1) << (COARSE_W + 1)) - 1;
    end
    return SPAN_W'(span);
  endfunction

  function automatic tmu_edge_t make_edge(input logic [SPAN_W-1:0] span);
    tmu_edge_t   edge_out;
    int unsigned choice;
    int unsigned offset;
    choice = $urandom_range(99);
    if (choice < 5) begin
      edge_out.count = COUNT_W'(256);
    end else if (choice < 10) begin
      edge_out.count = '0;
    end else begin
      edge_out.count = COUNT_W'($urandom_range(255));
    end
    edge_out.nonmono    = ($urandom_range(99) < 3);
    edge_out.overrun    = ($urandom_range(99) < 3);
    edge_out.span       = span;
    edge_out.stamp_main = STAMP_W'($urandom_range((1 << COARSE_W) - 1));
    choice              = $urandom_range(99);
    offset              = (choice < 48) ? 0 : (choice < 96) ? 1 : (choice < 98) ? 2 : $urandom;
    edge_out.stamp_ps   = STAMP_W'((edge_out.stamp_main - offset) & ((1 << COARSE_W) - 1));
    edge_out.pair_ok    = ($urandom_range(99) >= 3);
    return edge_out;
  endfunction

  function automatic tmu_meas_t make_token(input int mode_pick, input bit end_token);
    tmu_meas_t token;
    token            = '0;
    token.end_of_job = end_token;
    token.mode       = tmu_mode_e'((mode_pick < 0) ? $urandom_range(6) : mode_pick);
    token.report     = $urandom_range(1);
    token.hist_shift = HIST_SHIFT_W'($urandom);
    token.tag        = TAG_W'($urandom);
    token.rep        = REPS_W'($urandom);
    token.flags      = ($urandom_range(99) < 10) ? tmu_meas_flags_t'($urandom) : '0;
    if (end_token) begin
      token.end_code = tmu_err_e'($urandom_range(3) == 0 ? 0 : $urandom_range(11));
      token.end_edge = LINE_IDX_W'($urandom);
      token.retries  = ($urandom_range(3) == 0) ? REPS_W'(65535) : REPS_W'($urandom);
      return token;
    end
    token.edge_valid = mode_is_ratio(token.mode) ? 3'b111 : 3'b011;
    token.edges[0] = make_edge(($urandom_range(9) == 0) ? pick_span(0) : '0);
    token.edges[1] = make_edge(pick_span(token.edges[0].span));
    token.edges[2] = make_edge(($urandom_range(9) == 0) ? SPAN_W'($urandom_range(40)) :
                               pick_span(token.edges[1].span));
    return token;
  endfunction

  // A repeating interval shaped like the throughput waveform.
  function automatic tmu_meas_t make_steady_token(input tmu_mode_e mode);
    tmu_meas_t token;
    token       = make_token(int'(mode), 1'b0);
    token.flags = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      token.edges[line].nonmono  = 1'b0;
      token.edges[line].overrun  = 1'b0;
      token.edges[line].pair_ok  = 1'b1;
      token.edges[line].stamp_ps = token.edges[line].stamp_main;
    end
    token.edges[0].span = '0;
    token.edges[1].span = SPAN_W'(6 + $urandom_range(1));
    token.edges[2].span = SPAN_W'(18);
    return token;
  endfunction

  // Exact ties at both rounding points. Entries 5 and 0 of every line hold
  // fine times 1 and 0, entry 2 holds a half clock.
  function automatic tmu_meas_t make_tie_token(input tmu_mode_e mode, input int count_start,
                                               input int count_stop, input int span_stop,
                                               input int span_period);
    tmu_meas_t token;
    token = make_steady_token(mode);
    token.edges[0].count = COUNT_W'(count_start);
    token.edges[1].count = COUNT_W'(count_stop);
    token.edges[2].count = COUNT_W'(count_start);
    token.edges[1].span = SPAN_W'(span_stop);
    token.edges[2].span = SPAN_W'(span_period);
    return token;
  endfunction

  // ==========================================================================
  // Sequencer model with credits
  // ==========================================================================
  tmu_meas_t       pending           [$];
  expect_t         expected          [$];
  int              credits;
  int              sent;
  int              returned;
  int              gap_max;
  int              fixed_interval;
  longint          cycle;
  longint          next_due;
  int              stalls;
  int              ready_percent;
  int              errors;
  int              checked;
  int              values_checked;
  int              ratios_checked;
  int              lookups_in_flight;
  logic      [1:0] lookup_history;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // The driver also owns the reset, so that it can present a token in the
  // very cycle in which reset ends.
  int reset_cycles;

  task automatic send_head();
    meas_valid <= 1'b1;
    meas       <= pending[0];
    expected.push_back(reference(pending[0], period_fs));
    void'(pending.pop_front());
    if (fixed_interval != 0) begin
      next_due = next_due + fixed_interval;
    end else begin
      next_due = cycle + 1 + $urandom_range(gap_max);
    end
  endtask

  always @(posedge clk) begin
    if (reset_cycles > 0) begin
      reset_cycles--;
      rst_n      <= (reset_cycles == 0);
      meas_valid <= 1'b0;
      credits  = ASM_SLOTS;
      sent     = 0;
      returned = 0;
      if (!rst_n) begin
        expected.delete();
      end
      if ((reset_cycles == 0) && (pending.size() != 0)) begin
        send_head();
      end
    end else begin
      // Lookup idle must be low while a token waits or a lookup is in flight.
      if (lookup_idle && (lookup_valid || (|lookup_history) || meas_valid
                          || (sent != returned + int'(credit_return)))) begin
        $display("FAIL lookup_idle high with work pending at cycle %0d", cycle);
        errors++;
      end
      if (credit_return) begin
        credits++;
        returned++;
      end
      if (meas_valid) begin
        credits--;
        sent++;
      end
      if (credits > ASM_SLOTS || credits < 0) begin
        $display("FAIL credit count %0d out of range", credits);
        errors++;
      end
      meas_valid <= 1'b0;
      if ((pending.size() != 0) && (cycle >= next_due)) begin
        if (credits > 0) begin
          send_head();
        end else if (fixed_interval != 0) begin
          stalls++;
        end
      end
    end
  end

  always @(posedge clk) begin
    result_ready <= ($urandom_range(99) < ready_percent);
  end

  // ==========================================================================
  // Checkers
  // ==========================================================================
  function automatic void compare(input tmu_result_t got, input expect_t want);
    tmu_result_t masked_got;
    tmu_result_t masked_want;
    masked_got  = got;
    masked_want = want.result;
    if (!want.value_known) begin
      masked_got.value        = '0;
      masked_want.value       = '0;
      masked_got.high_fs      = '0;
      masked_want.high_fs     = '0;
      masked_got.period_fs    = '0;
      masked_want.period_fs   = '0;
      masked_got.flags.range  = 1'b0;
      masked_want.flags.range = 1'b0;
    end
    if (want.value_known && !want.result.end_of_job) begin
      values_checked++;
      if (mode_is_ratio(want.result.mode) && (want.result.value != 0)) begin
        ratios_checked++;
      end
    end
    if (masked_got !== masked_want) begin
      errors++;
      if (errors < 20) begin
        $display(
            "FAIL result %0d mode %0d rep %0d end %0d: got value %h high %h period %h flags %b retries %0d, expected value %h high %h period %h flags %b retries %0d",
            checked, got.mode, got.rep, got.end_of_job, got.value, got.high_fs, got.period_fs,
            got.flags, got.retries, want.result.value, want.result.high_fs, want.result.period_fs,
            want.result.flags, want.result.retries);
        for (int line = 0; line < NUM_LINES; line++) begin
          $display("  edge %0d: count %0d fine %h span %h main %h ps %h ok %b", line,
                   want.token.edges[line].count, fine_table[line][want.token.edges[line].count],
                   want.token.edges[line].span, want.token.edges[line].stamp_main,
                   want.token.edges[line].stamp_ps, want.token.edges[line].pair_ok);
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && result_valid && result_ready) begin
      if (expected.size() == 0) begin
        $display("FAIL unexpected result rep %0d", result.rep);
        errors++;
      end else begin
        compare(result, expected.pop_front());
        checked++;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_history <= '0;
    end else begin
      lookup_history <= {lookup_history[0], lookup_valid};
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic wait_drained(input string name);
    longint start;
    start = cycle;
    while ((pending.size() != 0) || (expected.size() != 0) || (credits != ASM_SLOTS)
           || meas_valid) begin
      @(posedge clk);
      if (cycle - start > 200000) begin
        $display("FAIL %s did not drain: pending %0d expected %0d credits %0d", name,
                 pending.size(), expected.size(), credits);
        errors++;
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic random_phase(input string name, input int tokens, input int ready, input int gap);
    int errors_at_start;
    errors_at_start = errors;
    ready_percent   = ready;
    gap_max         = gap;
    for (int i = 0; i < tokens; i++) begin
      pending.push_back(make_token(-1, ($urandom_range(9) == 0)));
    end
    wait_drained(name);
    $display("%s %s: %0d results checked so far", (errors == errors_at_start) ? "PASS" : "FAIL",
             name, checked);
  endtask

  task automatic throughput_phase(input string name, input tmu_mode_e mode, input int tokens,
                                  input int interval);
    longint start;
    longint first_result;
    int     checked_at_start;
    int     errors_at_start;
    errors_at_start  = errors;
    checked_at_start = checked;
    ready_percent    = 100;
    stalls           = 0;
    fixed_interval   = interval;
    next_due         = cycle + 2;
    start            = cycle;
    for (int i = 0; i < tokens; i++) begin
      pending.push_back(make_steady_token(mode));
    end
    wait_drained(name);
    fixed_interval = 0;
    if (interval > 1) begin
      if (stalls != 0) begin
        $display("FAIL %s: %0d stalls at one token per %0d clocks", name, stalls, interval);
        errors++;
      end else begin
        $display("%s %s: %0d tokens at one per %0d clocks, no stall",
                 (errors == errors_at_start) ? "PASS" : "FAIL", name, tokens, interval);
      end
    end else begin
      $display("%s %s: %0d tokens back to back in %0d clocks (%0d.%0d clocks each)",
               (errors == errors_at_start) ? "PASS" : "FAIL", name, checked - checked_at_start,
               cycle - start, (cycle - start) / tokens, ((cycle - start) * 10 / tokens) % 10);
    end
  endtask

  task automatic reset_phase();
    int errors_at_start;
    errors_at_start = errors;
    ready_percent   = 60;
    gap_max         = 2;
    for (int i = 0; i < 40; i++) begin
      pending.push_back(make_token(-1, ($urandom_range(9) == 0)));
    end
    repeat (60) @(posedge clk);
    pending.delete();
    // The first token is driven in the first cycle after reset ends.
    pending.push_back(make_token(int'(MODE_PERIOD), 1'b0));
    pending.push_back(make_token(int'(MODE_DUTY), 1'b0));
    for (int i = 0; i < 40; i++) begin
      pending.push_back(make_token(-1, ($urandom_range(9) == 0)));
    end
    next_due     = 0;
    reset_cycles = 3;
    repeat (4) @(posedge clk);
    wait_drained("reset mid-traffic");
    $display("%s reset mid-traffic, first token in the first cycle after reset",
             (errors == errors_at_start) ? "PASS" : "FAIL");
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================
  initial begin
    process::self().srandom(SEED);
    errors         = 0;
    checked        = 0;
    values_checked = 0;
    ratios_checked = 0;
    sent           = 0;
    returned       = 0;
    cycle          = 0;
    next_due       = 0;
    fixed_interval = 0;
    gap_max        = 3;
    ready_percent  = 80;
    period_fs      = PERIOD_FS_RESET;
    meas_valid     = 1'b0;
    meas           = '0;
    result_ready   = 1'b0;
    rst_n          = 1'b0;
    reset_cycles   = 5;
    for (int line = 0; line < NUM_LINES; line++) begin
      for (int count = 0; count <= NUM_TAPS; count++) begin
        fine_table[line][count] = FINE_W'($urandom_range((1 << 17) - 1));
      end
      fine_table[line][0]   = '0;
      fine_table[line][1]   = FINE_W'(32767);
      fine_table[line][2]   = FINE_W'(32768);
      fine_table[line][3]   = FINE_W'(57343);
      fine_table[line][4]   = FINE_W'(57344);
      fine_table[line][5]   = FINE_W'(1);
      fine_table[line][256] = FINE_W'((1 << FINE_W) - 1);
    end

    repeat (8) @(posedge clk);

    random_phase("random tokens, every mode", 600, 80, 3);
    random_phase("random tokens, heavy backpressure", 300, 15, 1);

    ready_percent = 0;
    for (int i = 0; i < 20; i++) begin
      pending.push_back(make_token(-1, 1'b0));
    end
    repeat (400) @(posedge clk);
    if (credits != 0) begin
      $display("FAIL stalled output did not use up the credits (%0d left)", credits);
      errors++;
    end
    random_phase("long stall then release", 0, 50, 0);

    period_fs = 32'hFFFF_FFF0;
    random_phase("largest period register, fs overflow", 400, 70, 2);
    period_fs = 32'd1;
    random_phase("smallest period register", 200, 70, 2);
    period_fs     = PERIOD_FS_RESET;

    ready_percent = 90;
    gap_max       = 2;
    for (int period = 1; period <= 3; period += 2) begin
      period_fs = period;
      for (int span = 0; span < 4; span++) begin
        pending.push_back(make_tie_token(MODE_PROP, 2, 0, span, 0));
        pending.push_back(make_tie_token(MODE_PROP, 0, 2, span, 0));
      end
      wait_drained("fs ties");
    end
    period_fs = 32'd65536;
    pending.push_back(make_tie_token(MODE_DUTY, 5, 0, 0, 2));
    pending.push_back(make_tie_token(MODE_DUTY, 5, 0, 1, 2));
    pending.push_back(make_tie_token(MODE_DUTY, 5, 5, 1, 2));
    pending.push_back(make_tie_token(MODE_DUTY, 0, 0, 0, 0));
    pending.push_back(make_tie_token(MODE_FREQ, 5, 0, 0, 65536));
    pending.push_back(make_tie_token(MODE_FREQ, 5, 0, 0, 1));
    wait_drained("ratio ties");
    period_fs = PERIOD_FS_RESET;
    $display("%s directed rounding ties: %0d results checked so far",
             (errors == 0) ? "PASS" : "FAIL", checked);

    throughput_phase("interval throughput", MODE_PROP, 200, 18);
    throughput_phase("duty cycle rate", MODE_DUTY, 100, 1);
    throughput_phase("frequency rate", MODE_FREQ, 100, 1);

    reset_phase();
    random_phase("random tokens after reset", 300, 70, 3);

    if (credits != ASM_SLOTS) begin
      $display("FAIL %0d credits held at the end", ASM_SLOTS - credits);
      errors++;
    end
    if (errors != 0) begin
      $display("FAIL tb_assembler: %0d errors, %0d results checked", errors, checked);
      $fatal(1, "tb_assembler failed");
    end
    $display("PASS tb_assembler: %0d results checked, %0d with exact values, %0d nonzero ratios",
             checked, values_checked, ratios_checked);
    $finish;
  end

  initial begin
    #20ms;
    $display("FAIL tb_assembler: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
