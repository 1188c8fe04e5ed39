// ============================================================================
// tb_coarse.sv : coarse counters and stamp pairs on two related clocks
// ============================================================================

`timescale 1fs / 1fs

module tb_coarse;
  import tmu_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned W = `TB_COARSE_W;
  localparam longint PERIOD = 2_777_776;
  localparam longint HALF = PERIOD / 2;
  localparam longint QUARTER = PERIOD / 4;
  localparam longint ORIGIN = HALF;
  localparam longint NEAR_BAND = 20_000;
  localparam longint RESOLVE_STEP = 1_000;
  localparam int unsigned RUN_CYCLES = 7500;
  localparam longint PS_LEADS[3] = '{10_000, 30_000, 60_000};
  localparam int unsigned SETTLE = 8;
  localparam int unsigned LOOKAHEAD = 5;
  localparam int unsigned MAX_EDGES = 4096;

  // ==========================================================================
  // Clocks and device
  // ==========================================================================
  logic                              clk;
  logic                              clk_ps;
  logic                              rst_n;
  logic                              rst_ps_n;
  logic [NUM_LINES-1:0]              level_in;
  logic [NUM_LINES-1:0]              level;
  logic [NUM_LINES-1:0]              rise;
  logic [  STAMP_W-1:0]              count;
  logic [NUM_LINES-1:0]              pair_valid;
  logic [NUM_LINES-1:0][STAMP_W-1:0] pair_main;
  logic [NUM_LINES-1:0][STAMP_W-1:0] pair_ps;
  logic [NUM_LINES-1:0]              pair_ok;

  tmu_coarse #(
    .COARSE_W(W)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .clk_ps_i    (clk_ps),
    .rst_ps_ni   (rst_ps_n),
    .level_i     (level_in),
    .level_o     (level),
    .rise_o      (rise),
    .count_o     (count),
    .pair_valid_o(pair_valid),
    .pair_main_o (pair_main),
    .pair_ps_o   (pair_ps),
    .pair_ok_o   (pair_ok)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF) clk = !clk;
  end

  initial begin
    clk_ps = 1'b0;
    #(QUARTER);
    forever #(HALF) clk_ps = !clk_ps;
  end

  function automatic longint main_edge_time(longint index);
    return ORIGIN + index * PERIOD;
  endfunction

  function automatic longint ps_edge_time(longint index);
    return ORIGIN + QUARTER + index * PERIOD;
  endfunction

  // First main edge strictly after a time
  function automatic longint main_edge_after(longint when);
    longint index;
    index = (when - ORIGIN) / PERIOD;
    while (main_edge_time(index) <= when) index++;
    while (index > 0 && main_edge_time(index - 1) > when) index--;
    return index;
  endfunction

  function automatic int cycle_now();
    return int'(($time - ORIGIN) / PERIOD);
  endfunction

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  int unsigned         errors;
  int unsigned         pairs_checked;
  int unsigned         pairs_ok;
  int unsigned         pairs_dropped;
  int unsigned         offset_seen       [        2];
  int unsigned         near_edges;
  int unsigned         rises_after_reset;
  int unsigned         ps_checks;

  // Rising edges per line, by id
  int                  rise_id           [NUM_LINES];
  int                  ps_rise_cycle     [NUM_LINES] [MAX_EDGES];

  // Main model, indexed by cycle
  logic        [W-1:0] count_model       [int];
  logic                main_stage0       [NUM_LINES];
  logic                main_stage1       [NUM_LINES];
  logic                model_level       [NUM_LINES];
  logic                model_rise        [NUM_LINES];
  logic                ps_stage0         [NUM_LINES];
  logic                ps_stage1         [NUM_LINES];
  logic                ps_prev           [NUM_LINES];

  // Expected pairs, one queue per line
  typedef struct {
    int rise_cycle;
    int id;
  } pending_t;
  pending_t pending[NUM_LINES][$];

  // Cycle windows in which pair_ok must be low, and the wider ones outside
  // which it must be high
  typedef struct {
    int low;
    int high;
  } window_t;
  window_t must_drop          [$];
  window_t may_drop           [$];

  // Reset bookkeeping
  int      main_release_cycle;
  int      ps_release_cycle;
  longint  ps_assert_time;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("FAIL coarse t=%0t cycle %0d: %s", $time, cycle_now(), message);
    end
  endtask

  function automatic bit in_windows(ref window_t list[$], input int cycle);
    foreach (list[i]) begin
      if (cycle >= list[i].low && cycle <= list[i].high) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Main-domain model
  // ==========================================================================
  always @(posedge clk) begin
    int cycle;
    cycle = cycle_now();
    if (!rst_n) begin
      count_model[cycle] = '0;
      for (int l = 0; l < NUM_LINES; l++) begin
        main_stage0[l] = 1'b0;
        main_stage1[l] = 1'b0;
        model_level[l] = 1'b0;
        model_rise[l]  = 1'b0;
      end
    end else begin
      count_model[cycle] = count_model.exists(cycle - 1) ? count_model[cycle-1] + 1'b1 : '0;
      for (int l = 0; l < NUM_LINES; l++) begin
        main_stage1[l] = main_stage0[l];
        main_stage0[l] = level_in[l];
        model_rise[l]  = main_stage1[l] && !model_level[l];
        model_level[l] = main_stage1[l];
        if (model_rise[l]) begin
          pending[l].push_back('{rise_cycle: cycle, id: rise_id[l]});
          if (cycle <= main_release_cycle + 3) begin
            rises_after_reset++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Phase-shifted model
  // ==========================================================================
  // A phase-shifted rise seen at edge j is stamped in phase-shifted cycle
  // j + 1, whose counter equals the main counter of cycle j + 1.
  always @(posedge clk_ps) begin
    int cycle;
    cycle = int'(($time - ORIGIN - QUARTER) / PERIOD);
    for (int l = 0; l < NUM_LINES; l++) begin
      if (!rst_ps_n) begin
        ps_stage0[l] = 1'b0;
        ps_stage1[l] = 1'b0;
        ps_prev[l]   = 1'b0;
      end else begin
        ps_prev[l]   = ps_stage1[l];
        ps_stage1[l] = ps_stage0[l];
        ps_stage0[l] = level_in[l];
        if (ps_stage1[l] && !ps_prev[l] && rise_id[l] >= 0
            && ps_rise_cycle[l][rise_id[l]%MAX_EDGES] < 0) begin
          ps_rise_cycle[l][rise_id[l]%MAX_EDGES] = cycle;
        end
      end
    end
  end

  // ==========================================================================
  // Level stimulus
  // ==========================================================================
  // Edges close to a sampling edge are moved to just before or just after
  // it at random, which stands for the two metastable resolutions.
  function automatic longint place_edge(longint when, bit near);
    longint index;
    longint target;
    longint best;
    if (near) begin
      index  = (when - ORIGIN) / PERIOD + 1;
      best   = ($urandom_range(1) != 0) ? main_edge_time(index) : ps_edge_time(index);
      target = best + longint'($urandom_range(2 * NEAR_BAND)) - NEAR_BAND;
      when   = target;
    end
    index = (when - ORIGIN) / PERIOD;
    for (longint i = index - 1; i <= index + 1; i++) begin
      if ((when - main_edge_time(i) <= NEAR_BAND) && (main_edge_time(i) - when <= NEAR_BAND)) begin
        near_edges++;
        return main_edge_time(i) + (($urandom_range(1) != 0) ? RESOLVE_STEP : -RESOLVE_STEP);
      end
      if ((when - ps_edge_time(i) <= NEAR_BAND) && (ps_edge_time(i) - when <= NEAR_BAND)) begin
        near_edges++;
        return ps_edge_time(i) + (($urandom_range(1) != 0) ? RESOLVE_STEP : -RESOLVE_STEP);
      end
    end
    return when;
  endfunction

  task automatic drive_line(int line);
    longint when;
    longint duration;
    forever begin
      for (int phase = 0; phase < 2; phase++) begin
        duration = PERIOD * 3 / 2 + longint'($urandom_range(int'(PERIOD * 9 / 2000))) * 1000;
        when     = place_edge($time + duration, $urandom_range(99) < 30);
        #(when - $time);
        if (phase == 0) begin
          rise_id[line]++;
          ps_rise_cycle[line][rise_id[line]%MAX_EDGES] = -1000;
          level_in[line]                               = 1'b1;
        end else begin
          level_in[line] = 1'b0;
        end
      end
    end
  endtask

  // ==========================================================================
  // Checks, in the middle of each main cycle
  // ==========================================================================
  task automatic check_pairs(int cycle);
    for (int l = 0; l < NUM_LINES; l++) begin
      pending_t         entry;
      logic     [W-1:0] want_main;
      logic     [W-1:0] want_ps;
      logic     [W-1:0] offset;
      int               ps_cycle;
      bit               have_ps;
      bit               expect_drop;
      bit               allow_drop;
      int               relative;

      if (level[l] !== model_level[l] || rise[l] !== model_rise[l]) begin
        fail($sformatf(
             "line %0d level %b rise %b, model %b %b",
             l,
             level[l],
             rise[l],
             model_level[l],
             model_rise[l]
             ));
      end

      if (pending[l].size() != 0 && pending[l][0].rise_cycle + int'(PAIR_LAT) < cycle) begin
        fail($sformatf("line %0d pair of rise cycle %0d missing", l, pending[l][0].rise_cycle));
        void'(pending[l].pop_front());
      end

      if (pair_valid[l] !== 1'b1) begin
        continue;
      end
      if (pending[l].size() == 0 || pending[l][0].rise_cycle + int'(PAIR_LAT) != cycle) begin
        fail($sformatf("line %0d unexpected pair", l));
        continue;
      end
      entry = pending[l].pop_front();
      pairs_checked++;

      want_main = count_model[entry.rise_cycle];
      ps_cycle = ps_rise_cycle[l][entry.id%MAX_EDGES];
      have_ps = (ps_cycle >= 0) && count_model.exists(ps_cycle);
      want_ps = have_ps ? count_model[ps_cycle] : '0;
      relative = entry.rise_cycle - ps_cycle;

      expect_drop = !have_ps || relative < -1 || relative > 2 ||
        in_windows(must_drop, entry.rise_cycle);
      allow_drop = expect_drop || in_windows(may_drop, entry.rise_cycle);

      if (pair_main[l] !== STAMP_W'(want_main)) begin
        fail($sformatf("line %0d main stamp %0d, want %0d", l, pair_main[l], want_main));
      end
      if (pair_ok[l] === 1'b1) begin
        pairs_ok++;
        offset = pair_main[l][W-1:0] - pair_ps[l][W-1:0];
        if (expect_drop) begin
          fail($sformatf(
               "line %0d pair ok inside a reset window (rise cycle %0d)", l, entry.rise_cycle));
        end else if (pair_ps[l] !== STAMP_W'(want_ps)) begin
          fail($sformatf("line %0d ps stamp %0d, want %0d", l, pair_ps[l], want_ps));
        end else if (offset > 1) begin
          fail($sformatf("line %0d offset %0d", l, offset));
        end else begin
          offset_seen[offset]++;
        end
        if (pair_ps[l][STAMP_W-1:W] != '0 || pair_main[l][STAMP_W-1:W] != '0) begin
          fail($sformatf("line %0d stamp upper bits set", l));
        end
      end else begin
        pairs_dropped++;
        if (!allow_drop) begin
          fail($sformatf(
               "line %0d pair dropped outside reset windows (rise cycle %0d, ps cycle %0d)",
               l,
               entry.rise_cycle,
               ps_cycle
               ));
        end
      end
    end
  endtask

  initial begin
    forever begin
      int cycle;
      @(posedge clk);
      #(PERIOD * 6 / 10);
      cycle = cycle_now();
      if (rst_n !== 1'b1) begin
        continue;
      end
      if (count !== STAMP_W'(count_model[cycle])) begin
        fail($sformatf("count %0d, model %0d", count, count_model[cycle]));
      end
      check_pairs(cycle);
    end
  end

  // Counter alignment across the domains, outside every reset window
  initial begin
    forever begin
      int cycle;
      @(posedge clk_ps);
      #(PERIOD * 4 / 10);
      cycle = int'(($time - ORIGIN - QUARTER) / PERIOD);
      if (rst_n !== 1'b1 || rst_ps_n !== 1'b1 || cycle < main_release_cycle + 10
          || cycle < ps_release_cycle + 10 || !count_model.exists(
          cycle
        )) begin
        continue;
      end
      ps_checks++;
      if (u_dut.u_coarse_ps.count_q !== count_model[cycle]) begin
        fail($sformatf(
             "ps counter %0d in ps cycle %0d, main counter %0d",
             u_dut.u_coarse_ps.count_q,
             cycle,
             count_model[cycle]
             ));
      end
    end
  end

  // ==========================================================================
  // Resets
  // ==========================================================================
  // The main reset is asserted late in a cycle, after the checks, and both
  // resets are released a tenth of a period after an edge of their clock.
  // The main reset is held for at least two edges, as the reset synchronizer
  // in front of the unit guarantees, so the phase-shifted domain samples it.
  task automatic main_reset(int cycles);
    @(posedge clk);
    #(PERIOD * 8 / 10);
    rst_n = 1'b0;
    for (int l = 0; l < NUM_LINES; l++) begin
      pending[l].delete();
    end
    repeat (cycles) @(posedge clk);
    #(PERIOD / 10);
    rst_n              = 1'b1;
    main_release_cycle = cycle_now();
    must_drop.push_back('{low: main_release_cycle, high: main_release_cycle + SETTLE});
    may_drop.push_back('{low: main_release_cycle, high: main_release_cycle + SETTLE + 2});
  endtask

  // The windows open when the reset is asserted and close at its release
  task automatic ps_reset(longint hold);
    longint first_edge;
    longint release_edge;
    int     must_index;
    int     may_index;
    ps_assert_time = $time;
    rst_ps_n       = 1'b0;
    first_edge     = main_edge_after(ps_assert_time);
    must_index     = must_drop.size();
    may_index      = may_drop.size();
    must_drop.push_back('{low: int'(first_edge) - int'(LOOKAHEAD) + 1, high: 32'h7fff_ffff});
    may_drop.push_back('{low: int'(first_edge) - int'(LOOKAHEAD) - 1, high: 32'h7fff_ffff});
    #(hold);
    @(posedge clk_ps);
    #(PERIOD / 10);
    rst_ps_n                   = 1'b1;
    ps_release_cycle           = cycle_now() + 1;
    release_edge               = main_edge_after($time);
    must_drop[must_index].high = int'(release_edge) + SETTLE - 1;
    may_drop[may_index].high   = int'(release_edge) + SETTLE + 1;
  endtask

  initial begin
    errors             = 0;
    pairs_checked      = 0;
    pairs_ok           = 0;
    pairs_dropped      = 0;
    offset_seen        = '{0, 0};
    near_edges         = 0;
    rises_after_reset  = 0;
    ps_checks          = 0;
    level_in           = '0;
    main_release_cycle = 0;
    ps_release_cycle   = 0;
    for (int l = 0; l < NUM_LINES; l++) begin
      rise_id[l]     = -1;
      main_stage0[l] = 1'b0;
      main_stage1[l] = 1'b0;
      model_level[l] = 1'b0;
      model_rise[l]  = 1'b0;
      ps_stage0[l]   = 1'b0;
      ps_stage1[l]   = 1'b0;
      ps_prev[l]     = 1'b0;
      for (int e = 0; e < MAX_EDGES; e++) begin
        ps_rise_cycle[l][e] = -1000;
      end
    end

    // Power-up, main domain first
    rst_n    = 1'b0;
    rst_ps_n = 1'b0;
    repeat (4) @(posedge clk);
    #(PERIOD / 10);
    rst_n              = 1'b1;
    main_release_cycle = cycle_now();
    must_drop.push_back('{low: main_release_cycle, high: main_release_cycle + SETTLE});
    may_drop.push_back('{low: main_release_cycle, high: main_release_cycle + SETTLE + 2});
    ps_reset(PERIOD * 3);

    fork
      drive_line(0);
      drive_line(1);
      drive_line(2);
    join_none

    // Phase-shifted resets alone, mid-traffic
    repeat (1000) @(posedge clk);
    #(longint'($urandom_range(int'(PERIOD / 1000))) * 1000);
    ps_reset(PERIOD * 12);
    repeat (700) @(posedge clk);
    #(longint'($urandom_range(int'(PERIOD / 1000))) * 1000);
    ps_reset(PERIOD / 3);

    // Main reset alone, mid-traffic
    repeat (700) @(posedge clk);
    main_reset(3);
    repeat (700) @(posedge clk);
    main_reset(2);

    // Both, overlapping
    repeat (700) @(posedge clk);
    fork
      main_reset(5);
      begin
        #(PERIOD * 2 + longint'($urandom_range(int'(PERIOD / 1000))) * 1000);
        ps_reset(PERIOD * 4);
      end
    join

    // Phase-shifted resets asserted 10, 30 and 60 ps before the main edge
    // that retimes a phase-shifted stamp
    for (int lead = 0; lead < 3; lead++) begin
      repeat (400) @(posedge clk);
      #(PERIOD - PS_LEADS[lead]);
      ps_reset(PERIOD * 2);
    end

    while (cycle_now() < int'(RUN_CYCLES)) @(posedge clk);

    if (pairs_ok < 1000 || pairs_dropped == 0 || offset_seen[0] == 0 || offset_seen[1] == 0
        || near_edges < 100 || ps_checks < 1000) begin
      fail($sformatf(
           "coverage short: ok %0d dropped %0d offsets %0d/%0d near %0d ps %0d",
           pairs_ok,
           pairs_dropped,
           offset_seen[0],
           offset_seen[1],
           near_edges,
           ps_checks
           ));
    end
    if (errors != 0) begin
      $fatal(1, "FAIL coarse: %0d errors in %0d pairs", errors, pairs_checked);
    end
    $display(
      "PASS coarse W=%0d: %0d pairs (%0d ok, %0d dropped in reset windows), offsets 0/1 = %0d/%0d, %0d near-edge levels, %0d rises right after a main reset, %0d counter alignment checks",
      W, pairs_checked, pairs_ok, pairs_dropped, offset_seen[0], offset_seen[1], near_edges,
      rises_after_reset, ps_checks);
    $finish;
  end

endmodule
