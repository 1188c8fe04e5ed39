// ============================================================================
// tb_edge_seq.sv : edge sequencer testbench with a behavioural macro
// ============================================================================

`timescale 1ns / 1ps

module tb_edge_seq;
  import tmu_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int unsigned COARSE_W = 10;
  localparam longint T_FS = 2_777_778;
  localparam longint TAP_FS = 11_000;
  localparam longint GATE_FS = 1_000;
  localparam int HIST = 16;
  localparam int NUM_CHAN = 16;
  localparam int SPAN_MAX = (1 << (COARSE_W + 1)) - 1;
  localparam int STAMP_MOD = 1 << COARSE_W;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                                   clk;
  logic                                   rst_n;
  logic                                   head_valid;
  tmu_job_t                               head_job;
  logic                                   pop;
  logic                                   abort;
  logic                                   trigger;
  logic                                   busy;
  logic                                   wait_trig;
  logic                                   missed_trig;
  logic      [NUM_LINES-1:0][ CHAN_W-1:0] line_sel;
  logic      [NUM_LINES-1:0]              line_invert;
  logic      [NUM_LINES-1:0]              line_osc;
  logic      [NUM_LINES-1:0]              line_clear;
  logic      [NUM_LINES-1:0]              dec_anyset;
  logic      [NUM_LINES-1:0][COUNT_W-1:0] dec_count;
  logic      [NUM_LINES-1:0]              dec_nonmono;
  logic      [NUM_LINES-1:0]              dec_overrun;
  logic      [NUM_LINES-1:0]              level;
  logic      [NUM_LINES-1:0]              rise;
  logic      [  STAMP_W-1:0]              coarse_count;
  logic      [NUM_LINES-1:0]              pair_valid;
  logic      [NUM_LINES-1:0][STAMP_W-1:0] pair_main;
  logic      [NUM_LINES-1:0][STAMP_W-1:0] pair_ps;
  logic      [NUM_LINES-1:0]              pair_ok;
  logic                                   cal_want;
  logic                                   cal_grant;
  logic                                   swap_pending;
  logic                                   job_boundary;
  logic                                   credit_return;
  logic                                   bank_release;
  logic                                   meas_valid;
  tmu_meas_t                              meas;

  tmu_edge_seq #(
    .COARSE_W(COARSE_W)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .head_valid_i   (head_valid),
    .head_job_i     (head_job),
    .pop_o          (pop),
    .abort_i        (abort),
    .trigger_i      (trigger),
    .busy_o         (busy),
    .wait_trig_o    (wait_trig),
    .missed_trig_o  (missed_trig),
    .line_sel_o     (line_sel),
    .line_invert_o  (line_invert),
    .line_osc_o     (line_osc),
    .line_clear_o   (line_clear),
    .dec_anyset_i   (dec_anyset),
    .dec_count_i    (dec_count),
    .dec_nonmono_i  (dec_nonmono),
    .dec_overrun_i  (dec_overrun),
    .level_i        (level),
    .rise_i         (rise),
    .coarse_count_i (coarse_count),
    .pair_valid_i   (pair_valid),
    .pair_main_i    (pair_main),
    .pair_ps_i      (pair_ps),
    .pair_ok_i      (pair_ok),
    .cal_want_i     (cal_want),
    .cal_grant_o    (cal_grant),
    .swap_pending_i (swap_pending),
    .job_boundary_o (job_boundary),
    .credit_return_i(credit_return),
    .bank_release_i (bank_release),
    .meas_valid_o   (meas_valid),
    .meas_o         (meas)
  );

  // ==========================================================================
  // Clock and shared state
  // ==========================================================================
  initial clk = 1'b0;
  always #1 clk = ~clk;

  int cyc;
  int errors;
  int checks;

  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(input string msg);
    errors++;
    $display("FAIL [%0d] %s", cyc, msg);
  endtask

  // ==========================================================================
  // Pin waveforms, transition times in fs, every channel starts low
  // ==========================================================================
  longint pin_t[NUM_CHAN][$];

  function automatic longint at(input real cycles);
    /*verilator no_inline_task*/
    return longint'(cycles * real'(T_FS));
  endfunction

  function automatic void add_pulse(input int ch, input real rise_cyc, input real fall_cyc);
    pin_t[ch].push_back(at(rise_cyc));
    pin_t[ch].push_back(at(fall_cyc));
  endfunction

  function automatic void add_clock(input int ch, input real first, input real period,
                                    input real high, input int count);
    for (int k = 0; k < count; k++) begin
      add_pulse(ch, first + k * period, first + k * period + high);
    end
  endfunction

  function automatic void clear_pins();
    for (int ch = 0; ch < NUM_CHAN; ch++) pin_t[ch].delete();
  endfunction

  // Transitions at or before t
  function automatic int n_before(input int ch, input longint t);
    int lo = 0;
    int hi = pin_t[ch].size();
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (pin_t[ch][mid] <= t) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  function automatic bit sel_level(input int ch, input bit inv, input longint t);
    return bit'(n_before(ch, t) & 1) ^ inv;
  endfunction

  function automatic longint last_rise(input int ch, input bit inv, input longint t);
    int k = n_before(ch, t);
    if (k == 0) return -1;
    if ((bit'(k & 1) ^ inv) == 1'b1) return pin_t[ch][k-1];
    return -1;
  endfunction

  // ==========================================================================
  // Macro, synchronizer, decoder and coarse unit models
  // ==========================================================================
  logic [NUM_LINES-1:0][CHAN_W-1:0] sel_h         [     HIST];
  logic [NUM_LINES-1:0]             inv_h         [     HIST];
  logic [NUM_LINES-1:0]             osc_h         [     HIST];
  logic [NUM_LINES-1:0]             clr_h         [     HIST];
  logic [NUM_LINES-1:0]             samp_h        [     HIST];
  logic [NUM_LINES-1:0]             lvl_h         [     HIST];
  logic [NUM_LINES-1:0]             rise_h        [     HIST];
  int                               word_h        [     HIST] [NUM_LINES];
  int                               open_from     [NUM_LINES];
  int                               force_low_edge[NUM_LINES] [        $];

  function automatic int hi(input int n);
    /*verilator no_inline_task*/
    return ((n % HIST) + HIST) % HIST;
  endfunction

  function automatic bit forced_low(input int line, input int edge_n);
    foreach (force_low_edge[line][k]) if (force_low_edge[line][k] == edge_n) return 1'b1;
    return 1'b0;
  endfunction

  // TB model of the coarse unit's stamp pair of a rise seen in cycle r
  function automatic int model_ps(input int r);
    /*verilator no_inline_task*/
    return ((r - (r & 1)) % STAMP_MOD + STAMP_MOD) % STAMP_MOD;
  endfunction

  function automatic bit model_pair_ok(input int r);
    /*verilator no_inline_task*/
    return (r % 13) != 5;
  endfunction

  function automatic bit model_nonmono(input int word_cycle);
    /*verilator no_inline_task*/
    return (word_cycle % 5) == 0;
  endfunction

  task automatic macro_step(input int n);
    longint tn = longint'(n) * T_FS;
    for (int l = 0; l < NUM_LINES; l++) begin
      int cnt;
      int ch = int'(sel_h[hi(n-1)][l]);
      bit inv = inv_h[hi(n-1)][l];
      // Word sampled at edge n
      if (clr_h[hi(n-1)][l]) begin
        cnt = 0;
      end else if (osc_h[hi(n-1)][l]) begin
        cnt = 100;
      end else if (!sel_level(ch, inv, tn)) begin
        cnt = 0;
      end else begin
        longint tin = longint'(open_from[l]) * T_FS + GATE_FS;
        longint rtim = last_rise(ch, inv, tn);
        if (rtim > tin) tin = rtim;
        cnt = int'((tn - tin) / TAP_FS);
        if (cnt > 256) cnt = 256;
      end
      word_h[hi(n)][l] = cnt;
      // Synchronizer sample at edge n
      if (osc_h[hi(n-1)][l]) samp_h[hi(n)][l] = 1'b0;
      else samp_h[hi(n)][l] = sel_level(ch, inv, tn) && !forced_low(l, n);
    end

    // Outputs of cycle n
    sel_h[hi(n)] = line_sel;
    inv_h[hi(n)] = line_invert;
    osc_h[hi(n)] = line_osc;
    clr_h[hi(n)] = line_clear;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (!line_clear[l] && clr_h[hi(n-1)][l]) open_from[l] = n;
    end

    // Inputs of cycle n
    lvl_h[hi(n)]  = samp_h[hi(n-1)];
    rise_h[hi(n)] = lvl_h[hi(n)] & ~lvl_h[hi(n-1)];
    level         = lvl_h[hi(n)];
    rise          = rise_h[hi(n)];
    coarse_count  = STAMP_W'(n % STAMP_MOD);
    for (int l = 0; l < NUM_LINES; l++) begin
      int wc = n - DEC_LAT;
      int r = n - PAIR_LAT;
      dec_anyset[l]  = word_h[hi(n-1)][l] != 0;
      dec_count[l]   = COUNT_W'(word_h[hi(wc)][l]);
      dec_nonmono[l] = model_nonmono(wc);
      dec_overrun[l] = word_h[hi(wc)][l] == 256;
      pair_valid[l]  = rise_h[hi(r)][l];
      pair_main[l]   = STAMP_W'(((r % STAMP_MOD) + STAMP_MOD) % STAMP_MOD);
      pair_ps[l]     = STAMP_W'(model_ps(r));
      pair_ok[l]     = model_pair_ok(r);
    end
  endtask

  // ==========================================================================
  // Queue, trigger, credits and banks
  // ==========================================================================
  tmu_job_t jobs_q       [$];
  int       trig_at;
  int       abort_at;
  int       pop_cycle;
  int       pops;
  bit       credit_hold;
  bit       bank_hold;
  int       credit_due   [$];
  int       bank_due     [$];
  int       tokens_out;
  int       missed_count;
  int       osc_run;
  bit       clear0_q;
  int       release_q    [$];

  typedef struct {
    tmu_meas_t token;
    int        cycle;
  } got_t;

  got_t got_q[$];

  task automatic drive_step(input int n);
    head_valid    = jobs_q.size() > 0;
    head_job      = (jobs_q.size() > 0) ? jobs_q[0] : '0;
    trigger       = (n == trig_at);
    abort         = (n == abort_at);

    credit_return = 1'b0;
    if (!credit_hold && credit_due.size() > 0 && credit_due[0] <= n) begin
      void'(credit_due.pop_front());
      credit_return = 1'b1;
      tokens_out--;
    end
    bank_release = 1'b0;
    if (!bank_hold && bank_due.size() > 0 && bank_due[0] <= n) begin
      void'(bank_due.pop_front());
      bank_release = 1'b1;
    end

    if (meas_valid) begin
      got_t g;
      g.token = meas;
      g.cycle = n;
      got_q.push_back(g);
      credit_due.push_back(n + 2);
      tokens_out++;
      if (tokens_out > ASM_SLOTS) fail("more tokens outstanding than assembler slots");
      if (meas.end_of_job) bank_due.push_back(n + 5);
    end
    if (missed_trig) missed_count++;
  endtask

  // Combinational outputs of cycle n, sampled late in the cycle
  task automatic sample_step(input int n);
    if (pop) begin
      if (!head_valid) fail("pop without a head");
      else void'(jobs_q.pop_front());
      pop_cycle = n;
      pops++;
      if (cal_grant) fail("calibration grant in the pop cycle");
    end
    if (job_boundary != (!busy && !pop)) fail("job boundary mismatch");
    osc_run = (&line_osc && line_clear == '0) ? osc_run + 1 : 0;
    if (cal_grant) begin
      if (busy) fail("calibration grant while a job holds the lines");
      if (osc_run <= SETTLE_CYCLES) fail("calibration grant before the oscillator settled");
      if (!cal_want) fail("calibration grant without a request");
    end
    if (busy && (line_osc != '0)) fail("oscillator selected during a job");
    if (clear0_q && !line_clear[0] && busy) release_q.push_back(n);
    clear0_q = line_clear[0];
  endtask

  initial begin
    cyc           = 0;
    errors        = 0;
    checks        = 0;
    trig_at       = -1;
    abort_at      = -1;
    credit_hold   = 1'b0;
    bank_hold     = 1'b0;
    tokens_out    = 0;
    missed_count  = 0;
    osc_run       = 0;
    clear0_q      = 1'b1;
    pops          = 0;
    cal_want      = 1'b0;
    swap_pending  = 1'b0;
    head_valid    = 1'b0;
    head_job      = '0;
    trigger       = 1'b0;
    abort         = 1'b0;
    credit_return = 1'b0;
    bank_release  = 1'b0;
    level         = '0;
    rise          = '0;
    dec_anyset    = '0;
    dec_count     = '0;
    dec_nonmono   = '0;
    dec_overrun   = '0;
    coarse_count  = '0;
    pair_valid    = '0;
    pair_main     = '0;
    pair_ps       = '0;
    pair_ok       = '0;
    for (int k = 0; k < HIST; k++) begin
      sel_h[k]  = '0;
      inv_h[k]  = '0;
      osc_h[k]  = '0;
      clr_h[k]  = '1;
      samp_h[k] = '0;
      lvl_h[k]  = '0;
      rise_h[k] = '0;
      for (int l = 0; l < NUM_LINES; l++) word_h[k][l] = 0;
    end
    for (int l = 0; l < NUM_LINES; l++) open_from[l] = 0;
    forever begin
      @(negedge clk);
      macro_step(cyc);
      drive_step(cyc);
      #0.5;
      sample_step(cyc);
    end
  end

  // ==========================================================================
  // Expected tokens
  // ==========================================================================
  typedef struct {
    bit       is_end;
    int       rep;
    int       mode;
    int       tag;
    tmu_err_e code;
    int       end_edge;
    bit [2:0] used;
    longint   te[NUM_LINES];
    bit       check_edges;
    bit       guard;
    bit       coarse;
    int       retries;
    int       rise_late[NUM_LINES];
  } exp_t;

  exp_t exp_q[$];

  typedef struct {
    int count;
    int r;
    int c;
    int word;
  } cap_t;

  // Capture of an edge at te on a line whose gate opened well before it
  function automatic cap_t model_capture(input longint te);
    /*verilator no_inline_task*/
    cap_t   cap;
    longint n0 = te / T_FS + 1;
    longint cnt = (n0 * T_FS - te) / TAP_FS;
    cap.word = int'(n0);
    if (cnt == 0) begin
      cap.word = int'(n0) + 1;
      cnt      = (longint'(cap.word) * T_FS - te) / TAP_FS;
    end
    cap.count = (cnt > 256) ? 256 : int'(cnt);
    cap.r     = int'(n0) + 1;
    cap.c     = cap.word + 1;
    return cap;
  endfunction

  function automatic exp_t meas_exp(input int rep, input tmu_job_t job, input longint t0,
                                    input longint t1, input longint t2, input bit guard,
                                    input bit coarse, input bit check);
    /*verilator no_inline_task*/
    exp_t e;
    e.is_end      = 1'b0;
    e.rep         = rep;
    e.mode        = int'(job.mode);
    e.tag         = int'(job.tag);
    e.code        = ERR_NONE;
    e.end_edge    = 0;
    e.used        = mode_is_ratio(job.mode) ? 3'b111 : 3'b011;
    e.te[0]       = t0;
    e.te[1]       = t1;
    e.te[2]       = t2;
    e.check_edges = check;
    e.guard       = guard;
    e.coarse      = coarse;
    e.retries     = 0;
    e.rise_late   = '{0, 0, 0};
    return e;
  endfunction

  function automatic exp_t end_exp(input int rep, input tmu_job_t job, input tmu_err_e code,
                                   input int end_edge, input int retries = 0);
    /*verilator no_inline_task*/
    exp_t e;
    e.is_end      = 1'b1;
    e.used        = '0;
    e.te[0]       = 0;
    e.te[1]       = 0;
    e.te[2]       = 0;
    e.check_edges = 1'b0;
    e.guard       = 1'b0;
    e.coarse      = 1'b0;
    e.rep         = rep;
    e.mode        = int'(job.mode);
    e.tag         = int'(job.tag);
    e.code        = code;
    e.end_edge    = end_edge;
    e.retries     = retries;
    e.rise_late   = '{0, 0, 0};
    return e;
  endfunction

  task automatic check_token(input string name, input int idx, input got_t g, input exp_t e);
    tmu_meas_t m = g.token;
    string     where = $sformatf("%s token %0d (cycle %0d)", name, idx, g.cycle);
    checks++;
    if (m.end_of_job != e.is_end) begin
      fail($sformatf(
           "%s: end_of_job %0d, expected %0d (rep %0d)", where, m.end_of_job, e.is_end, m.rep));
      return;
    end
    if (int'(m.rep) != e.rep) fail($sformatf("%s: rep %0d, expected %0d", where, m.rep, e.rep));
    if (int'(m.mode) != e.mode)
      fail($sformatf("%s: mode %0d, expected %0d", where, m.mode, e.mode));
    if (int'(m.tag) != e.tag) fail($sformatf("%s: tag %0d, expected %0d", where, m.tag, e.tag));
    if (int'(m.retries) != e.retries) begin
      fail($sformatf("%s: retries %0d, expected %0d", where, m.retries, e.retries));
    end
    if (m.report != 1'b1 || m.hist_shift != 6'd3) fail($sformatf("%s: report or shift", where));
    if (e.is_end) begin
      if (m.end_code != e.code) begin
        fail($sformatf("%s: end code %0d, expected %0d", where, m.end_code, e.code));
      end
      if (int'(m.end_edge) != e.end_edge) begin
        fail($sformatf("%s: end edge %0d, expected %0d", where, m.end_edge, e.end_edge));
      end
      if (m.edge_valid != '0 || m.flags != '0) fail($sformatf("%s: end token fields", where));
    end else begin
      cap_t caps           [NUM_LINES];
      int   rmin = 1 << 30;
      int   span;
      bit   range = 1'b0;
      if (m.edge_valid != e.used) fail($sformatf("%s: edge_valid %b", where, m.edge_valid));
      if (m.flags.code != 1'b0) fail($sformatf("%s: code flag set", where));
      if (m.flags.guard != e.guard) begin
        fail($sformatf("%s: guard %0d, expected %0d", where, m.flags.guard, e.guard));
      end
      if (m.flags.coarse != e.coarse) begin
        fail($sformatf("%s: coarse %0d, expected %0d", where, m.flags.coarse, e.coarse));
      end
      for (int l = 0; l < NUM_LINES; l++) begin
        if (e.used[l]) begin
          caps[l]   = model_capture(e.te[l]);
          caps[l].r = caps[l].r + e.rise_late[l];
          if (caps[l].r < rmin) rmin = caps[l].r;
        end
      end
      for (int l = 0; l < NUM_LINES; l++) begin
        if (e.used[l]) begin
          span = caps[l].r - rmin;
          if (span >= SPAN_MAX) begin
            span  = SPAN_MAX;
            range = 1'b1;
          end
          if (e.check_edges) begin
            if (int'(m.edges[l].count) != caps[l].count) begin
              fail($sformatf(
                   "%s: line %0d count %0d, expected %0d", where, l, m.edges[l].count, caps[l].count
                   ));
            end
            if (int'(m.edges[l].span) != span) begin
              fail($sformatf("%s: line %0d span %0d, expected %0d", where, l, m.edges[l].span, span
                   ));
            end
            if (int'(m.edges[l].stamp_main) != (caps[l].r % STAMP_MOD)) begin
              fail($sformatf(
                   "%s: line %0d stamp_main %0d, expected %0d",
                   where,
                   l,
                   m.edges[l].stamp_main,
                   caps[l].r % STAMP_MOD
                   ));
            end
            if (int'(m.edges[l].stamp_ps) != model_ps(caps[l].r)) begin
              fail($sformatf("%s: line %0d stamp_ps %0d", where, l, m.edges[l].stamp_ps));
            end
            if (m.edges[l].pair_ok != model_pair_ok(caps[l].r)) begin
              fail($sformatf("%s: line %0d pair_ok %0d", where, l, m.edges[l].pair_ok));
            end
            if (m.edges[l].nonmono != model_nonmono(caps[l].word)) begin
              fail($sformatf("%s: line %0d nonmono %0d", where, l, m.edges[l].nonmono));
            end
            if (m.edges[l].overrun != (caps[l].count == 256)) begin
              fail($sformatf("%s: line %0d overrun %0d", where, l, m.edges[l].overrun));
            end
          end
        end else if (m.edges[l] != '0) begin
          fail($sformatf("%s: unused line %0d not zero", where, l));
        end
      end
      if (e.check_edges && (m.flags.range != range)) begin
        fail($sformatf("%s: range %0d, expected %0d", where, m.flags.range, range));
      end
    end
  endtask

  // Scenarios hand the comparison to one checker process
  string fin_name;
  int    fin_max;
  bit    fin_busy;
  event  fin_req;

  task automatic finish_scenario(input string name, input int max_cycles);
    fin_name = name;
    fin_max  = max_cycles;
    fin_busy = 1'b1;
    ->fin_req;
    wait (!fin_busy);
  endtask

  initial begin
    fin_busy = 1'b0;
    forever begin
      @(fin_req);
      check_scenario(fin_name, fin_max);
      fin_busy = 1'b0;
    end
  end

  // Waits for every expected token and an idle sequencer, then compares
  task automatic check_scenario(input string name, input int max_cycles);
    int start = cyc;
    int count_before = errors;
    while (((got_q.size() < exp_q.size()) || busy || (jobs_q.size() > 0))
           && (cyc - start < max_cycles)) begin
      @(posedge clk);
    end
    repeat (12) @(posedge clk);
    if (got_q.size() != exp_q.size()) begin
      fail($sformatf("%s: %0d tokens, expected %0d", name, got_q.size(), exp_q.size()));
    end
    for (int k = 0; k < got_q.size() && k < exp_q.size(); k++) begin
      check_token(name, k, got_q[k], exp_q[k]);
    end
    if (busy) fail($sformatf("%s: sequencer still busy", name));
    if (errors == count_before) $display("PASS %s (%0d tokens)", name, got_q.size());
    else $display("FAIL %s", name);
    got_q.delete();
    exp_q.delete();
    for (int l = 0; l < NUM_LINES; l++) force_low_edge[l].delete();
    trig_at  = -1;
    abort_at = -1;
  endtask

  // ==========================================================================
  // Job helpers
  // ==========================================================================
  function automatic tmu_job_t mk_job(input int mode, input int start_ch, input bit start_fall,
                                      input int start_ord, input int stop_ch, input bit stop_fall,
                                      input int stop_ord, input int reps, input int lead,
                                      input int timeout, input bit trig, input int tag);
    /*verilator no_inline_task*/
    tmu_job_t job = '0;
    job.mode             = tmu_mode_e'(mode);
    job.trig_wait        = trig;
    job.report           = 1'b1;
    job.hist_shift       = 6'd3;
    job.tag              = TAG_W'(tag);
    job.start.pin        = PIN_W'(start_ch >> 1);
    job.start.comparator = start_ch[0];
    job.start.falling    = start_fall;
    job.start.ordinal    = ORD_W'(start_ord);
    job.stop.pin         = PIN_W'(stop_ch >> 1);
    job.stop.comparator  = stop_ch[0];
    job.stop.falling     = stop_fall;
    job.stop.ordinal     = ORD_W'(stop_ord);
    job.reps             = REPS_W'(reps);
    job.lead             = LEAD_W'(lead);
    job.timeout          = TIMEOUT_W'(timeout);
    return job;
  endfunction

  // Pushes a job into an idle sequencer and returns its pop cycle
  task automatic start_job(input tmu_job_t job, output int p);
    int count_before = pops;
    clear_pins();
    @(posedge clk);
    jobs_q.push_back(job);
    while (pops == count_before) @(posedge clk);
    p = pop_cycle;
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  tmu_job_t job;
  int       p;
  real      b;

  // Together modes, one edge pair per repetition
  task automatic sc_together(input string name, input int mode, input bit falling);
    job = mk_job(mode, 2, falling, 1, 3, falling, 1, 3, 0, 400, 0, 8'h10 + mode);
    start_job(job, p);
    b = real'(p);
    for (int k = 0; k < 4; k++) begin
      if (!falling) begin
        add_pulse(2, b + 20.3 + 40 * k, b + 35.3 + 40 * k);
        add_pulse(3, b + 25.7 + 40 * k, b + 40.7 + 40 * k);
      end else begin
        add_pulse(2, b + 10.5 + 40 * k, b + 30.3 + 40 * k);
        add_pulse(3, b + 12.5 + 40 * k, b + 34.9 + 40 * k);
      end
    end
    for (int k = 0; k < 3; k++) begin
      if (!falling)
        exp_q.push_back(meas_exp(
                        k + 1, job, at(b + 20.3 + 40 * k), at(b + 25.7 + 40 * k), 0, 0, 0, 1));
      else
        exp_q.push_back(meas_exp(
                        k + 1, job, at(b + 30.3 + 40 * k), at(b + 34.9 + 40 * k), 0, 0, 0, 1));
    end
    exp_q.push_back(end_exp(3, job, ERR_NONE, 0));
    finish_scenario(name, 400);
  endtask

  // Repeating two-channel interval at 50 ns, one measurement per period
  // Repeating two-channel interval, one measurement per period. The 50 ns
  // period is 18 clocks, the longer one sweeps the edges over the clock phase.
  task automatic sc_throughput(input string name, input longint period_fs, input int clocks);
    localparam int REPS = 60;
    longint first;
    longint high_fs = period_fs / 2;
    int     first_cycle;
    int     last_cycle;
    job = mk_job(MODE_PROP, 0, 0, 1, 5, 0, 1, REPS, 0, 100, 0, 8'h22);
    start_job(job, p);
    first = at(real'(p) + 20.37);
    for (int k = 0; k < REPS + 2; k++) begin
      pin_t[0].push_back(first + k * period_fs);
      pin_t[0].push_back(first + k * period_fs + high_fs);
      pin_t[5].push_back(first + k * period_fs + 19_000_000);
      pin_t[5].push_back(first + k * period_fs + 19_000_000 + high_fs);
    end
    for (int k = 0; k < REPS; k++) begin
      exp_q.push_back(
        meas_exp(k + 1, job, first + k * period_fs, first + k * period_fs + 19_000_000, 0, 0, 0, 1
        ));
    end
    exp_q.push_back(end_exp(REPS, job, ERR_NONE, 0));
    while (got_q.size() < REPS && cyc - p < 3000) @(posedge clk);
    if (got_q.size() >= REPS) begin
      first_cycle = got_q[0].cycle;
      last_cycle  = got_q[REPS-1].cycle;
      if (last_cycle - first_cycle > (REPS - 1) * clocks + 1) begin
        fail($sformatf("%s: %0d tokens took %0d clocks", name, REPS, last_cycle - first_cycle));
      end else begin
        $display("INFO %s: %0d measurements in %0d clocks", name, REPS,
                 last_cycle - first_cycle + clocks);
      end
    end
    finish_scenario(name, 3000);
  endtask

  task automatic sc_width();
    job = mk_job(MODE_WIDTH, 4, 0, 1, 4, 1, 1, 3, 0, 400, 0, 8'h30);
    start_job(job, p);
    b = real'(p);
    add_clock(4, b + 20.5, 40, 12, 4);
    for (int k = 0; k < 3; k++)
      exp_q.push_back(meas_exp(k + 1, job, at(b + 20.5 + 40 * k), at(b + 32.5 + 40 * k), 0, 0, 0, 1
                      ));
    exp_q.push_back(end_exp(3, job, ERR_NONE, 0));
    finish_scenario("mode3_width", 400);
  endtask

  task automatic sc_period();
    job = mk_job(MODE_PERIOD, 6, 0, 1, 6, 0, 1, 3, 0, 400, 0, 8'h40);
    start_job(job, p);
    b = real'(p);
    add_clock(6, b + 20.6, 20, 10, 7);
    for (int k = 0; k < 3; k++)
      exp_q.push_back(meas_exp(k + 1, job, at(b + 20.6 + 40 * k), at(b + 40.6 + 40 * k), 0, 0, 0, 1
                      ));
    exp_q.push_back(end_exp(3, job, ERR_NONE, 0));
    finish_scenario("mode4_period_same_channel", 400);
  endtask

  task automatic sc_duty();
    job = mk_job(MODE_DUTY, 7, 0, 1, 0, 0, 0, 2, 0, 400, 0, 8'h50);
    start_job(job, p);
    b = real'(p);
    add_clock(7, b + 20.2, 30, 12, 5);
    for (int k = 0; k < 2; k++) begin
      exp_q.push_back(
        meas_exp(
        k + 1, job, at(b + 20.2 + 60 * k), at(b + 32.2 + 60 * k), at(b + 50.2 + 60 * k), 0, 0, 1));
    end
    exp_q.push_back(end_exp(2, job, ERR_NONE, 0));
    finish_scenario("mode5_duty", 400);
  endtask

  task automatic sc_freq();
    job = mk_job(MODE_FREQ, 8, 1, 1, 0, 0, 0, 2, 0, 400, 0, 8'h60);
    start_job(job, p);
    b = real'(p);
    for (int k = 0; k < 5; k++) add_pulse(8, b + 10.2 + 30 * k, b + 28.4 + 30 * k);
    for (int k = 0; k < 2; k++) begin
      exp_q.push_back(
        meas_exp(
        k + 1, job, at(b + 28.4 + 60 * k), at(b + 40.2 + 60 * k), at(b + 58.4 + 60 * k), 0, 0, 1));
    end
    exp_q.push_back(end_exp(2, job, ERR_NONE, 0));
    finish_scenario("mode6_freq_falling", 400);
  endtask

  task automatic sc_ordinal();
    job = mk_job(MODE_RISE, 9, 0, 2, 10, 0, 3, 2, 0, 400, 0, 8'h70);
    start_job(job, p);
    b = real'(p);
    add_clock(9, b + 20.3, 20, 10, 9);
    add_clock(10, b + 23.6, 20, 10, 9);
    for (int j = 0; j < 2; j++) begin
      exp_q.push_back(
        meas_exp(
        j + 1, job, at(b + 20.3 + 20 * (1 + 3 * j)), at(b + 23.6 + 20 * (2 + 3 * j)), 0, 0, 0, 1));
    end
    exp_q.push_back(end_exp(2, job, ERR_NONE, 0));
    finish_scenario("ordinal_start2_stop3", 400);
  endtask

  // Start line must wait for the stop counted with ordinal 3
  task automatic sc_period_ordinal3();
    job = mk_job(MODE_PERIOD, 11, 0, 1, 11, 0, 3, 2, 0, 400, 0, 8'h71);
    start_job(job, p);
    b = real'(p);
    add_clock(11, b + 20.45, 14, 7, 10);
    for (int j = 0; j < 2; j++) begin
      exp_q.push_back(
        meas_exp(
        j + 1, job, at(b + 20.45 + 14 * (4 * j)), at(b + 20.45 + 14 * (4 * j + 3)), 0, 0, 0, 1));
    end
    exp_q.push_back(end_exp(2, job, ERR_NONE, 0));
    finish_scenario("period_stop_ordinal3_start_waits", 400);
  endtask

  task automatic sc_stop_first();
    job = mk_job(MODE_PROP, 12, 0, 1, 13, 0, 1, 2, 10, 400, 0, 8'h80);
    start_job(job, p);
    b = real'(p);
    add_clock(13, b + 20.7, 40, 10, 3);
    add_clock(12, b + 23.9, 40, 10, 3);
    for (int k = 0; k < 2; k++) begin
      exp_q.push_back(meas_exp(k + 1, job, at(b + 23.9 + 40 * k), at(b + 20.7 + 40 * k), 0, 0, 0, 1
                      ));
    end
    exp_q.push_back(end_exp(2, job, ERR_NONE, 0));
    finish_scenario("stop_before_start_within_lead", 400);
  endtask

  task automatic sc_stale_stop();
    job = mk_job(MODE_PROP, 12, 0, 1, 13, 0, 1, 2, 3, 400, 0, 8'h81);
    start_job(job, p);
    b = real'(p);
    add_clock(13, b + 20.7, 40, 10, 4);
    add_clock(12, b + 40.9, 40, 10, 3);
    for (int k = 0; k < 2; k++) begin
      exp_q.push_back(meas_exp(k + 1, job, at(b + 40.9 + 40 * k), at(b + 60.7 + 40 * k), 0, 0, 0, 1
                      ));
    end
    exp_q.push_back(end_exp(2, job, ERR_NONE, 0));
    finish_scenario("stale_stop_discarded", 400);
  endtask

  // Stop edge inside the settling window of a chained line. Where every
  // attempt meets a guard, the retries run until the timeout.
  task automatic sc_settle_guard();
    job = mk_job(MODE_WIDTH, 14, 0, 1, 14, 1, 1, 1, 0, 400, 0, 8'h90);
    start_job(job, p);
    b = real'(p);
    add_clock(14, b + 20.5, 40, 3, 3);
    exp_q.push_back(end_exp(0, job, ERR_MISSING_EDGE, 0, 3));
    finish_scenario("settle_guard_same_channel_short_pulse", 600);

    job = mk_job(MODE_PERIOD, 15, 0, 1, 1, 0, 1, 1, 0, 400, 0, 8'h91);
    start_job(job, p);
    b = real'(p);
    add_clock(15, b + 20.5, 40, 10, 3);
    add_clock(1, b + 22.8, 40, 10, 3);
    exp_q.push_back(end_exp(0, job, ERR_MISSING_EDGE, 0, 3));
    finish_scenario("settle_guard_other_channel", 600);

    // Second rise of the same source inside the settling window
    job = mk_job(MODE_PERIOD, 12, 0, 1, 12, 0, 1, 1, 0, 400, 0, 8'h92);
    start_job(job, p);
    b = real'(p);
    add_pulse(12, b + 20.5, b + 21.5);
    add_pulse(12, b + 22.9, b + 23.6);
    add_pulse(12, b + 40.5, b + 45.5);
    add_pulse(12, b + 60.5, b + 65.5);
    exp_q.push_back(meas_exp(1, job, at(b + 40.5), at(b + 60.5), 0, 0, 0, 1));
    exp_q.push_back(end_exp(1, job, ERR_NONE, 0, 1));
    finish_scenario("settle_second_rise_guard", 400);

    // Rise of another source in the arm cycle of the chained line
    job = mk_job(MODE_WIDTH, 13, 0, 1, 11, 1, 1, 1, 0, 400, 0, 8'h93);
    start_job(job, p);
    b = real'(p);
    add_pulse(11, b + 10.5, b + 20.7);
    add_pulse(13, b + 20.5, b + 27.5);
    add_pulse(11, b + 30.5, b + 47.5);
    exp_q.push_back(end_exp(0, job, ERR_MISSING_EDGE, 0, 1));
    finish_scenario("chained_arm_cycle_rise_guard", 600);
  endtask

  task automatic sc_missing_edge();
    job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 3, 0, 150, 0, 8'hA0);
    start_job(job, p);
    b = real'(p);
    add_clock(2, b + 20.3, 40, 15, 4);
    add_pulse(3, b + 25.7, b + 40.7);
    exp_q.push_back(meas_exp(1, job, at(b + 20.3), at(b + 25.7), 0, 0, 0, 1));
    exp_q.push_back(end_exp(1, job, ERR_MISSING_EDGE, 1));
    finish_scenario("timeout_missing_edge", 600);
  endtask

  task automatic sc_missing_trigger();
    int missed_before;
    int end_cycle;
    @(posedge clk);
    missed_before = missed_count;
    trig_at       = cyc + 3;
    repeat (6) @(posedge clk);
    job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, 60, 1, 8'hB0);
    start_job(job, p);
    trig_at = p + 2;
    exp_q.push_back(end_exp(0, job, ERR_MISSING_TRIGGER, 0));
    while (got_q.size() == 0 && cyc - p < 200) @(posedge clk);
    end_cycle = (got_q.size() > 0) ? got_q[0].cycle : -1;
    if (end_cycle < p + 60 || end_cycle > p + 64) begin
      fail($sformatf("missing trigger ended in cycle %0d, pop %0d, timeout 60", end_cycle, p));
    end
    finish_scenario("trigger_early_missed_then_missing", 300);
    if (missed_count - missed_before != 2) begin
      fail($sformatf("missed triggers %0d, expected 2", missed_count - missed_before));
    end
  endtask

  task automatic sc_trigger_arm();
    int missed_before = missed_count;
    int released = -1;
    job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, 1000, 1, 8'hB1);
    start_job(job, p);
    b       = real'(p);
    trig_at = p + 20;
    add_pulse(2, b + 40.3, b + 50);
    add_pulse(3, b + 45.7, b + 55);
    exp_q.push_back(meas_exp(1, job, at(b + 40.3), at(b + 45.7), 0, 0, 0, 1));
    exp_q.push_back(end_exp(1, job, ERR_NONE, 0));
    while (cyc < p + 19) begin
      @(negedge clk);
      if (cyc >= p + 5 && !wait_trig) fail("ready trigger job does not show wait_trig");
      if (!line_clear[0]) fail("line released before the trigger");
    end
    while (cyc < p + 30) begin
      @(negedge clk);
      if (!line_clear[0] && released < 0) released = cyc;
    end
    if (released != p + 20 + TRIG_TO_ARM + 1) begin
      fail($sformatf("line 0 released in cycle %0d, trigger in %0d", released, p + 20));
    end
    trig_at = p + 42;
    finish_scenario("trigger_arms_job", 400);
    if (missed_count - missed_before != 1) fail("trigger during the run not counted as missed");
  endtask

  task automatic sc_abort();
    job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, 1000, 1, 8'hC0);
    start_job(job, p);
    abort_at = p + 30;
    exp_q.push_back(end_exp(0, job, ERR_ABORTED, 0));
    finish_scenario("abort_waiting_job", 200);

    job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 10, 0, 1000, 0, 8'hC1);
    start_job(job, p);
    b = real'(p);
    add_clock(2, b + 20.3, 40, 15, 5);
    add_clock(3, b + 30.7, 40, 15, 5);
    abort_at = p + 104;
    for (int k = 0; k < 2; k++)
      exp_q.push_back(meas_exp(k + 1, job, at(b + 20.3 + 40 * k), at(b + 30.7 + 40 * k), 0, 0, 0, 1
                      ));
    exp_q.push_back(end_exp(2, job, ERR_ABORTED, 0));
    finish_scenario("abort_running_job", 400);

    // Abort in the cycle the job leaves the queue
    job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, 1000, 1, 8'hC2);
    clear_pins();
    @(posedge clk);
    #0.2;
    jobs_q.push_back(job);
    abort_at = cyc;
    exp_q.push_back(end_exp(0, job, ERR_ABORTED, 0));
    finish_scenario("abort_in_pop_cycle", 200);
  endtask

  // Arms wait for credits, and the wait is not counted in the timeout
  task automatic sc_credits();
    localparam int REPS = 7;
    longint first;
    longint period_fs = 50_000_000;
    int     release_cycle;
    credit_hold = 1'b1;
    job         = mk_job(MODE_PROP, 0, 0, 1, 5, 0, 1, REPS, 0, 40, 0, 8'hD0);
    start_job(job, p);
    first = at(real'(p) + 20.37);
    for (int k = 0; k < 12; k++) begin
      pin_t[0].push_back(first + k * period_fs);
      pin_t[0].push_back(first + k * period_fs + 25_000_000);
      pin_t[5].push_back(first + k * period_fs + 19_000_000);
      pin_t[5].push_back(first + k * period_fs + 44_000_000);
    end
    release_cycle = int'((first + 6 * period_fs) / T_FS) + 3;
    for (int k = 0; k < 4; k++)
      exp_q.push_back(
        meas_exp(k + 1, job, first + k * period_fs, first + k * period_fs + 19_000_000, 0, 0, 0, 1
        ));
    for (int k = 4; k < REPS; k++) begin
      exp_q.push_back(meas_exp(
                      k + 1,
                      job,
                      first + (k + 3) * period_fs,
                      first + (k + 3) * period_fs + 19_000_000,
                      0,
                      0,
                      0,
                      1
                      ));
    end
    exp_q.push_back(end_exp(REPS, job, ERR_NONE, 0));
    while (cyc < release_cycle) @(posedge clk);
    #0.2;
    if (got_q.size() != 4)
      fail($sformatf("credits: %0d tokens before credit return", got_q.size()));
    credit_hold = 1'b0;
    finish_scenario("credits_exhausted_arm_delayed", 600);
  endtask

  task automatic sc_min_times();
    // Low 6T and high 6T, one measurement per 12T
    job = mk_job(MODE_PROP, 9, 0, 1, 10, 0, 1, 8, 0, 400, 0, 8'hE0);
    start_job(job, p);
    b = real'(p);
    add_clock(9, b + 20.4, 12.07, 6, 10);
    add_clock(10, b + 22.9, 12.07, 6, 10);
    for (int k = 0; k < 8; k++) begin
      exp_q.push_back(meas_exp(
                      k + 1, job, at(b + 20.4 + 12.07 * k), at(b + 22.9 + 12.07 * k), 0, 0, 0, 1));
    end
    exp_q.push_back(end_exp(8, job, ERR_NONE, 0));
    finish_scenario("min_low_6T_period_12T", 400);

    // High 11T in mode 3 at three phases
    job = mk_job(MODE_WIDTH, 4, 0, 1, 4, 1, 1, 3, 0, 400, 0, 8'hE1);
    start_job(job, p);
    b = real'(p);
    add_pulse(4, b + 20.05, b + 31.05);
    add_pulse(4, b + 50.5, b + 61.5);
    add_pulse(4, b + 80.997, b + 91.997);
    exp_q.push_back(meas_exp(1, job, at(b + 20.05), at(b + 31.05), 0, 0, 0, 1));
    exp_q.push_back(meas_exp(2, job, at(b + 50.5), at(b + 61.5), 0, 0, 0, 1));
    exp_q.push_back(meas_exp(3, job, at(b + 80.997), at(b + 91.997), 0, 0, 0, 1));
    exp_q.push_back(end_exp(3, job, ERR_NONE, 0));
    finish_scenario("min_high_11T_mode3", 400);

    // High and low 11T in mode 5
    job = mk_job(MODE_DUTY, 7, 0, 1, 0, 0, 0, 2, 0, 400, 0, 8'hE2);
    start_job(job, p);
    b = real'(p);
    add_clock(7, b + 20.3, 22, 11, 5);
    for (int k = 0; k < 2; k++) begin
      exp_q.push_back(
        meas_exp(
        k + 1, job, at(b + 20.3 + 44 * k), at(b + 31.3 + 44 * k), at(b + 42.3 + 44 * k), 0, 0, 1));
    end
    exp_q.push_back(end_exp(2, job, ERR_NONE, 0));
    finish_scenario("min_high_low_11T_mode5", 400);

    // High 6T in mode 3, the stop line has another source and does not settle
    job = mk_job(MODE_WIDTH, 4, 0, 1, 4, 1, 1, 3, 0, 400, 0, 8'hE4);
    start_job(job, p);
    b = real'(p);
    add_pulse(4, b + 20.05, b + 26.05);
    add_pulse(4, b + 50.5, b + 56.5);
    add_pulse(4, b + 80.997, b + 86.997);
    exp_q.push_back(meas_exp(1, job, at(b + 20.05), at(b + 26.05), 0, 0, 0, 1));
    exp_q.push_back(meas_exp(2, job, at(b + 50.5), at(b + 56.5), 0, 0, 0, 1));
    exp_q.push_back(meas_exp(3, job, at(b + 80.997), at(b + 86.997), 0, 0, 0, 1));
    exp_q.push_back(end_exp(3, job, ERR_NONE, 0));
    finish_scenario("min_high_6T_mode3", 400);

    // Duty cycle at 20 MHz, 9T high and 9T low, one measurement per two periods
    job = mk_job(MODE_DUTY, 7, 0, 1, 0, 0, 0, 3, 0, 400, 0, 8'hE5);
    start_job(job, p);
    b = real'(p);
    add_clock(7, b + 20.3, 18, 9, 7);
    for (int k = 0; k < 3; k++) begin
      exp_q.push_back(
        meas_exp(
        k + 1, job, at(b + 20.3 + 36 * k), at(b + 29.3 + 36 * k), at(b + 38.3 + 36 * k), 0, 0, 1));
    end
    exp_q.push_back(end_exp(3, job, ERR_NONE, 0));
    finish_scenario("duty_20mhz_9T", 400);

    // Low 3.8T before the edge gives a guard error, and no start edge follows
    // for the retry
    job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, 400, 0, 8'hE3);
    start_job(job, p);
    b = real'(p);
    add_pulse(2, b + 2.5, b + 25.5);
    add_pulse(2, b + 29.3, b + 39.5);
    add_pulse(3, b + 40.6, b + 50);
    exp_q.push_back(end_exp(0, job, ERR_MISSING_EDGE, 0, 1));
    finish_scenario("short_low_guard", 600);
  endtask

  task automatic sc_span();
    job = mk_job(MODE_PROP, 12, 0, 1, 13, 0, 1, 1, 0, 3000, 0, 8'hF0);
    start_job(job, p);
    b = real'(p);
    add_pulse(12, b + 20.3, b + 30);
    add_pulse(13, b + 20.3 + 2100, b + 30 + 2100);
    exp_q.push_back(meas_exp(1, job, at(b + 20.3), at(b + 20.3 + 2100), 0, 0, 0, 1));
    exp_q.push_back(end_exp(1, job, ERR_NONE, 0));
    finish_scenario("span_saturated_range", 3000);

    job = mk_job(MODE_PROP, 12, 0, 1, 13, 0, 1, 1, 0, 3000, 0, 8'hF1);
    start_job(job, p);
    b = real'(p);
    add_pulse(12, b + 20.3, b + 30);
    add_pulse(13, b + 20.3 + 2000, b + 30 + 2000);
    exp_q.push_back(meas_exp(1, job, at(b + 20.3), at(b + 20.3 + 2000), 0, 0, 0, 1));
    exp_q.push_back(end_exp(1, job, ERR_NONE, 0));
    finish_scenario("span_long_exact", 3000);
  endtask

  task automatic sc_no_rise();
    cap_t cap;
    job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, 400, 0, 8'hF2);
    start_job(job, p);
    b = real'(p);
    add_pulse(2, b + 20.3, b + 35);
    add_pulse(3, b + 25.7, b + 40);
    cap = model_capture(at(b + 20.3));
    force_low_edge[0].push_back(cap.r - 1);
    force_low_edge[0].push_back(cap.r);
    exp_q.push_back(meas_exp(1, job, 0, 0, 0, 0, 1, 0));
    exp_q.push_back(end_exp(1, job, ERR_NONE, 0));
    finish_scenario("capture_without_rise_coarse", 400);
  endtask

  task automatic sc_cal_and_resources();
    int p1;
    int t0;
    // Calibration holds the lines between jobs
    cal_want = 1'b1;
    repeat (12) @(posedge clk);
    if (!cal_grant) fail("calibration not granted while idle");
    sc_together("mode0_rise_from_calibration", MODE_RISE, 0);
    repeat (12) @(posedge clk);
    if (!cal_grant) fail("calibration not granted again after the job");
    cal_want = 1'b0;
    repeat (2) @(posedge clk);
    if (cal_grant || line_osc != '0 || line_clear != '1)
      fail("lines not returned after calibration");

    // A pending swap holds the queue
    swap_pending = 1'b1;
    job          = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, 60, 1, 8'h33);
    t0           = pops;
    jobs_q.push_back(job);
    repeat (30) @(posedge clk);
    if (pops != t0) fail("job popped while a swap is pending");
    @(negedge clk);
    swap_pending = 1'b0;
    exp_q.push_back(end_exp(0, job, ERR_MISSING_TRIGGER, 0));
    finish_scenario("swap_pending_holds_queue", 300);

    // Two banks, the third job waits for a release
    bank_hold = 1'b1;
    for (int k = 0; k < 3; k++) begin
      job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, 20, 1, 8'h34 + k);
      jobs_q.push_back(job);
      exp_q.push_back(end_exp(0, job, ERR_MISSING_TRIGGER, 0));
    end
    p1 = cyc;
    while (got_q.size() < 2 && cyc - p1 < 200) @(posedge clk);
    repeat (50) @(posedge clk);
    if (jobs_q.size() != 1) fail("third job started without a free statistics bank");
    @(negedge clk);
    bank_hold = 1'b0;
    finish_scenario("stats_banks_hold_queue", 400);
  endtask

  // Capture in the expiry cycle completes the repetition, one cycle later does not
  task automatic sc_expiry();
    localparam int TIMEOUT = 60;
    for (int late = 0; late < 2; late++) begin
      job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, TIMEOUT, 0, 8'hA1 + late);
      start_job(job, p);
      b = real'(p);
      add_pulse(2, b + 20.3, b + 35.5);
      add_pulse(3, b + TIMEOUT + 3.5 + late, b + TIMEOUT + 13.5 + late);
      if (late == 0) begin
        exp_q.push_back(meas_exp(1, job, at(b + 20.3), at(b + TIMEOUT + 3.5), 0, 0, 0, 1));
        exp_q.push_back(end_exp(1, job, ERR_NONE, 0));
      end else begin
        exp_q.push_back(end_exp(0, job, ERR_MISSING_EDGE, 1));
      end
      finish_scenario(late ? "capture_after_expiry_missing" : "capture_in_expiry_cycle", 300);
    end
  endtask

  // Abort in the cycle the last repetition completes has no effect
  task automatic sc_abort_at_completion();
    cap_t cap;
    for (int early = 0; early < 2; early++) begin
      job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, 400, 0, 8'hC3 + early);
      start_job(job, p);
      b = real'(p);
      add_pulse(2, b + 20.3, b + 35.5);
      add_pulse(3, b + 25.7, b + 40.5);
      cap      = model_capture(at(b + 25.7));
      abort_at = cap.c - early;
      if (early == 0) begin
        exp_q.push_back(meas_exp(1, job, at(b + 20.3), at(b + 25.7), 0, 0, 0, 1));
        exp_q.push_back(end_exp(1, job, ERR_NONE, 0));
      end else begin
        exp_q.push_back(end_exp(0, job, ERR_ABORTED, 0));
      end
      finish_scenario(early ? "abort_before_completion" : "abort_at_completion_ignored", 300);
    end
  endtask

  // ==========================================================================
  // Retries of guard-flagged attempts
  // ==========================================================================
  // A job without TRIG_WAIT that leaves the queue in p arms in a = p+5. Line 0
  // on a low level releases in R = p+6, and a rise seen in cycle n comes from
  // an edge between n-2 and n-1. A guard in g discards the attempt in g+1 and
  // arms it again in g+2.

  // First start rise in each cycle of line 0's release window
  task automatic sc_retry_window();
    int release_again;
    for (int k = 0; k < 4; k++) begin
      job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 2, 0, 400, 0, 8'h24 + k);
      start_job(job, p);
      b = real'(p);
      add_pulse(2, b + 4.5 + k, b + 7.5 + k);
      add_pulse(2, b + 20.3, b + 35.3);
      add_pulse(2, b + 60.3, b + 75.3);
      add_pulse(3, b + 25.7, b + 40.7);
      add_pulse(3, b + 65.7, b + 80.7);
      exp_q.push_back(meas_exp(1, job, at(b + 20.3), at(b + 25.7), 0, 0, 0, 1));
      exp_q.push_back(meas_exp(2, job, at(b + 60.3), at(b + 65.7), 0, 0, 0, 1));
      exp_q.push_back(end_exp(2, job, ERR_NONE, 0, 1));

      // Release in R, then again after the retry once the pulse has ended
      release_again = -1;
      while (cyc < p + 6) @(negedge clk);
      if (line_clear[0]) fail($sformatf("retry R+%0d: line 0 not released in p+6", k));
      while (cyc < p + 8 + k) @(negedge clk);
      while (cyc < p + 20) begin
        @(negedge clk);
        if (!line_clear[0] && release_again < 0) release_again = cyc;
      end
      if (release_again != p + 10 + k) begin
        fail($sformatf(
             "retry R+%0d: line 0 released again in p+%0d, expected p+%0d",
             k,
             release_again - p,
             10 + k
             ));
      end
      finish_scenario($sformatf("retry_start_rise_R%0d", k), 400);
    end
  endtask

  // Guard on the stop line in mode 2, released in p+7
  task automatic sc_retry_stop();
    job = mk_job(MODE_PROP, 4, 0, 1, 5, 0, 1, 1, 0, 400, 0, 8'h28);
    start_job(job, p);
    b = real'(p);
    add_pulse(4, b + 20.3, b + 35.3);
    add_pulse(5, b + 6.5, b + 8.5);
    add_pulse(5, b + 25.7, b + 40.7);
    exp_q.push_back(meas_exp(1, job, at(b + 20.3), at(b + 25.7), 0, 0, 0, 1));
    exp_q.push_back(end_exp(1, job, ERR_NONE, 0, 1));
    finish_scenario("retry_stop_guard_mode2", 400);
  endtask

  // The start of ordinal 2 is captured in g+1 and its rise is seen in g+2, so
  // the retry must not count that rise. Line 0 counts the rise of 10.3 and
  // releases in p+16, line 1 in p+17, and the stop rise of 17.5 in p+19 is g.
  task automatic sc_retry_rise_mask();
    cap_t cap;
    job = mk_job(MODE_PROP, 4, 0, 2, 5, 0, 1, 1, 0, 400, 0, 8'h29);
    start_job(job, p);
    b = real'(p);
    add_pulse(4, b + 10.3, b + 13.3);
    add_pulse(4, b + 18.3, b + 21.3);
    add_pulse(4, b + 30.3, b + 33.3);
    add_pulse(4, b + 45.3, b + 50);
    add_pulse(5, b + 17.5, b + 19.5);
    add_pulse(5, b + 50.7, b + 55);
    cap = model_capture(at(b + 18.3));
    if (cap.c != p + 20) fail("retry rise mask: start capture not in g+1");
    force_low_edge[0].push_back(cap.r - 1);
    exp_q.push_back(meas_exp(1, job, at(b + 45.3), at(b + 50.7), 0, 0, 0, 1));
    exp_q.push_back(end_exp(1, job, ERR_NONE, 0, 1));
    finish_scenario("retry_rise_of_dropped_capture", 400);
  endtask

  // Every line has captured in p+11, but the stop rise is seen only in p+12,
  // the last cycle of the stop window. Line 0 releases in p+6 and captures in
  // p+10, line 1 releases in p+9 once the stop is low and captures in p+11.
  task automatic sc_retry_window_end();
    cap_t cap;
    job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, 400, 0, 8'h2F);
    start_job(job, p);
    b = real'(p);
    add_pulse(2, b + 8.5, b + 10.5);
    add_pulse(2, b + 20.3, b + 35.3);
    add_pulse(3, b + 2, b + 6.5);
    add_pulse(3, b + 9.5, b + 11.5);
    add_pulse(3, b + 25.7, b + 40.7);
    cap = model_capture(at(b + 9.5));
    if (cap.c != p + 11) fail("retry window end: stop capture not in p+11");
    force_low_edge[1].push_back(cap.r - 1);
    exp_q.push_back(meas_exp(1, job, at(b + 20.3), at(b + 25.7), 0, 0, 0, 1));
    exp_q.push_back(end_exp(1, job, ERR_NONE, 0, 1));
    finish_scenario("retry_rise_in_last_window_cycle", 400);
  endtask

  // Guards of chained lines, a second rise in the settling window of mode 3
  // and a falling start edge in the release window of line 1 in mode 5
  task automatic sc_retry_chained();
    job = mk_job(MODE_WIDTH, 12, 0, 1, 12, 0, 1, 1, 0, 400, 0, 8'h2A);
    start_job(job, p);
    b = real'(p);
    add_pulse(12, b + 20.5, b + 21.5);
    add_pulse(12, b + 22.9, b + 23.6);
    add_pulse(12, b + 40.5, b + 45.5);
    add_pulse(12, b + 60.5, b + 65.5);
    exp_q.push_back(meas_exp(1, job, at(b + 40.5), at(b + 60.5), 0, 0, 0, 1));
    exp_q.push_back(end_exp(1, job, ERR_NONE, 0, 1));
    finish_scenario("retry_settle_guard_mode3", 400);

    job = mk_job(MODE_DUTY, 7, 0, 1, 0, 0, 0, 1, 0, 400, 0, 8'h2B);
    start_job(job, p);
    b = real'(p);
    add_pulse(7, b + 20.5, b + 21.7);
    add_clock(7, b + 40.3, 30, 12, 3);
    exp_q.push_back(meas_exp(1, job, at(b + 40.3), at(b + 52.3), at(b + 70.3), 0, 0, 1));
    exp_q.push_back(end_exp(1, job, ERR_NONE, 0, 1));
    finish_scenario("retry_chained_window_mode5", 400);
  endtask

  // Expiry in g, g+1 and g+2 ends the job, with the discard counted only when
  // it has happened. With the rise in R+1 line 0 captures in g+1.
  task automatic sc_retry_expiry();
    for (int timeout = 1; timeout <= 3; timeout++) begin
      job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, timeout, 0, 8'h2C + timeout);
      start_job(job, p);
      b = real'(p);
      add_pulse(2, b + 4.5, b + 7.5);
      add_pulse(2, b + 20.3, b + 35.3);
      add_pulse(3, b + 25.7, b + 40.7);
      exp_q.push_back(end_exp(0, job, ERR_MISSING_EDGE, 0, (timeout == 3) ? 1 : 0));
      finish_scenario($sformatf("retry_expiry_in_g%0d", timeout - 1), 200);
    end

    job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, 3, 0, 8'h30);
    start_job(job, p);
    b = real'(p);
    add_pulse(2, b + 5.5, b + 8.5);
    exp_q.push_back(end_exp(0, job, ERR_MISSING_EDGE, 1, 0));
    finish_scenario("retry_expiry_with_capture_in_g1", 200);

    // The retry keeps the timer of the first arm, so the stop comes too late
    job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, 20, 0, 8'h31);
    start_job(job, p);
    b = real'(p);
    add_pulse(2, b + 5.5, b + 8.5);
    add_pulse(2, b + 20.3, b + 35.3);
    add_pulse(3, b + 25.7, b + 40.7);
    exp_q.push_back(end_exp(0, job, ERR_MISSING_EDGE, 1, 1));
    finish_scenario("retry_keeps_timer", 200);
  endtask

  // Abort in g, g+1 and g+2 of a guard in R+1
  task automatic sc_retry_abort();
    for (int delay = 0; delay <= 2; delay++) begin
      job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, 400, 0, 8'h32 + delay);
      start_job(job, p);
      b = real'(p);
      add_pulse(2, b + 5.5, b + 8.5);
      add_pulse(2, b + 20.3, b + 35.3);
      add_pulse(3, b + 25.7, b + 40.7);
      abort_at = p + 7 + delay;
      exp_q.push_back(end_exp(0, job, ERR_ABORTED, 0, (delay == 2) ? 1 : 0));
      finish_scenario($sformatf("retry_abort_in_g%0d", delay), 200);
    end
  endtask

  // Repetition 4 holds the last credit when its attempt is discarded. Start
  // pulse 2 stays high to 14T, goes low for 2.4T and rises in R+1 of that
  // repetition, then stays high over pulse 3. Repetition 4 measures pulse 4,
  // and repetition 5 waits for a credit until pulse 6 has risen.
  task automatic sc_retry_credit_stall();
    localparam int REPS = 6;
    localparam int MEASURED[REPS] = '{0, 1, 2, 4, 7, 8};
    longint first;
    longint period_fs = 50_000_000;
    int     release_cycle;
    credit_hold = 1'b1;
    job         = mk_job(MODE_PROP, 0, 0, 1, 5, 0, 1, REPS, 0, 60, 0, 8'hD4);
    start_job(job, p);
    first = at(real'(p) + 20.37);
    for (int k = 0; k < 10; k++) begin
      if (k == 2) begin
        pin_t[0].push_back(first + k * period_fs);
        pin_t[0].push_back(first + k * period_fs + at(14));
        pin_t[0].push_back(first + k * period_fs + at(16.4));
        pin_t[0].push_back(first + (k + 1) * period_fs + 25_000_000);
      end else if (k != 3) begin
        pin_t[0].push_back(first + k * period_fs);
        pin_t[0].push_back(first + k * period_fs + 25_000_000);
      end
      pin_t[5].push_back(first + k * period_fs + 19_000_000);
      pin_t[5].push_back(first + k * period_fs + 44_000_000);
    end
    for (int k = 0; k < REPS; k++) begin
      exp_q.push_back(meas_exp(
                      k + 1,
                      job,
                      first + MEASURED[k] * period_fs,
                      first + MEASURED[k] * period_fs + 19_000_000,
                      0,
                      0,
                      0,
                      1
                      ));
    end
    exp_q.push_back(end_exp(REPS, job, ERR_NONE, 0, 1));
    release_cycle = int'((first + 6 * period_fs) / T_FS) + 3;
    while (cyc < release_cycle) @(posedge clk);
    #0.2;
    if (got_q.size() != 4) begin
      fail($sformatf("retry credit stall: %0d tokens before credit return", got_q.size()));
    end
    credit_hold = 1'b0;
    finish_scenario("retry_during_credit_stall", 600);
  endtask

  // ==========================================================================
  // Repetitions faster than the minimum signal times
  // ==========================================================================
  // Short pulses in mode 2 with credits returned promptly, so that every slot
  // is used again as early as the arm rules allow. Repetition k is armed in
  // a(k) = p+5+spacing*(k-1) and releases line 0 in a(k)+1 and line 1 in
  // a(k)+2. Its start rise is seen in a(k)+5 and its stop rise in a(k)+6,
  // each just after its release window, so it completes in a(k)+6 and the
  // next one is armed in a(k)+7. With late_level each edge comes a cycle
  // earlier and the synchronizer misses its first high sample, so the rise is
  // seen in the cycle after the capture. The repetition then completes in
  // a(k)+5, the earliest that the release windows allow.
  // The record of repetition k leaves the sequencer no later than the arm of
  // repetition k+3, which takes over its slot.
  task automatic sc_fast_reps(input bit late_level);
    localparam int REPS = 30;
    localparam int NUM_SLOTS = 3;
    int  spacing = late_level ? 6 : 7;
    real start_at = late_level ? 2.95 : 3.4;
    real start_high = late_level ? 1.55 : 1.5;
    int  slack;
    int  slack_min;
    release_q.delete();
    job = mk_job(MODE_PROP, 2, 0, 1, 3, 0, 1, REPS, 0, 40, 0, 8'hD8 + late_level);
    start_job(job, p);
    for (int k = 0; k < REPS + 1; k++) begin
      real  arm_at = real'(p + 5 + spacing * k);
      exp_t e;
      add_pulse(2, arm_at + start_at, arm_at + start_at + start_high);
      add_pulse(3, arm_at + start_at + 1.0, arm_at + start_at + 1.0 + start_high);
      if (late_level) begin
        force_low_edge[0].push_back(int'(arm_at) + 3);
        force_low_edge[1].push_back(int'(arm_at) + 4);
      end
      if (k < REPS) begin
        e = meas_exp(k + 1, job, at(arm_at + start_at), at(arm_at + start_at + 1.0), 0, 0, 0, 1);
        e.rise_late = late_level ? '{1, 1, 0} : '{0, 0, 0};
        exp_q.push_back(e);
      end
    end
    exp_q.push_back(end_exp(REPS, job, ERR_NONE, 0));
    while (got_q.size() < REPS && cyc - p < 2000) @(posedge clk);
    #0.2;

    // Arm cycles and slot reuse
    if (release_q.size() < REPS) begin
      fail($sformatf("fast reps: %0d line 0 releases", release_q.size()));
    end
    slack_min = 1 << 30;
    for (int k = 0; k < REPS && k < release_q.size(); k++) begin
      if (release_q[k] != p + 6 + spacing * k) begin
        fail($sformatf(
             "fast reps: rep %0d released line 0 in p+%0d, expected p+%0d",
             k + 1,
             release_q[k] - p,
             6 + spacing * k
             ));
      end
      if (k >= NUM_SLOTS && k - NUM_SLOTS < got_q.size()) begin
        slack = release_q[k] - 1 - got_q[k-NUM_SLOTS].cycle;
        if (slack < 0) begin
          fail(
            $sformatf(
            "fast reps: rep %0d armed before the record of rep %0d left", k + 1, k + 1 - NUM_SLOTS
            ));
        end
        if (slack < slack_min) slack_min = slack;
      end
    end
    $display("INFO fast reps every %0d clocks: slot free %0d clocks before its next arm", spacing,
             slack_min);
    finish_scenario(late_level ? "fast_reps_6T_late_level" : "fast_reps_7T", 600);
  endtask

  // Main reset in the middle of a job, then a job right after it
  task automatic sc_reset();
    job = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 5, 0, 400, 0, 8'h55);
    start_job(job, p);
    b = real'(p);
    add_clock(2, b + 20.3, 40, 15, 6);
    add_clock(3, b + 25.7, 40, 15, 6);
    while (cyc < p + 70) @(posedge clk);
    #0.3;
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (line_clear != '1 || busy || meas_valid || line_osc != '0) fail("outputs not reset");
    end
    jobs_q.delete();
    credit_due.delete();
    bank_due.delete();
    tokens_out = 0;
    got_q.delete();
    @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    job   = mk_job(MODE_RISE, 2, 0, 1, 3, 0, 1, 1, 0, 400, 0, 8'h56);
    start_job(job, p);
    b = real'(p);
    add_pulse(2, b + 20.3, b + 35);
    add_pulse(3, b + 25.7, b + 40);
    exp_q.push_back(meas_exp(1, job, at(b + 20.3), at(b + 25.7), 0, 0, 0, 1));
    exp_q.push_back(end_exp(1, job, ERR_NONE, 0));
    finish_scenario("main_reset_mid_job", 400);
  endtask

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    sc_cal_and_resources();
    sc_together("mode1_fall", MODE_FALL, 1);
    sc_together("mode2_prop", MODE_PROP, 0);
    sc_throughput("throughput_18_clocks", 50_000_000, 18);
    sc_throughput("prop_phase_sweep", 51_027_778, 19);
    sc_width();
    sc_period();
    sc_duty();
    sc_freq();
    sc_ordinal();
    sc_period_ordinal3();
    sc_stop_first();
    sc_stale_stop();
    sc_settle_guard();
    sc_missing_edge();
    sc_expiry();
    sc_abort_at_completion();
    sc_missing_trigger();
    sc_trigger_arm();
    sc_abort();
    sc_credits();
    sc_min_times();
    sc_span();
    sc_no_rise();
    sc_retry_window();
    sc_retry_stop();
    sc_retry_rise_mask();
    sc_retry_window_end();
    sc_retry_chained();
    sc_retry_expiry();
    sc_retry_abort();
    sc_retry_credit_stall();
    sc_fast_reps(0);
    sc_fast_reps(1);
    sc_reset();

    if (errors == 0) begin
      $display("PASS tb_edge_seq: %0d tokens checked", checks);
      $finish;
    end else begin
      $display("FAIL tb_edge_seq: %0d errors", errors);
      $fatal(1, "tb_edge_seq failed");
    end
  end

  // Watchdog
  initial begin
    #2000000;
    $fatal(1, "FAIL tb_edge_seq: watchdog");
  end

endmodule
