// ============================================================================
// tb_tg_pin.sv : unit testbench of the timing generator pin slice
// ============================================================================

module tb_tg_pin;
  import tmu_tg_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned PIN_UNDER_TEST = 5;
  localparam longint      ONE_T          = 64'd1 << FRAC_W;
  localparam longint      NOW_BASE       = (64'd1 << CYCLE_W) - 64'd2500;
  localparam int          CHANS          = TG_CHANS;
  localparam int          LANES          = TG_LANES;
  localparam int          MAX_REPORTS    = 30;
  localparam longint      WATCHDOG       = 400_000;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                              clk;
  logic                              rst_n;
  tg_state_e                         state;
  logic [CYCLE_W-1:0]                now;
  tg_issue_t                         issue;
  logic                              abort;
  logic                              drivers_off;
  tg_table_req_t                     table_req;
  logic                              table_ready;
  logic [APB_DATA_W-1:0]             table_rdata;
  tg_deskew_wr_t                     reg_deskew_wr;
  tg_deskew_wr_t                     cal_deskew_wr;
  logic [TG_CHANS-1:0][DESKEW_W-1:0] deskew;
  tg_cal_ctrl_t                      cal_ctrl;
  logic [OFFSET_W-1:0]               cal_time;
  logic                              cal_active;
  tg_event_t [TG_CHANS-1:0]          events;
  tg_return_t [TG_LANES-1:0]         returns;
  tg_outcome_t [TG_LANES-1:0]        outcome;
  tg_sample_t                        sample;
  tg_error_t                         timing_err;
  tg_error_t                         macro_err;
  logic                              idle;

  tmu_tg_pin #(
    .PIN (PIN_UNDER_TEST)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .state_i         (state),
    .now_i           (now),
    .issue_i         (issue),
    .abort_i         (abort),
    .drivers_off_i   (drivers_off),
    .table_req_i     (table_req),
    .table_ready_o   (table_ready),
    .table_rdata_o   (table_rdata),
    .reg_deskew_wr_i (reg_deskew_wr),
    .cal_deskew_wr_i (cal_deskew_wr),
    .deskew_o        (deskew),
    .cal_ctrl_i      (cal_ctrl),
    .cal_time_i      (cal_time),
    .cal_active_i    (cal_active),
    .event_o         (events),
    .return_i        (returns),
    .outcome_o       (outcome),
    .sample_o        (sample),
    .timing_err_o    (timing_err),
    .macro_err_o     (macro_err),
    .idle_o          (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // One event queue alone, for the checks that the pin slice cannot reach
  localparam int QUEUE_TAG_W = 4;

  logic                   queue_flush;
  logic                   queue_offer_valid;
  logic [CYCLE_W-1:0]     queue_offer_cycle;
  logic [CODE_W-1:0]      queue_offer_code;
  logic [ACTION_W-1:0]    queue_offer_action;
  logic [QUEUE_TAG_W-1:0] queue_offer_tag;
  logic                   queue_offer_error;
  logic [3:0]             queue_offer_cause;
  tg_event_t              queue_event;
  logic [QUEUE_TAG_W-1:0] queue_event_tag;
  logic                   queue_empty;

  tmu_tg_event_queue #(
    .DEPTH (EVQ_DEPTH),
    .TAG_W (QUEUE_TAG_W)
  ) u_queue (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .flush_i        (queue_flush),
    .now_i          (now),
    .offer_valid_i  (queue_offer_valid),
    .offer_cycle_i  (queue_offer_cycle),
    .offer_code_i   (queue_offer_code),
    .offer_action_i (queue_offer_action),
    .offer_tag_i    (queue_offer_tag),
    .offer_error_o  (queue_offer_error),
    .offer_cause_o  (queue_offer_cause),
    .event_o        (queue_event),
    .event_tag_o    (queue_event_tag),
    .empty_o        (queue_empty)
  );

  // ==========================================================================
  // Reference model state
  // ==========================================================================
  typedef struct {
    int code;
    int action;
  } event_exp_t;

  typedef struct {
    bit     drop;
    bit     high;
    bit     low;
    bit     glitch;
    int     expected;
    bit     window;
    bit     cal;
    longint seq;
  } return_plan_t;

  typedef struct {
    int     cause;
    int     chan;
    longint vector;
  } error_exp_t;

  typedef struct {
    longint issue_cycle;
    longint t0;
    int     set;
    int     code;
    bit     cal;
    bit     sample;
    longint seq;
    int     phase;
    longint nom_drive;
    longint search_time;
    bit     active;
  } vector_t;

  // Timing sets as written, offsets in vernier steps
  longint        set_offset    [TG_SETS][CHANS];
  int            set_format    [TG_SETS];
  bit            set_window    [TG_SETS];
  longint        set_period    [TG_SETS];
  int            deskew_model  [CHANS];
  bit            driver_on;

  // Expectations by absolute cycle
  event_exp_t    exp_event     [CHANS][longint];
  return_plan_t  return_plan   [LANES][longint];
  bit            inject        [LANES][longint];
  tg_outcome_t   exp_outcome   [LANES][longint];
  bit            exp_sample    [longint];
  error_exp_t    exp_timing    [longint];
  error_exp_t    exp_macro     [longint];

  // Queues and pipeline
  longint        pending       [CHANS][$];
  bit            has_last      [CHANS];
  longint        last_fire     [CHANS];
  vector_t       in_flight     [$];
  longint        issue_log     [$];
  longint        last_abort;
  longint        abort_cycle;

  // Lone queue
  typedef struct {
    longint fire;
    int     code;
    int     action;
    int     tag;
  } queued_t;

  bit            queue_test_on;
  queued_t       queue_pending [$];
  queued_t       queue_out     [longint];
  bit            queue_has_last;
  longint        queue_last;
  int            queue_expect_error;
  int            queue_expect_cause;
  int            queue_checked;
  int            queue_cause_seen [3];
  int            queue_bypass_seen;

  // ==========================================================================
  // Stimulus state, driven in the current cycle
  // ==========================================================================
  longint        cyc;
  tg_state_e     state_drv;
  bit            issue_now;
  vector_t       issue_vec;
  bit [TG_PINS-1:0][PIN_CODE_W-1:0] issue_codes;
  bit            drivers_off_now;
  tg_table_req_t table_req_drv;
  tg_deskew_wr_t reg_deskew_drv;
  tg_deskew_wr_t cal_deskew_drv;
  int            drop_per_mille;
  int            cal_phase_drv;
  longint        cal_nom_drive_drv;
  bit            in_reset;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int            errors;
  int            events_checked;
  int            outcomes_checked;
  int            samples_checked;
  int            timing_checked;
  int            macro_checked;
  int            table_checked;
  int            idle_checked;
  int            cause_seen    [4];
  int            macro_cause_seen [2];
  int            formats_seen  [4];
  int            windows_seen;
  int            phases_seen   [CAL_PHASES];
  int            runs_at_t;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("FAIL [cycle %0d] %s", cyc, msg);
    end
  endfunction

  function automatic longint rand_range(longint lo, longint hi);
    longint span;
    span = hi - lo + 1;
    return lo + longint'({$urandom, $urandom} % 64'(span));
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Edge time rounded once to the vernier step, ties up, in steps
  function automatic longint edge_steps(longint t0, longint offset, longint skew);
    longint exact;
    exact = t0 + (offset + skew) * 256;
    return (exact + 128) / 256;
  endfunction

  function automatic bit compare_fails(int expected, bit window, bit high, bit low, bit glitch);
    bit pass;
    case (expected)
      int'(PIN_CL): pass = low && !high;
      int'(PIN_CH): pass = high && !low;
      default:      pass = !high && !low;
    endcase
    if (window && glitch) begin
      pass = 1'b0;
    end
    return !pass;
  endfunction

  function automatic int pending_from(int chan, longint cycle);
    int count;
    count = 0;
    foreach (pending[chan][k]) begin
      if (pending[chan][k] >= cycle) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic void schedule_abort(longint cycle);
    if (abort_cycle < 0 || cycle < abort_cycle) begin
      abort_cycle = cycle;
    end
  endfunction

  function automatic void plan_return(int lane, longint fire, int expected, bit window, bit cal,
                                      longint seq);
    return_plan_t plan;
    plan.drop     = (int'($urandom_range(999, 0)) < drop_per_mille);
    plan.expected = expected;
    plan.window   = window;
    plan.cal      = cal;
    plan.seq      = seq;
    if ($urandom_range(1, 0) == 1) begin
      plan.high   = (expected == int'(PIN_CH));
      plan.low    = (expected == int'(PIN_CL));
      plan.glitch = 1'b0;
    end else begin
      plan.high   = 1'($urandom);
      plan.low    = 1'($urandom);
      plan.glitch = 1'($urandom);
    end
    if (return_plan[lane].exists(fire + RETURN_LAT)) begin
      fail($sformatf("model placed two compares on lane %0d in cycle %0d", lane, fire));
    end
    return_plan[lane][fire+RETURN_LAT] = plan;
  endfunction

  // Events of one vector offered in entry cycle e, spec sections 5.3, 5.4, 8.2, 11.2
  function automatic void enter_vector(vector_t v, longint e);
    bit     place  [CHANS];
    int     action [CHANS];
    longint offset [CHANS];
    longint skew   [CHANS];
    bit     window;
    bit     reported;
    int     level;
    longint steps;
    longint fire;
    int     cause;

    window   = 1'b0;
    reported = 1'b0;
    for (int chan = 0; chan < CHANS; chan++) begin
      place[chan]  = 1'b0;
      action[chan] = 0;
      offset[chan] = 0;
      skew[chan]   = 0;
    end

    if (!v.cal) begin
      for (int chan = 0; chan < CHANS; chan++) begin
        offset[chan] = set_offset[v.set][chan];
        skew[chan]   = deskew_model[chan];
      end
      level = v.code & 1;
      if (v.code == int'(PIN_D0) || v.code == int'(PIN_D1)) begin
        formats_seen[set_format[v.set]]++;
        place[CH_E1]  = 1'b1;
        action[CH_E1] = level;
        case (set_format[v.set])
          1: begin
            place[CH_E2]  = 1'b1;
            action[CH_E2] = 0;
          end
          2: begin
            place[CH_E2]  = 1'b1;
            action[CH_E2] = 1;
          end
          3: begin
            place[CH_E0]  = 1'b1;
            action[CH_E0] = 1 - level;
            place[CH_E2]  = 1'b1;
            action[CH_E2] = 1 - level;
          end
          default: ;
        endcase
        driver_on = 1'b1;
      end else if (v.code == int'(PIN_CL) || v.code == int'(PIN_CH) || v.code == int'(PIN_CM)
                   || v.code == int'(PIN_MASK)) begin
        if (driver_on) begin
          place[CH_E3]  = 1'b1;
          action[CH_E3] = 2;
        end
        driver_on = 1'b0;
        if (v.code != int'(PIN_MASK)) begin
          place[CH_C0] = 1'b1;
          if (set_window[v.set]) begin
            window        = 1'b1;
            action[CH_C0] = 1;
            place[CH_C1]  = 1'b1;
            action[CH_C1] = 2;
            windows_seen++;
          end else begin
            action[CH_C0] = 0;
          end
        end
      end
    end else if (v.sample) begin
      phases_seen[v.phase]++;
      if (v.phase == int'(PH_C0)) begin
        place[CH_C0]  = 1'b1;
        offset[CH_C0] = v.search_time;
      end else if (v.phase == int'(PH_C1)) begin
        place[CH_C1]  = 1'b1;
        offset[CH_C1] = v.search_time;
      end else if (v.active) begin
        place[CH_C0]  = 1'b1;
        offset[CH_C0] = v.search_time;
        skew[CH_C0]   = deskew_model[CH_C0];
        case (v.phase)
          int'(PH_E0): begin
            place[CH_E1]  = 1'b1;
            action[CH_E1] = 0;
            place[CH_E0]  = 1'b1;
            action[CH_E0] = 1;
            offset[CH_E0] = v.nom_drive;
          end
          int'(PH_E1): begin
            place[CH_E0]  = 1'b1;
            action[CH_E0] = 0;
            place[CH_E1]  = 1'b1;
            action[CH_E1] = 1;
            offset[CH_E1] = v.nom_drive;
          end
          int'(PH_E2): begin
            place[CH_E0]  = 1'b1;
            action[CH_E0] = 0;
            place[CH_E2]  = 1'b1;
            action[CH_E2] = 1;
            offset[CH_E2] = v.nom_drive;
          end
          default: begin
            place[CH_E1]  = 1'b1;
            action[CH_E1] = 1;
            place[CH_E3]  = 1'b1;
            action[CH_E3] = 2;
            offset[CH_E3] = v.nom_drive;
          end
        endcase
      end
    end

    // Queue checks in channel order
    for (int chan = 0; chan < CHANS; chan++) begin
      if (!place[chan]) continue;
      steps = edge_steps(v.t0, offset[chan], skew[chan]);
      fire  = steps / 256;
      cause = -1;
      if (fire <= e) begin
        cause = int'(CAUSE_PAST);
      end else if (has_last[chan] && fire <= last_fire[chan]) begin
        cause = int'(CAUSE_ORDER);
      end else if (pending_from(chan, e + 1) >= EVQ_DEPTH) begin
        cause = int'(CAUSE_FULL);
      end else if (chan == CH_C1 && window && offset[CH_C1] <= offset[CH_C0]) begin
        cause = int'(CAUSE_WINDOW);
      end

      if (cause >= 0) begin
        if (!reported) begin
          exp_timing[e+1] = '{cause: cause, chan: chan, vector: v.seq};
          reported = 1'b1;
          schedule_abort(e + 1);
        end
        continue;
      end

      pending[chan].push_back(fire);
      has_last[chan]  = 1'b1;
      last_fire[chan] = fire;
      if (exp_event[chan].exists(fire)) begin
        fail($sformatf("model took two events of channel %0d for cycle %0d", chan, fire));
      end
      exp_event[chan][fire] = '{code: int'(steps % 256), action: action[chan]};
      if (chan == CH_C0 && action[chan] == 0) begin
        plan_return(LANE_C0, fire, v.code, 1'b0, v.cal, v.seq);
      end else if (chan == CH_C1 && action[chan] != 1) begin
        plan_return(LANE_C1, fire, v.code, window, v.cal, v.seq);
      end
    end
  endfunction

  // Abort in cycle a, spec section 10.2
  function automatic void model_abort(longint a);
    longint keys[$];
    in_flight.delete();
    for (int chan = 0; chan < CHANS; chan++) begin
      keys.delete();
      foreach (exp_event[chan][cycle]) begin
        if (cycle > a) keys.push_back(cycle);
      end
      foreach (keys[k]) exp_event[chan].delete(keys[k]);
      pending[chan].delete();
      has_last[chan] = 1'b0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      keys.delete();
      foreach (return_plan[lane][cycle]) begin
        if (cycle > a + RETURN_LAT) keys.push_back(cycle);
      end
      foreach (keys[k]) return_plan[lane].delete(keys[k]);
    end
    driver_on  = 1'b0;
    last_abort = a;
  endfunction

  function automatic bit pipeline_busy(longint cycle);
    foreach (issue_log[k]) begin
      if (issue_log[k] + 1 <= cycle && cycle <= issue_log[k] + ENTRY_LAT
          && !(last_abort >= issue_log[k] && last_abort <= cycle - 1)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit events_pending_after(longint cycle);
    for (int chan = 0; chan < CHANS; chan++) begin
      foreach (pending[chan][k]) begin
        if (pending[chan][k] > cycle) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit model_busy();
    if (in_flight.size() != 0) return 1'b1;
    for (int chan = 0; chan < CHANS; chan++) begin
      if (exp_event[chan].num() != 0) return 1'b1;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (return_plan[lane].num() != 0 || exp_outcome[lane].num() != 0) return 1'b1;
    end
    return (exp_sample.num() != 0) || (exp_timing.num() != 0) || (exp_macro.num() != 0);
  endfunction

  // One cycle of the model, with the inputs of cycle cyc
  function automatic void model_cycle(output tg_return_t [TG_LANES-1:0] drive_returns);
    bit checking;
    bit macro_found;
    return_plan_t plan;

    // Entry or abort
    if (abort_cycle == cyc) begin
      model_abort(cyc);
    end else begin
      while (in_flight.size() != 0 && in_flight[0].issue_cycle + ENTRY_LAT == cyc) begin
        enter_vector(in_flight.pop_front(), cyc);
      end
    end

    if (issue_now && abort_cycle != cyc) begin
      in_flight.push_back(issue_vec);
      issue_log.push_back(cyc);
      if (issue_log.size() > 8) void'(issue_log.pop_front());
    end

    if (drivers_off_now) begin
      exp_event[CH_E3][cyc+1] = '{code: 0, action: 2};
      driver_on = 1'b0;
    end

    // Returns, spec section 9.1
    checking = (state_drv == ST_RUNNING || state_drv == ST_CALIBRATING)
               && !(abort_cycle >= 0 && abort_cycle <= cyc);
    macro_found = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      drive_returns[lane] = '0;
      if (return_plan[lane].exists(cyc)) begin
        plan = return_plan[lane][cyc];
        return_plan[lane].delete(cyc);
        if (!plan.drop) begin
          drive_returns[lane] = '{valid: 1'b1, high: plan.high, low: plan.low, glitch: plan.glitch};
        end
        if (checking) begin
          if (plan.drop) begin
            if (!macro_found) begin
              exp_macro[cyc+1] = '{cause: int'(CAUSE_MISSING), chan: CH_C0 + lane, vector: plan.seq};
              macro_found = 1'b1;
              schedule_abort(cyc + 1);
            end
          end else if (plan.cal) begin
            if (!exp_sample.exists(cyc + 1)) begin
              exp_sample[cyc+1] = plan.high;
            end
          end else begin
            exp_outcome[lane][cyc+1] = '{
              valid: 1'b1,
              index: ROB_W'(plan.seq),
              fail:  compare_fails(plan.expected, plan.window, plan.high, plan.low, plan.glitch)
            };
          end
        end
      end else if (inject[lane].exists(cyc)) begin
        inject[lane].delete(cyc);
        drive_returns[lane] = '{valid: 1'b1, high: 1'($urandom), low: 1'($urandom),
                                glitch: 1'($urandom)};
        if (checking && !macro_found) begin
          exp_macro[cyc+1] = '{cause: int'(CAUSE_UNEXPECTED), chan: CH_C0 + lane, vector: -1};
          macro_found = 1'b1;
          schedule_abort(cyc + 1);
        end
      end
    end
  endfunction

  // ==========================================================================
  // Output checks
  // ==========================================================================
  function automatic void check_error(string name, tg_error_t actual, error_exp_t expected[longint],
                                      err_code_e code);
    error_exp_t exp;
    if (expected.exists(cyc)) begin
      exp = expected[cyc];
      if (!actual.valid || actual.code != code || int'(actual.cause) != exp.cause
          || actual.pin != PIN_W'(PIN_UNDER_TEST) || int'(actual.chan) != exp.chan
          || actual.vector != SEQ_W'(exp.vector)) begin
        fail($sformatf("%s error %p, expected cause %0d channel %0d vector %0h", name, actual,
                       exp.cause, exp.chan, SEQ_W'(exp.vector)));
      end
    end else if (actual.valid) begin
      fail($sformatf("unexpected %s error %p", name, actual));
    end
  endfunction

  function automatic void check_outputs();
    event_exp_t exp;
    tg_outcome_t out_exp;

    queue_check_event();

    for (int chan = 0; chan < CHANS; chan++) begin
      if (exp_event[chan].exists(cyc)) begin
        exp = exp_event[chan][cyc];
        exp_event[chan].delete(cyc);
        events_checked++;
        if (!events[chan].valid || int'(events[chan].code) != exp.code
            || int'(events[chan].action) != exp.action) begin
          fail($sformatf("channel %0d event %p, expected code %0d action %0d", chan, events[chan],
                         exp.code, exp.action));
        end
      end else if (events[chan].valid) begin
        fail($sformatf("channel %0d unexpected event %p", chan, events[chan]));
      end
    end

    for (int lane = 0; lane < LANES; lane++) begin
      if (exp_outcome[lane].exists(cyc)) begin
        out_exp = exp_outcome[lane][cyc];
        exp_outcome[lane].delete(cyc);
        outcomes_checked++;
        if (outcome[lane] != out_exp) begin
          fail($sformatf("lane %0d outcome %p, expected %p", lane, outcome[lane], out_exp));
        end
      end else if (outcome[lane].valid) begin
        fail($sformatf("lane %0d unexpected outcome %p", lane, outcome[lane]));
      end
    end

    if (exp_sample.exists(cyc)) begin
      samples_checked++;
      if (!sample.valid || sample.high != exp_sample[cyc]) begin
        fail($sformatf("sample %p, expected high %0d", sample, exp_sample[cyc]));
      end
      exp_sample.delete(cyc);
    end else if (sample.valid) begin
      fail($sformatf("unexpected sample %p", sample));
    end

    if (exp_timing.exists(cyc)) begin
      timing_checked++;
      cause_seen[exp_timing[cyc].cause]++;
    end
    check_error("timing", timing_err, exp_timing, ERR_TIMING);
    exp_timing.delete(cyc);
    if (exp_macro.exists(cyc)) begin
      macro_checked++;
      macro_cause_seen[exp_macro[cyc].cause]++;
    end
    check_error("macro", macro_err, exp_macro, ERR_MACRO);
    exp_macro.delete(cyc);

    for (int chan = 0; chan < CHANS; chan++) begin
      if (int'($signed(deskew[chan])) != deskew_model[chan]) begin
        fail($sformatf("deskew %0d reads %0d, expected %0d", chan, int'($signed(deskew[chan])),
                       deskew_model[chan]));
      end
    end
  endfunction

  // ==========================================================================
  // Cycle driver
  // ==========================================================================
  // Checks and inputs of cycle cyc, run once a cycle at the falling edge
  task automatic cycle_work();
    tg_return_t [TG_LANES-1:0] drive_returns;

    if (!in_reset) begin
      check_outputs();
    end
    model_cycle(drive_returns);

    state            = state_drv;
    now              = CYCLE_W'(cyc + NOW_BASE);
    abort            = (abort_cycle == cyc);
    drivers_off      = drivers_off_now || (abort_cycle == cyc);
    returns          = drive_returns;
    table_req        = table_req_drv;
    reg_deskew_wr    = reg_deskew_drv;
    cal_deskew_wr    = cal_deskew_drv;
    cal_ctrl.phase   = cal_phase_e'(cal_phase_drv);
    cal_ctrl.nom_drive = OFFSET_W'(cal_nom_drive_drv);
    if (abort_cycle == cyc && !drivers_off_now) begin
      exp_event[CH_E3][cyc+1] = '{code: 0, action: 2};
    end

    issue = '0;
    cal_time   = OFFSET_W'($urandom);
    cal_active = 1'($urandom);
    if (issue_now) begin
      issue.valid    = 1'b1;
      issue.cal      = issue_vec.cal;
      issue.sample   = issue_vec.sample;
      issue.last     = 1'($urandom);
      issue.seq      = SEQ_W'(issue_vec.seq);
      issue.t0_cycle = CYCLE_W'((issue_vec.t0 >> FRAC_W) + NOW_BASE);
      issue.t0_frac  = FRAC_W'(issue_vec.t0);
      issue.set      = SET_W'(issue_vec.set);
      for (int pin = 0; pin < TG_PINS; pin++) begin
        issue.codes[pin] = pin_code_e'(issue_codes[pin]);
      end
      issue.codes[PIN_UNDER_TEST] = pin_code_e'(issue_vec.code);
      cal_time   = OFFSET_W'(issue_vec.search_time);
      cal_active = issue_vec.active;
    end

    queue_cycle();

    // Idle, spec: no event pending and no vector of the pin in the pipeline
    #1;
    queue_check_offer();
    if (!in_reset && abort_cycle != cyc) begin
      idle_checked++;
      if (idle !== !(pipeline_busy(cyc) || events_pending_after(cyc))) begin
        fail($sformatf("idle_o %b, expected %b", idle, !(pipeline_busy(cyc) || events_pending_after(cyc))));
      end
    end

    issue_now       = 1'b0;
    drivers_off_now = 1'b0;
    reg_deskew_drv  = '0;
    cal_deskew_drv  = '0;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      cycle_work();
    end
  end

  // The stimulus runs just after the rising edge, with the outputs of the new cycle
  initial begin
    forever begin
      @(posedge clk);
      cyc++;
      if (cyc > WATCHDOG) begin
        $display("FAIL watchdog after %0d cycles", cyc);
        $fatal(1, "watchdog");
      end
    end
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // ==========================================================================
  // Timing memory and deskew access
  // ==========================================================================
  function automatic longint unsigned field_of(int set, int word);
    if (word < CHANS) return longint'(set_offset[set][word]);
    return longint'(set_window[set]) * 4 + longint'(set_format[set]);
  endfunction

  task automatic table_access(bit write, int set, int word, bit [3:0] strb, bit [31:0] wdata,
                              bit check_old);
    bit            hold;
    bit [31:0]     old;
    bit [31:0]     mask;
    bit [31:0]     merged;
    int            wait_cycles;

    hold = 1'($urandom);
    old  = 32'(field_of(set, word));
    table_req_drv = '{
      valid: 1'b1,
      write: write,
      pin:   PIN_W'(PIN_UNDER_TEST),
      set:   SET_W'(set),
      word:  WORD_SEL_W'(word),
      strb:  strb,
      wdata: wdata
    };
    tick();
    if (!hold) table_req_drv.valid = 1'b0;
    wait_cycles = 0;
    while (!table_ready) begin
      tick();
      wait_cycles++;
      if (wait_cycles > 8) begin
        fail("timing memory access without ready");
        break;
      end
    end
    table_checked++;
    if (check_old && table_rdata !== old) begin
      fail($sformatf("timing set %0d word %0d read %h, expected %h", set, word, table_rdata, old));
    end
    tick();
    table_req_drv.valid = 1'b0;
    if (table_ready) begin
      fail("table ready held for two cycles");
    end

    if (write) begin
      for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strb[lane]}};
      merged = (old & ~mask) | (wdata & mask);
      if (word < CHANS) begin
        set_offset[set][word] = longint'(merged[OFFSET_W-1:0]);
      end else begin
        set_format[set] = int'(merged[1:0]);
        set_window[set] = merged[2];
      end
    end
  endtask

  task automatic program_set(int set, longint period, longint offsets[CHANS], int format, bit window);
    set_period[set] = period;
    for (int word = 0; word < CHANS; word++) begin
      table_access(1'b1, set, word, 4'hF, {8'($urandom), 24'(offsets[word])}, 1'b0);
    end
    table_access(1'b1, set, CHANS, 4'hF, {29'($urandom), window, 2'(format)}, 1'b0);
  endtask

  task automatic write_deskew(int chan, int value, bit from_cal);
    tg_deskew_wr_t wr;
    wr = '{valid: 1'b1, chan: CHAN_W'(chan), value: DESKEW_W'(value)};
    if (from_cal) begin
      cal_deskew_drv = wr;
    end else begin
      reg_deskew_drv = wr;
    end
    tick();
    deskew_model[chan] = value;
  endtask

  // Request to another pin, no answer expected
  task automatic foreign_table_access();
    table_req_drv = '{
      valid: 1'b1,
      write: 1'b1,
      pin:   PIN_W'(PIN_UNDER_TEST + 1),
      set:   SET_W'($urandom),
      word:  WORD_SEL_W'($urandom_range(6, 0)),
      strb:  4'hF,
      wdata: $urandom
    };
    for (int k = 0; k < 6; k++) begin
      tick();
      if (table_ready) fail("answer to a request for another pin");
    end
    table_req_drv.valid = 1'b0;
  endtask

  // ==========================================================================
  // Runs
  // ==========================================================================
  typedef struct {
    int     sets[$];
    int     vectors;
    longint seq_base;
    int     drop_per_mille;
    int     inject_per_mille;
    bit     cal;
    int     cal_period;
    int     cal_samples;
    int     cal_phase;
    int     reset_after;
  } run_cfg_t;

  function automatic int draw_code();
    int pick;
    pick = int'($urandom_range(99, 0));
    if (pick < 35) return int'($urandom_range(1, 0));
    if (pick < 75) return int'($urandom_range(4, 2));
    if (pick < 88) return int'(PIN_MASK);
    return int'($urandom_range(7, 6));
  endfunction

  task automatic finish_run(bit aborted);
    if (aborted) begin
      state_drv = ST_DRAINING;
      repeat (8) tick();
    end
    state_drv = ST_IDLE;
    // Returns outside a run are ignored
    for (int k = 0; k < 12; k++) begin
      if ($urandom_range(3, 0) == 0) inject[$urandom_range(1, 0)][cyc] = 1'b1;
      tick();
    end
    if (model_busy()) begin
      fail("expectations left after the run");
    end
    for (int lane = 0; lane < LANES; lane++) inject[lane].delete();
    abort_cycle = -1;
  endtask

  task automatic run(run_cfg_t cfg);
    longint start;
    longint t0_next;
    longint period;
    int     issued;
    int     step_left;
    int     gap_left;
    longint search_time;
    bit     active;
    bit     aborted;

    for (int chan = 0; chan < CHANS; chan++) begin
      pending[chan].delete();
      has_last[chan] = 1'b0;
    end
    abort_cycle    = -1;
    drop_per_mille = cfg.drop_per_mille;
    cal_phase_drv  = cfg.cal_phase;

    // Start cycle s
    start = cyc;
    if (cfg.cal) begin
      state_drv       = ST_CAL_ARMED;
      drivers_off_now = 1'b1;
    end else begin
      state_drv = ST_ARMED;
    end
    tick();
    state_drv = cfg.cal ? ST_CALIBRATING : ST_RUNNING;

    t0_next   = (start + LEAD) * ONE_T;
    issued    = 0;
    step_left = cfg.cal_samples;
    gap_left  = CAL_GAP;
    search_time = 0;
    active    = 1'b1;
    aborted   = 1'b0;
    forever begin
      if (abort_cycle >= 0 && cyc > abort_cycle) begin
        aborted = 1'b1;
        break;
      end
      if (cfg.reset_after != 0 && cyc >= start + cfg.reset_after) begin
        apply_reset();
        return;
      end
      if (abort_cycle < 0 && issued < cfg.vectors && t0_next < (cyc + LEAD) * ONE_T) begin
        issue_vec = '{
          issue_cycle: cyc,
          t0:          t0_next,
          set:         cfg.sets[$urandom_range(cfg.sets.size() - 1, 0)],
          code:        draw_code(),
          cal:         cfg.cal,
          sample:      1'b0,
          seq:         (cfg.seq_base + issued) & 64'hFFFF_FFFF,
          phase:       cfg.cal_phase,
          nom_drive:   cal_nom_drive_drv,
          search_time: 0,
          active:      1'b0
        };
        for (int pin = 0; pin < TG_PINS; pin++) issue_codes[pin] = PIN_CODE_W'($urandom);
        if (cfg.cal) begin
          // N sample vectors and two gap vectors per search step
          if (step_left == cfg.cal_samples && gap_left == CAL_GAP) begin
            search_time = rand_range(2 * 256, (cfg.cal_period - 2) * 256);
            active      = 1'($urandom_range(3, 0) != 0);
          end
          issue_vec.search_time = search_time;
          issue_vec.active      = active;
          if (step_left > 0) begin
            issue_vec.sample = 1'b1;
            step_left--;
          end else begin
            gap_left--;
            if (gap_left == 0) begin
              step_left = cfg.cal_samples;
              gap_left  = CAL_GAP;
            end
          end
          period = cfg.cal_period * ONE_T;
        end else begin
          period = set_period[issue_vec.set];
        end
        issue_now = 1'b1;
        t0_next  += period;
        issued++;
      end else if (issued >= cfg.vectors && !model_busy() && abort_cycle < 0) begin
        break;
      end
      if (cfg.inject_per_mille != 0 && abort_cycle < 0
          && int'($urandom_range(999, 0)) < cfg.inject_per_mille) begin
        inject[$urandom_range(1, 0)][cyc] = 1'b1;
      end
      tick();
    end
    finish_run(aborted);
  endtask

  // ==========================================================================
  // Program generators
  // ==========================================================================
  function automatic longint draw_offset(longint period);
    longint max_steps;
    max_steps = (period >> 8) - 1;
    case ($urandom_range(3, 0))
      0:       return 0;
      1:       return max_steps;
      default: return rand_range(0, max_steps);
    endcase
  endfunction

  // Sets that share their offsets, legal at any mix of periods
  task automatic program_shared(int first, int count, longint min_period, longint max_period,
                                int window_pct, bit [3:0] formats);
    longint offsets[CHANS];
    longint period;
    int     format;
    bit     window;

    for (int chan = 0; chan < CHANS; chan++) begin
      offsets[chan] = draw_offset(min_period);
    end
    if (offsets[CH_C1] <= offsets[CH_C0]) begin
      offsets[CH_C0] = rand_range(0, (min_period >> 8) - 2);
      offsets[CH_C1] = rand_range(offsets[CH_C0] + 1, (min_period >> 8) - 1);
    end
    for (int set = first; set < first + count; set++) begin
      period = rand_range(min_period, max_period);
      do begin
        format = int'($urandom_range(3, 0));
      end while (!formats[format]);
      window = (int'($urandom_range(99, 0)) < window_pct);
      program_set(set, period, offsets, format, window);
    end
  endtask

  // Sets with their own offsets, which can fail the entry checks
  task automatic program_random(int first, int count, longint min_period, longint max_period,
                                longint max_offset);
    longint offsets[CHANS];
    longint period;
    for (int set = first; set < first + count; set++) begin
      period = rand_range(min_period, max_period);
      for (int chan = 0; chan < CHANS; chan++) begin
        offsets[chan] = (max_offset > 0) ? rand_range(0, max_offset) : draw_offset(period);
      end
      program_set(set, period, offsets, int'($urandom_range(3, 0)), 1'($urandom));
    end
  endtask

  task automatic random_deskews(int limit);
    for (int chan = 0; chan < CHANS; chan++) begin
      write_deskew(chan, int'(rand_range(-limit, limit - 1)), 1'b0);
    end
  endtask

  function automatic run_cfg_t plain_cfg(int first, int count, int vectors);
    run_cfg_t cfg;
    cfg.sets.delete();
    for (int set = first; set < first + count; set++) cfg.sets.push_back(set);
    cfg.vectors          = vectors;
    cfg.seq_base         = ($urandom_range(3, 0) == 0) ? 64'hFFFF_FFF0 : 0;
    cfg.drop_per_mille   = 0;
    cfg.inject_per_mille = 0;
    cfg.cal              = 1'b0;
    cfg.cal_period       = 0;
    cfg.cal_samples      = 0;
    cfg.cal_phase        = 0;
    cfg.reset_after      = 0;
    return cfg;
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================
  task automatic apply_reset();
    in_reset = 1'b1;
    rst_n    = 1'b0;
    for (int chan = 0; chan < CHANS; chan++) begin
      deskew_model[chan] = 0;
      exp_event[chan].delete();
      pending[chan].delete();
      has_last[chan] = 1'b0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      return_plan[lane].delete();
      exp_outcome[lane].delete();
      inject[lane].delete();
    end
    exp_sample.delete();
    exp_timing.delete();
    exp_macro.delete();
    in_flight.delete();
    issue_log.delete();
    driver_on   = 1'b0;
    abort_cycle = -1;
    state_drv   = ST_IDLE;
    table_req_drv = '0;
    issue_now       = 1'b0;
    drivers_off_now = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;
    tick();
    in_reset = 1'b0;
    // Outputs known and quiet right after reset
    if ((|events) || outcome[0].valid || outcome[1].valid || sample.valid || timing_err.valid
        || macro_err.valid || table_ready) begin
      fail($sformatf("outputs not quiet after reset: %p %p %p %p %p %b", events, outcome, sample,
                     timing_err, macro_err, table_ready));
    end
  endtask

  // ==========================================================================
  // Lone event queue, spec section 8.2
  // ==========================================================================
  function automatic void queue_check_event();
    queued_t exp;
    if (queue_out.exists(cyc)) begin
      exp = queue_out[cyc];
      queue_out.delete(cyc);
      queue_checked++;
      if (!queue_event.valid || int'(queue_event.code) != exp.code
          || int'(queue_event.action) != exp.action || int'(queue_event_tag) != exp.tag) begin
        fail($sformatf("lone queue event %p tag %0d, expected %p", queue_event, queue_event_tag, exp));
      end
    end else if (queue_event.valid) begin
      fail($sformatf("lone queue unexpected event %p", queue_event));
    end
  endfunction

  // Inputs and model of cycle cyc
  function automatic void queue_cycle();
    queued_t offer;
    int      count;
    longint  keys[$];

    queue_flush        = 1'b0;
    queue_offer_valid  = 1'b0;
    queue_expect_error = 0;
    queue_expect_cause = -1;
    if (!queue_test_on) begin
      queue_offer_cycle  = '0;
      queue_offer_code   = '0;
      queue_offer_action = '0;
      queue_offer_tag    = '0;
      return;
    end

    // Mostly in order after the last event, so that the queue fills
    if (queue_has_last && queue_last > cyc && $urandom_range(1, 0) == 0) begin
      offer.fire = queue_last + rand_range(1, 3);
    end else begin
      offer.fire = cyc + rand_range(-3, 9);
    end
    offer.code   = int'($urandom_range(255, 0));
    offer.action = int'($urandom_range(2, 0));
    offer.tag    = int'($urandom_range(15, 0));
    queue_offer_valid  = ($urandom_range(9, 0) < 6);
    queue_flush        = ($urandom_range(63, 0) == 0);
    queue_offer_cycle  = CYCLE_W'(offer.fire + NOW_BASE);
    queue_offer_code   = CODE_W'(offer.code);
    queue_offer_action = ACTION_W'(offer.action);
    queue_offer_tag    = QUEUE_TAG_W'(offer.tag);

    // Checks in their order
    count = 0;
    foreach (queue_pending[k]) begin
      if (queue_pending[k].fire >= cyc + 1) count++;
    end
    if (offer.fire <= cyc) begin
      queue_expect_cause = int'(CAUSE_PAST);
    end else if (queue_has_last && offer.fire <= queue_last) begin
      queue_expect_cause = int'(CAUSE_ORDER);
    end else if (count >= EVQ_DEPTH) begin
      queue_expect_cause = int'(CAUSE_FULL);
    end
    queue_expect_error = queue_offer_valid && (queue_expect_cause >= 0);

    if (queue_flush) begin
      queue_pending.delete();
      queue_has_last = 1'b0;
      foreach (queue_out[cycle]) begin
        if (cycle > cyc) keys.push_back(cycle);
      end
      foreach (keys[k]) queue_out.delete(keys[k]);
    end else if (queue_offer_valid && queue_expect_cause < 0) begin
      queue_pending.push_back(offer);
      queue_has_last = 1'b1;
      queue_last     = offer.fire;
      queue_out[offer.fire] = offer;
      if (offer.fire == cyc + 1) queue_bypass_seen++;
    end
    while (queue_pending.size() != 0 && queue_pending[0].fire <= cyc) begin
      void'(queue_pending.pop_front());
    end
  endfunction

  function automatic void queue_check_offer();
    bit pending_after;
    if (!queue_test_on) return;
    if (queue_offer_error !== 1'(queue_expect_error)) begin
      fail($sformatf("lone queue offer error %b, expected %0d", queue_offer_error, queue_expect_error));
    end
    if (queue_expect_error) begin
      queue_cause_seen[queue_expect_cause]++;
      if (int'(queue_offer_cause) != queue_expect_cause) begin
        fail($sformatf("lone queue cause %0d, expected %0d", queue_offer_cause, queue_expect_cause));
      end
    end
    pending_after = 1'b0;
    foreach (queue_pending[k]) begin
      if (queue_pending[k].fire > cyc) pending_after = 1'b1;
    end
    if (queue_flush && !queue_empty) begin
      fail("lone queue not empty in a flush cycle");
    end
    if (!queue_flush && !queue_offer_valid && queue_empty != !pending_after) begin
      fail($sformatf("lone queue empty %b, expected %b", queue_empty, !pending_after));
    end
    if (queue_empty && pending_after) begin
      fail("lone queue empty with an event pending");
    end
  endfunction

  task automatic test_queue_alone(int cycles);
    queue_pending.delete();
    queue_out.delete();
    queue_has_last = 1'b0;
    queue_test_on  = 1'b1;
    repeat (cycles) tick();
    queue_test_on = 1'b0;
    repeat (12) tick();
    if (queue_out.num() != 0) fail("lone queue events left over");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_table();
    int set;
    int word;
    // Whole words, then byte strobes, then a write without strobes
    for (int k = 0; k < 6; k++) begin
      program_random(60 + (k % 4), 1, ONE_T, 4 * ONE_T, 0);
    end
    for (int k = 0; k < 40; k++) begin
      set  = 60 + int'($urandom_range(3, 0));
      word = int'($urandom_range(CHANS, 0));
      table_access(1'b1, set, word, 4'($urandom), $urandom, 1'b1);
      table_access(1'b0, set, word, 4'h0, $urandom, 1'b1);
    end
    table_access(1'b1, 61, 2, 4'h0, $urandom, 1'b1);
    table_access(1'b0, 61, 2, 4'h0, 0, 1'b1);
    foreign_table_access();
    for (set = 60; set < 64; set++) begin
      for (word = 0; word <= CHANS; word++) begin
        table_access(1'b0, set, word, 4'($urandom), $urandom, 1'b1);
      end
    end
  endtask

  task automatic test_legal_full_rate();
    run_cfg_t cfg;
    // P = T, every vector, SBC format and window compares among them
    program_shared(0, 4, ONE_T, ONE_T, 50, 4'b1111);
    random_deskews(256);
    cfg = plain_cfg(0, 4, 3000);
    run(cfg);
    runs_at_t++;
    // All SBC or all window at P = T
    program_shared(4, 2, ONE_T, ONE_T, 100, 4'b1000);
    random_deskews(256);
    cfg = plain_cfg(4, 2, 2000);
    run(cfg);
    runs_at_t++;
  endtask

  task automatic test_legal_mixed(int runs);
    run_cfg_t cfg;
    longint   min_period;
    for (int k = 0; k < runs; k++) begin
      min_period = rand_range(ONE_T, 6 * ONE_T);
      program_shared(8, 6, min_period, min_period + rand_range(0, 5 * ONE_T), 40, 4'b1111);
      random_deskews(256);
      cfg = plain_cfg(8, 6, int'(rand_range(50, 300)));
      run(cfg);
    end
  endtask

  task automatic test_long_period();
    run_cfg_t cfg;
    program_shared(16, 2, 40 * ONE_T + 12345, 300 * ONE_T, 50, 4'b1111);
    random_deskews(256);
    cfg = plain_cfg(16, 2, 30);
    run(cfg);
  endtask

  task automatic test_entry_errors(int runs);
    run_cfg_t cfg;
    for (int k = 0; k < runs; k++) begin
      program_random(20, 4, ONE_T, 3 * ONE_T, 0);
      random_deskews(256);
      cfg = plain_cfg(20, 4, 200);
      run(cfg);
    end
  endtask

  task automatic test_queue_full(int runs);
    run_cfg_t cfg;
    longint offsets[CHANS];
    // Offsets far beyond P = T keep more than four events pending
    for (int k = 0; k < runs; k++) begin
      for (int chan = 0; chan < CHANS; chan++) offsets[chan] = rand_range(5 * 256, 9 * 256);
      offsets[CH_C1] = offsets[CH_C0] + 10;
      program_set(24, ONE_T, offsets, int'($urandom_range(3, 0)), 1'($urandom));
      random_deskews(256);
      cfg = plain_cfg(24, 1, 60);
      run(cfg);
    end
  endtask

  task automatic test_window_error();
    run_cfg_t cfg;
    longint offsets[CHANS];
    for (int chan = 0; chan < CHANS; chan++) offsets[chan] = rand_range(0, 3 * 256);
    offsets[CH_C1] = offsets[CH_C0] - rand_range(0, offsets[CH_C0]);
    program_set(25, 4 * ONE_T, offsets, 0, 1'b1);
    // C1 deskew -T brings a bad closing to the cycle after entry
    write_deskew(CH_C1, -256, 1'b0);
    cfg = plain_cfg(25, 1, 40);
    run(cfg);
  endtask

  task automatic test_macro_errors(int runs);
    run_cfg_t cfg;
    for (int k = 0; k < runs; k++) begin
      program_shared(28, 3, ONE_T, 3 * ONE_T, 50, 4'b1111);
      random_deskews(256);
      cfg = plain_cfg(28, 3, 300);
      if (k % 2 == 0) begin
        cfg.drop_per_mille = 20;
      end else begin
        cfg.inject_per_mille = 15;
      end
      run(cfg);
    end
  endtask

  task automatic test_calibration();
    run_cfg_t cfg;
    for (int phase = 0; phase < CAL_PHASES; phase++) begin
      random_deskews(256);
      cfg = plain_cfg(0, 1, 0);
      cfg.cal         = 1'b1;
      cfg.cal_period  = int'(rand_range(12, 24));
      cfg.cal_samples = 16;
      cfg.cal_phase   = (phase + 4) % CAL_PHASES;
      cfg.vectors     = 3 * (cfg.cal_samples + CAL_GAP);
      cal_nom_drive_drv = rand_range(4 * 256, (cfg.cal_period - 4) * 256);
      run(cfg);
    end
    // Deskew written by the calibration engine
    state_drv = ST_CALIBRATING;
    for (int chan = 0; chan < CHANS; chan++) begin
      write_deskew(chan, int'(rand_range(-256, 255)), 1'b1);
    end
    state_drv = ST_IDLE;
    tick();
    // A run after calibration starts with the driver off
    program_shared(30, 1, 2 * ONE_T, 2 * ONE_T, 50, 4'b1111);
    run(plain_cfg(30, 1, 50));
  endtask

  task automatic test_reset_in_run();
    run_cfg_t cfg;
    program_shared(32, 2, ONE_T, 2 * ONE_T, 50, 4'b1111);
    random_deskews(256);
    cfg = plain_cfg(32, 2, 1000);
    cfg.reset_after = int'(rand_range(30, 200));
    run(cfg);
    repeat (4) tick();
    // The timing memory keeps its words through reset
    for (int word = 0; word <= CHANS; word++) begin
      table_access(1'b0, 32, word, 4'h0, 0, 1'b1);
    end
    run(plain_cfg(32, 2, 100));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    errors   = 0;
    cyc      = 0;
    in_reset = 1'b1;
    rst_n    = 1'b0;
    state    = ST_IDLE;
    issue    = '0;
    abort    = 1'b0;
    drivers_off = 1'b0;
    table_req   = '0;
    reg_deskew_wr = '0;
    cal_deskew_wr = '0;
    cal_ctrl    = '0;
    cal_time    = '0;
    cal_active  = 1'b0;
    returns     = '0;
    now         = '0;
    issue_now   = 1'b0;
    drivers_off_now = 1'b0;
    reg_deskew_drv  = '0;
    cal_deskew_drv  = '0;
    cal_phase_drv   = 0;
    cal_nom_drive_drv = 6 * 256;
    last_abort  = -100;
    abort_cycle = -1;
    queue_test_on = 1'b0;
    tick();
    apply_reset();

    test_queue_alone(4000);
    test_table();
    test_legal_full_rate();
    test_legal_mixed(30);
    test_long_period();
    test_entry_errors(60);
    test_queue_full(4);
    test_window_error();
    test_macro_errors(16);
    test_calibration();
    test_reset_in_run();

    $display("tb_tg_pin: %0d events, %0d outcomes, %0d samples, %0d table accesses, %0d idle checks",
             events_checked, outcomes_checked, samples_checked, table_checked, idle_checked);
    $display("tb_tg_pin: timing errors by cause %0d %0d %0d %0d, macro errors by cause %0d %0d",
             cause_seen[0], cause_seen[1], cause_seen[2], cause_seen[3], macro_cause_seen[0],
             macro_cause_seen[1]);
    $display("tb_tg_pin: lone queue %0d events, %0d bypassed, offer errors by cause %0d %0d %0d",
             queue_checked, queue_bypass_seen, queue_cause_seen[0], queue_cause_seen[1],
             queue_cause_seen[2]);
    $display("tb_tg_pin: drive vectors by format %0d %0d %0d %0d, windows %0d, runs at P = T %0d",
             formats_seen[0], formats_seen[1], formats_seen[2], formats_seen[3], windows_seen,
             runs_at_t);

    // Every kind of check must have run
    if (events_checked < 1000 || outcomes_checked < 200 || samples_checked < 50
        || table_checked < 100 || windows_seen == 0) begin
      fail("too few events, outcomes, samples, table accesses or windows checked");
    end
    for (int cause = int'(CAUSE_ORDER); cause <= int'(CAUSE_WINDOW); cause++) begin
      if (cause_seen[cause] == 0) fail($sformatf("no timing error of cause %0d checked", cause));
    end
    for (int cause = 0; cause < 2; cause++) begin
      if (macro_cause_seen[cause] == 0) fail($sformatf("no macro error of cause %0d checked", cause));
    end
    for (int format = 0; format < 4; format++) begin
      if (formats_seen[format] == 0) fail($sformatf("format %0d not driven", format));
    end
    for (int cause = 0; cause < 3; cause++) begin
      if (queue_cause_seen[cause] == 0) fail($sformatf("lone queue cause %0d not checked", cause));
    end
    if (queue_checked < 500 || queue_bypass_seen == 0) begin
      fail("too few lone queue events or no bypass checked");
    end
    for (int phase = 0; phase < CAL_PHASES; phase++) begin
      if (phases_seen[phase] == 0) fail($sformatf("calibration phase %0d not run", phase));
    end

    if (errors != 0) begin
      $display("FAIL tb_tg_pin: %0d errors", errors);
      $fatal(1, "tb_tg_pin failed");
    end
    $display("PASS tb_tg_pin");
    $finish;
  end

endmodule
