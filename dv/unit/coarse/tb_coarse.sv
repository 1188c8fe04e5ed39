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
  localparam longint EIGHTH = PERIOD / 8;
  localparam longint ORIGIN = HALF;
  localparam longint NEAR_BAND = 20_000;
  localparam longint RESOLVE_STEP = 1_000;
  localparam int unsigned RUN_CYCLES = 8500;
  localparam int unsigned MAX_EDGES = 4096;
  localparam int unsigned QUIET_CYCLES = 12;
  localparam int unsigned PLAN_TIMEOUT = 60;

  // Reset windows of the Interface Specification, section 2.2. A phase-shifted
  // reset flags rises from A-4 to B+8, and either bound can move one cycle
  // later. A main reset flags rises up to 8 cycles after PREADY first rises
  // and can flag them up to 10 cycles after it. PREADY first rises in the
  // cycle after the release of this unit, because the reset synchronizer of
  // the block releases on the second of the three edges.
  localparam int unsigned PS_BEFORE = 4;
  localparam int unsigned PS_AFTER = 8;
  localparam int unsigned READY_AFTER_RELEASE = 1;
  localparam int unsigned MAIN_MUST_AFTER_READY = 8;
  localparam int unsigned MAIN_MAY_AFTER_READY = 10;

  // Stamp path stages probed in the design
  localparam int unsigned MATCH_STAGE = 3;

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
  // Stamp path probes
  // ==========================================================================
  logic                                        probe_ps_toggle     [NUM_LINES];
  logic [                W-1:0]                probe_ps_stamp      [NUM_LINES];
  logic                                        probe_capture_toggle[NUM_LINES];
  logic [                W-1:0]                probe_capture_stamp [NUM_LINES];
  logic                                        probe_arrival       [NUM_LINES];
  logic [      MATCH_STAGE-1:0]                probe_history_valid [NUM_LINES];
  logic [      MATCH_STAGE-1:0][W-1:0]         probe_history_stamp [NUM_LINES];
  logic [         PAIR_LAT-1:1]                probe_stage_valid   [NUM_LINES];
  logic [PAIR_LAT-1:MATCH_STAGE+1]             probe_stage_found   [NUM_LINES];
  logic [PAIR_LAT-1:MATCH_STAGE+1][W-1:0]      probe_stage_stamp   [NUM_LINES];

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_probe
    assign probe_ps_toggle[line]      = u_dut.u_coarse_ps.toggle_q[line];
    assign probe_ps_stamp[line]       = u_dut.u_coarse_ps.stamp_q[line];
    assign probe_capture_toggle[line] = u_dut.g_pair[line].toggle_capture_q;
    assign probe_capture_stamp[line]  = u_dut.g_pair[line].stamp_capture_q;
    assign probe_arrival[line]        = u_dut.g_pair[line].arrival;
    assign probe_history_valid[line]  = u_dut.g_pair[line].history_valid_q;
    assign probe_history_stamp[line]  = u_dut.g_pair[line].history_stamp_q;
    assign probe_stage_valid[line]    = u_dut.g_pair[line].stage_valid_q;
    assign probe_stage_found[line]    = u_dut.g_pair[line].stage_found_q;
    assign probe_stage_stamp[line]    = u_dut.g_pair[line].stage_stamp_q;
  end

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  typedef enum int {
    STAGE_PS_FLOP,
    STAGE_CAPTURE,
    STAGE_HISTORY,
    STAGE_MATCHED,
    STAGE_COUNT
  } stage_e;

  typedef enum int {
    OUTCOME_DELIVER,
    OUTCOME_FLAG,
    OUTCOME_EITHER,
    OUTCOME_DROP
  } outcome_e;

  // Directed cases: the domain reset, the stage holding the stamp, the pulse
  // offset, the cycle of the reset counted from the rise, how far ahead of
  // the next main edge the reset is asserted, and the outcome of the rise
  typedef struct packed {
    bit       main_domain;
    stage_e   stage;
    int       offset;
    int       age;
    longint   lead;
    outcome_e outcome;
  } stage_case_t;

  localparam int CASES = 14;
  localparam stage_case_t CASE_TABLE[CASES] = '{
    '{1'b0, STAGE_PS_FLOP, 0, 1, 10_000, OUTCOME_FLAG   },
    '{1'b0, STAGE_PS_FLOP, 0, 1, 30_000, OUTCOME_FLAG   },
    '{1'b0, STAGE_PS_FLOP, 0, 1, 60_000, OUTCOME_FLAG   },
    '{1'b0, STAGE_PS_FLOP, 1, 0,   HALF, OUTCOME_FLAG   },
    '{1'b0, STAGE_CAPTURE, 0, 2, 10_000, OUTCOME_FLAG   },
    '{1'b0, STAGE_CAPTURE, 1, 1,   HALF, OUTCOME_FLAG   },
    '{1'b0, STAGE_HISTORY, 1, 2, 10_000, OUTCOME_FLAG   },
    '{1'b0, STAGE_HISTORY, 0, 3,   HALF, OUTCOME_EITHER },
    '{1'b0, STAGE_MATCHED, 0, 4, 10_000, OUTCOME_DELIVER},
    '{1'b0, STAGE_MATCHED, 1, 5,   HALF, OUTCOME_DELIVER},
    '{1'b1, STAGE_PS_FLOP, 0, 1, 10_000, OUTCOME_DROP   },
    '{1'b1, STAGE_CAPTURE, 0, 2,   HALF, OUTCOME_DROP   },
    '{1'b1, STAGE_HISTORY, 1, 2, 30_000, OUTCOME_DROP   },
    '{1'b1, STAGE_MATCHED, 0, 4, 60_000, OUTCOME_DROP   }
  };

  int unsigned         errors;
  int unsigned         pairs_checked;
  int unsigned         pairs_ok;
  int unsigned         pairs_dropped;
  int unsigned         offset_seen       [          2];
  int unsigned         near_edges;
  int unsigned         rises_after_reset;
  int unsigned         ps_checks;
  int unsigned         stage_hits        [          2] [STAGE_COUNT];
  int unsigned         planned_checked;

  // Rising edges per line, by id
  int                  rise_id           [  NUM_LINES];
  int                  ps_rise_cycle     [  NUM_LINES] [  MAX_EDGES];

  // Main model, indexed by cycle
  logic        [W-1:0] count_model       [        int];
  logic                main_stage0       [  NUM_LINES];
  logic                main_stage1       [  NUM_LINES];
  logic                model_level       [  NUM_LINES];
  logic                model_rise        [  NUM_LINES];
  logic                ps_stage0         [  NUM_LINES];
  logic                ps_stage1         [  NUM_LINES];
  logic                ps_prev           [  NUM_LINES];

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

  // Directed rises and the outcome each is placed for
  typedef struct {
    int       line;
    int       rise_cycle;
    outcome_e outcome;
    string    name;
    bit       done;
  } plan_t;
  plan_t        plans              [$];
  bit           directed;

  // Random drivers park with their line low while this is set
  bit           hold_lines;
  bit           parked             [NUM_LINES];

  // Reset bookkeeping
  int           main_release_cycle;
  int           ps_release_cycle;
  longint       ps_first_edge;
  longint       ps_release_edge;

  task automatic fail(string message);
    errors++;
    if (errors <= 30) begin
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

  function automatic int find_plan(int line, int rise_cycle);
    foreach (plans[i]) begin
      if (!plans[i].done && plans[i].line == line && plans[i].rise_cycle == rise_cycle) begin
        return i;
      end
    end
    return -1;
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
          if (directed && find_plan(l, cycle) < 0) begin
            fail($sformatf("line %0d rise in cycle %0d, no directed rise placed there", l, cycle));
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

  task automatic raise_level(int line);
    rise_id[line]++;
    ps_rise_cycle[line][rise_id[line]%MAX_EDGES] = -1000;
    level_in[line]                               = 1'b1;
  endtask

  task automatic drive_line(int line);
    longint when;
    longint duration;
    forever begin
      if (hold_lines) begin
        parked[line] = 1'b1;
        while (hold_lines) @(posedge clk);
        parked[line] = 1'b0;
      end
      for (int phase = 0; phase < 2; phase++) begin
        duration = PERIOD * 3 / 2 + longint'($urandom_range(int'(PERIOD * 9 / 2000))) * 1000;
        when     = place_edge($time + duration, $urandom_range(99) < 30);
        #(when - $time);
        if (phase == 0) begin
          raise_level(line);
        end else begin
          level_in[line] = 1'b0;
        end
      end
    end
  endtask

  // A pulse of three periods whose rise is seen in a given main cycle, with
  // the phase-shifted rise in the same cycle (offset 0) or the one before
  // (offset 1). Both edges lie an eighth of a period from every sampling edge.
  task automatic pulse(int line, int rise_cycle, int offset, string name, outcome_e outcome);
    longint rise_time;
    rise_time = (offset == 0) ? main_edge_time(rise_cycle - 1) - EIGHTH
        : main_edge_time(rise_cycle - 2) + EIGHTH;
    plans.push_back('{line: line, rise_cycle: rise_cycle, outcome: outcome, name: name, done: 1'b0});
    fork
      begin
        #(rise_time - $time);
        raise_level(line);
        #(PERIOD * 3);
        level_in[line] = 1'b0;
      end
    join_none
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
      int               plan;
      outcome_e         rule;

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

      // A directed rise must land in the outcome it was placed for
      plan = find_plan(l, entry.rise_cycle);
      if (plan >= 0) begin
        rule = expect_drop ? OUTCOME_FLAG : (allow_drop ? OUTCOME_EITHER : OUTCOME_DELIVER);
        plans[plan].done = 1'b1;
        planned_checked++;
        if (rule != plans[plan].outcome) begin
          fail($sformatf(
               "%s: line %0d rise cycle %0d falls under %s, placed for %s",
               plans[plan].name,
               l,
               entry.rise_cycle,
               rule.name(),
               plans[plan].outcome.name()
               ));
        end
      end else if (directed) begin
        fail($sformatf("line %0d pair of rise cycle %0d was not placed", l, entry.rise_cycle));
      end

      if (pair_main[l] !== STAMP_W'(want_main)) begin
        fail($sformatf("line %0d main stamp %0d, want %0d", l, pair_main[l], want_main));
      end
      if (pair_ok[l] === 1'b1) begin
        pairs_ok++;
        offset = pair_main[l][W-1:0] - pair_ps[l][W-1:0];
        if (expect_drop) begin
          fail($sformatf(
               "line %0d pair ok inside a reset window (rise cycle %0d, main released %0d)",
               l,
               entry.rise_cycle,
               main_release_cycle
               ));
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
  // Both resets are released a tenth of a period after an edge of their
  // clock. The main reset is held for at least two edges, as the reset
  // synchronizer in front of the unit guarantees, so the phase-shifted
  // domain samples it.
  task automatic main_reset_now(int cycles);
    int ready_cycle;
    rst_n = 1'b0;
    for (int l = 0; l < NUM_LINES; l++) begin
      pending[l].delete();
    end
    repeat (cycles) @(posedge clk);
    #(PERIOD / 10);
    rst_n              = 1'b1;
    main_release_cycle = cycle_now();
    ready_cycle        = main_release_cycle + READY_AFTER_RELEASE;
    must_drop.push_back('{low: main_release_cycle, high: ready_cycle + MAIN_MUST_AFTER_READY});
    may_drop.push_back('{low: main_release_cycle, high: ready_cycle + MAIN_MAY_AFTER_READY});
  endtask

  // Asserted late in a cycle, after the checks
  task automatic main_reset(int cycles);
    @(posedge clk);
    #(PERIOD * 8 / 10);
    main_reset_now(cycles);
  endtask

  // A is the first main edge after the assertion and B the first after the
  // release. The windows stay open until the release is known.
  task automatic ps_reset(longint hold);
    int must_index;
    int may_index;
    rst_ps_n      = 1'b0;
    ps_first_edge = main_edge_after($time);
    must_index    = must_drop.size();
    may_index     = may_drop.size();
    must_drop.push_back('{low: int'(ps_first_edge) - int'(PS_BEFORE) + 1, high: 32'h7fff_ffff});
    may_drop.push_back('{low: int'(ps_first_edge) - int'(PS_BEFORE), high: 32'h7fff_ffff});
    #(hold);
    @(posedge clk_ps);
    #(PERIOD / 10);
    rst_ps_n                   = 1'b1;
    ps_release_cycle           = cycle_now() + 1;
    ps_release_edge            = main_edge_after($time);
    must_drop[must_index].high = int'(ps_release_edge) + PS_AFTER;
    may_drop[may_index].high   = int'(ps_release_edge) + PS_AFTER + 1;
  endtask

  // ==========================================================================
  // Resets while a stamp is in a retiming stage
  // ==========================================================================
  // True when the phase-shifted stamp of the rise seen in rise_cycle is held
  // in the given stage of the crossing in the current cycle
  function automatic bit stamp_in_stage(int line, stage_e stage, int rise_cycle,
                                        logic [W-1:0] stamp);
    int age;
    age = cycle_now() - rise_cycle;
    case (stage)
      STAGE_PS_FLOP: begin
        return probe_ps_toggle[line] != probe_capture_toggle[line]
            && probe_ps_stamp[line] == stamp;
      end
      STAGE_CAPTURE: begin
        return probe_arrival[line] && probe_capture_stamp[line] == stamp;
      end
      STAGE_HISTORY: begin
        if (age < 1 || age > int'(MATCH_STAGE) || !probe_stage_valid[line][age]) begin
          return 1'b0;
        end
        for (int k = 0; k < int'(MATCH_STAGE); k++) begin
          if (probe_history_valid[line][k] && probe_history_stamp[line][k] == stamp) begin
            return 1'b1;
          end
        end
        return 1'b0;
      end
      STAGE_MATCHED: begin
        if (age <= int'(MATCH_STAGE) || age >= int'(PAIR_LAT)) begin
          return 1'b0;
        end
        return probe_stage_valid[line][age] && probe_stage_found[line][age]
            && probe_stage_stamp[line][age] == stamp;
      end
      default: return 1'b0;
    endcase
  endfunction

  task automatic wait_quiet();
    bit busy;
    hold_lines = 1'b1;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int l = 0; l < NUM_LINES; l++) begin
        busy |= !parked[l] || level_in[l] || pending[l].size() != 0;
      end
    end while (busy);
    repeat (QUIET_CYCLES) @(posedge clk);
  endtask

  // One case: a rise whose stamp sits in the stage in cycle rise + age, and a
  // reset of one domain asserted lead before the end of that cycle. Rises on
  // the other lines then mark the end of the window.
  task automatic stage_case(int index);
    stage_case_t  entry;
    int           line;
    int           other;
    int           third;
    int           rise_cycle;
    longint       reset_time;
    logic [W-1:0] stamp;
    int           ps_cycle;
    int           window_end;
    string        name;
    bit           waiting;
    int           marks;
    int           mark_line    [4];
    int           mark_cycle   [4];
    outcome_e     mark_outcome [4];
    string        mark_name    [4];

    entry = CASE_TABLE[index];
    line  = index % NUM_LINES;
    other = (index + 1) % NUM_LINES;
    third = (index + 2) % NUM_LINES;
    name  = $sformatf("%s reset, %s", entry.main_domain ? "main" : "phase-shifted",
                      entry.stage.name());

    wait_quiet();
    rise_cycle = cycle_now() + 4;
    reset_time = main_edge_time(rise_cycle + entry.age + 1) - entry.lead;
    pulse(line, rise_cycle, entry.offset, name, entry.outcome);
    #(reset_time - $time);

    // The stimulus must have put the stamp where the case says
    ps_cycle = ps_rise_cycle[line][rise_id[line]%MAX_EDGES];
    stamp    = count_model.exists(ps_cycle) ? count_model[ps_cycle] : '0;
    if (ps_cycle < 0 || !stamp_in_stage(line, entry.stage, rise_cycle, stamp)) begin
      fail($sformatf("%s: stamp %0d of line %0d not in the stage at the reset", name, stamp, line));
    end else begin
      stage_hits[entry.main_domain][entry.stage]++;
    end

    if (entry.main_domain) begin
      // The pending pair is discarded with the reset
      if (pending[line].size() != 1 || pending[line][0].rise_cycle != rise_cycle) begin
        fail($sformatf("%s: rise of cycle %0d not pending at the reset", name, rise_cycle));
      end else begin
        plans[find_plan(line, rise_cycle)].done = 1'b1;
      end

      // A rise during the reset is first seen two cycles after the release
      fork
        begin
          #(PERIOD);
          raise_level(other);
          #(PERIOD * 3);
          level_in[other] = 1'b0;
        end
      join_none
      main_reset_now(3);
      window_end = main_release_cycle + READY_AFTER_RELEASE + MAIN_MUST_AFTER_READY;
      plans.push_back('{line: other, rise_cycle: main_release_cycle + 2, outcome: OUTCOME_FLAG,
                        name: {name, ", rise held over the reset"}, done: 1'b0});
      marks        = 3;
      mark_line    = '{other, third, line, 0};
      mark_cycle   = '{window_end, window_end + 2, window_end + 3, 0};
      mark_outcome = '{OUTCOME_FLAG, OUTCOME_EITHER, OUTCOME_DELIVER, OUTCOME_DELIVER};
      mark_name    = '{"at the window end", "in the optional window", "after the window", ""};
    end else begin
      ps_reset(PERIOD * 2);
      window_end   = int'(ps_release_edge) + PS_AFTER;
      marks        = 2;
      mark_line    = '{other, third, 0, 0};
      mark_cycle   = '{window_end, window_end + 2, 0, 0};
      mark_outcome = '{OUTCOME_FLAG, OUTCOME_DELIVER, OUTCOME_DELIVER, OUTCOME_DELIVER};
      mark_name    = '{"at the window end", "after the window", "", ""};
    end
    for (int m = 0; m < marks; m++) begin
      pulse(mark_line[m], mark_cycle[m], 0, {name, ", rise ", mark_name[m]}, mark_outcome[m]);
    end

    // Every placed rise resolves
    for (int c = 0; c < int'(PLAN_TIMEOUT); c++) begin
      @(posedge clk);
      waiting = 1'b0;
      foreach (plans[i]) waiting |= !plans[i].done;
      if (!waiting) break;
    end
    foreach (plans[i]) begin
      if (!plans[i].done) begin
        fail($sformatf("%s: line %0d rise of cycle %0d gave no pair", plans[i].name,
                       plans[i].line, plans[i].rise_cycle));
      end
    end
    plans.delete();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors             = 0;
    pairs_checked      = 0;
    pairs_ok           = 0;
    pairs_dropped      = 0;
    offset_seen        = '{0, 0};
    near_edges         = 0;
    rises_after_reset  = 0;
    ps_checks          = 0;
    planned_checked    = 0;
    level_in           = '0;
    main_release_cycle = 0;
    ps_release_cycle   = 0;
    directed           = 1'b0;
    hold_lines         = 1'b0;
    for (int d = 0; d < 2; d++) begin
      for (int s = 0; s < int'(STAGE_COUNT); s++) begin
        stage_hits[d][s] = 0;
      end
    end
    for (int l = 0; l < NUM_LINES; l++) begin
      rise_id[l]     = -1;
      parked[l]      = 1'b0;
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
    must_drop.push_back('{low: main_release_cycle,
                          high: main_release_cycle + READY_AFTER_RELEASE + MAIN_MUST_AFTER_READY});
    may_drop.push_back('{low: main_release_cycle,
                         high: main_release_cycle + READY_AFTER_RELEASE + MAIN_MAY_AFTER_READY});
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
    repeat (400) @(posedge clk);

    // Directed cases on quiet lines. The phase-shifted flop holds a stamp for
    // three quarters of a period before the main edge that samples it, so
    // resets 10, 30 and 60 ps ahead of that edge hit it late.
    wait_quiet();
    directed = 1'b1;
    for (int index = 0; index < CASES; index++) begin
      stage_case(index);
    end
    wait_quiet();
    directed   = 1'b0;
    hold_lines = 1'b0;

    // Random traffic again after the directed resets
    while (cycle_now() < int'(RUN_CYCLES)) @(posedge clk);

    for (int d = 0; d < 2; d++) begin
      for (stage_e s = STAGE_PS_FLOP; s != STAGE_COUNT; s = s.next()) begin
        if (stage_hits[d][s] == 0) begin
          fail($sformatf("no %s reset placed in %s", d != 0 ? "main" : "phase-shifted", s.name()));
        end
      end
    end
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
      "PASS coarse W=%0d: %0d pairs (%0d ok, %0d dropped in reset windows), offsets 0/1 = %0d/%0d, %0d near-edge levels, %0d rises right after a main reset, %0d counter alignment checks, %0d directed rises",
      W, pairs_checked, pairs_ok, pairs_dropped, offset_seen[0], offset_seen[1], near_edges,
      rises_after_reset, ps_checks, planned_checked);
    $finish;
  end

endmodule
