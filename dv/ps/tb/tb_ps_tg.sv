// ============================================================================
// tb_ps_tg.sv : behavioral timing generator of one instance
// ============================================================================

`timescale 1fs / 1fs

module tb_ps_tg
  import tb_ps_pkg::*;
#(
  parameter int unsigned INSTANCE = 0
) (
  input  logic              vec_valid_i,
  input  logic [WORD_W-1:0] vec_data_i,
  output logic              vec_ready_o,
  output logic              res_valid_o,
  output logic [WORD_W-1:0] res_data_o,
  output logic              res_last_o,
  output logic              trig_o
);

  typedef enum int {
    TG_IDLE,
    TG_ARMED,
    TG_RUNNING,
    TG_DRAINING
  } tg_state_e;

  typedef struct {
    logic [WORD_W-1:0] word;
    longint            take_cycle;
    longint            period;
  } fifo_entry_t;

  typedef struct {
    longint            number;
    logic [WORD_W-1:0] word;
    logic [PINS-1:0]   compared;
    logic [PINS-1:0]   fail;
    longint            result_cycle;
  } flight_t;

  typedef struct {
    longint cycle;
    longint number;
  } due_t;

  localparam longint NONE = -1;

  tb_ps_device #(.INSTANCE(INSTANCE)) u_device ();

  tg_state_e   state;
  fifo_entry_t fifo              [$];
  flight_t     flight            [$];
  due_t        trig_q            [$];
  due_t        inject_q          [$];
  bit          end_taken;
  bit          end_issued;
  bit          last_left;
  longint      next_t0;
  longint      vector_count;
  longint      result_count;
  longint      last_result_cycle;
  longint      abort_cycle;
  int          arm_index;
  int          start_index;
  int          abort_index;
  int          reset_index;
  bit          arm_pending;
  bit          start_pending;

  // Set by the top before each sample, so that auto-started instances in
  // sync mode start in one cycle like instances on a shared start_i
  bit          auto_start;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic string state_name(tg_state_e value);
    case (value)
      TG_IDLE:    return "IDLE";
      TG_ARMED:   return "ARMED";
      TG_RUNNING: return "RUNNING";
      default:    return "DRAINING";
    endcase
  endfunction

  function automatic void set_state(longint cycle, tg_state_e value);
    if (value != state)
      log_line($sformatf("tgstate %0d %0d %s", INSTANCE, cycle, state_name(value)));
    state = value;
  endfunction

  function automatic bit held(longint cycle);
    foreach (tg_hold_q[INSTANCE][i]) begin
      if (cycle >= tg_hold_q[INSTANCE][i].cycle &&
          cycle < tg_hold_q[INSTANCE][i].cycle + tg_hold_q[INSTANCE][i].length) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void clear_run();
    fifo.delete();
    flight.delete();
    trig_q.delete();
    inject_q.delete();
    end_taken         = 1'b0;
    end_issued        = 1'b0;
    last_left         = 1'b0;
    next_t0           = 0;
    vector_count      = 0;
    result_count      = 0;
    last_result_cycle = NONE;
    abort_cycle       = NONE;
  endfunction

  function automatic void init();
    state         = TG_IDLE;
    arm_index     = 0;
    start_index   = 0;
    abort_index   = 0;
    reset_index   = 0;
    arm_pending   = 1'b0;
    start_pending = 1'b0;
    auto_start    = 1'b0;
    clear_run();
    vec_ready_o = 1'b0;
    res_valid_o = 1'b0;
    res_data_o  = '0;
    res_last_o  = 1'b0;
    trig_o      = 1'b0;
  endfunction

  // A command of the case that has not been carried out
  function automatic bit pending();
    return arm_pending || start_pending || arm_index < tg_arm_q[INSTANCE].size() ||
        start_index < tg_start_q[INSTANCE].size() || abort_index < tg_abort_q[INSTANCE].size();
  endfunction

  function automatic bit running();
    return state == TG_RUNNING;
  endfunction

  function automatic int level();
    return fifo.size();
  endfunction

  function automatic bit ready_to_start();
    return state == TG_ARMED && (level() >= tg_auto_level[INSTANCE] || end_taken);
  endfunction

  // --------------------------------------------------------------------------
  // Errors
  // --------------------------------------------------------------------------
  // Only the first error of a run aborts it. An error after the last result
  // has left is logged and the run ends normally.
  function automatic bit detect(longint cycle, string kind, longint number);
    if (abort_cycle != NONE) return 1'b0;
    log_line($sformatf("tgerr %0d %0d %s %0d", INSTANCE, cycle, kind, number));
    if (kind == "underrun" && !tg_underrun_ok[INSTANCE]) begin
      log_fail(
          $sformatf(
          "underrun of timing generator %0d in cycle %0d at vector %0d", INSTANCE, cycle, number));
    end
    if (!last_left) abort_cycle = cycle + 1;
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------
  function automatic void issue(longint cycle);
    fifo_entry_t entry;
    flight_t     vector;
    due_t        due;
    longint      latency;

    entry = fifo.pop_front();
    vector.number = vector_count;
    vector.word = entry.word;
    vector.compared = compared_mask(entry.word);
    vector.fail = u_device.fail_mask(vector_count, entry.word);
    latency = longint'(vector.compared != 0 ? tg_latency_cmp[INSTANCE] :
                                              tg_latency_plain[INSTANCE]);
    latency += longint'(random_below(INSTANCE, STREAM_LATENCY, tg_latency_spread[INSTANCE] + 1));
    vector.result_cycle = cycle + latency;
    if (last_result_cycle != NONE && vector.result_cycle <= last_result_cycle) begin
      vector.result_cycle = last_result_cycle + 1;
    end
    last_result_cycle = vector.result_cycle;
    log_line($sformatf(
             "issue %0d %0d %0d 0x%08x 0x%0x", INSTANCE, cycle, vector_count, entry.word, next_t0));

    if (flight.size() >= TG_FLIGHT_DEPTH) void'(detect(cycle, "flight", vector_count));
    flight.push_back(vector);

    if (entry.word[TRIG_BIT]) begin
      due.cycle  = next_t0 >>> FRAC_W;
      due.number = vector_count;
      trig_q.push_back(due);
    end
    if (tg_error_at[INSTANCE].exists(vector_count) && tg_error_at[INSTANCE][vector_count] > 0) begin
      due.cycle  = cycle + TG_INJECT_DELAY;
      due.number = vector_count;
      inject_q.push_back(due);
    end
    if (entry.word[END_BIT]) end_issued = 1'b1;

    next_t0 += entry.period;
    vector_count++;
  endfunction

  // --------------------------------------------------------------------------
  // Early in each cycle: outputs, issue and error detection
  // --------------------------------------------------------------------------
  function automatic void drive(longint cycle);
    logic [WORD_W-1:0] word;

    if (cycle == 0) log_line($sformatf("tgstate %0d 0 %s", INSTANCE, state_name(state)));

    // Reset of the model
    if (reset_index < tg_reset_q[INSTANCE].size() && tg_reset_q[INSTANCE][reset_index] <= cycle)
    begin
      reset_index++;
      log_line($sformatf("tgreset %0d %0d", INSTANCE, cycle));
      clear_run();
      set_state(cycle, TG_IDLE);
    end

    // Results, in vector order
    res_valid_o = 1'b0;
    res_data_o  = '0;
    res_last_o  = 1'b0;
    if (flight.size() != 0 && flight[0].result_cycle == cycle &&
        (abort_cycle == NONE || cycle <= abort_cycle)) begin
      word                     = '0;
      word[FAIL_LSB+:PINS]     = flight[0].fail;
      word[COMPARED_LSB+:PINS] = flight[0].compared;
      word[SEQ_LSB+:SEQ_W]     = SEQ_W'(flight[0].number);
      res_valid_o              = 1'b1;
      res_data_o               = word;
      res_last_o               = flight[0].word[END_BIT];
      last_left                = flight[0].word[END_BIT];
      void'(flight.pop_front());
      result_count++;
    end else if (abort_cycle != NONE && cycle == abort_cycle + 1 && !last_left) begin
      word                 = '0;
      word[SEQ_LSB+:SEQ_W] = SEQ_W'(result_count);
      word[ERROR_BIT]      = 1'b1;
      res_valid_o          = 1'b1;
      res_data_o           = word;
      res_last_o           = 1'b1;
      result_count++;
    end

    // Trigger in the cycle of t0
    trig_o = 1'b0;
    while (trig_q.size() != 0 && trig_q[0].cycle < cycle) void'(trig_q.pop_front());
    if (trig_q.size() != 0 && trig_q[0].cycle == cycle &&
        (abort_cycle == NONE || cycle <= abort_cycle)) begin
      trig_o = 1'b1;
      void'(trig_q.pop_front());
    end

    // Ready from the level at the start of the cycle
    vec_ready_o = (state == TG_ARMED || state == TG_RUNNING) && level() < TG_FIFO_DEPTH &&
        !end_taken && !held(cycle) && (tg_ready_percent[INSTANCE] >= 100 || random_below(
                                       INSTANCE, STREAM_READY, 100) < tg_ready_percent[INSTANCE]);

    // Issue of the head vector once its time is within LEAD
    if (state == TG_RUNNING && abort_cycle == NONE && !end_issued &&
        next_t0 < ((cycle + TG_LEAD) <<< FRAC_W)) begin
      if (fifo.size() != 0 && fifo[0].take_cycle <= cycle - TG_ISSUE_DELAY) issue(cycle);
      else void'(detect(cycle, "underrun", vector_count));
    end

    // Injected error, used up once it is detected
    if (inject_q.size() != 0 && inject_q[0].cycle == cycle) begin
      if (state == TG_RUNNING && detect(cycle, "inject", inject_q[0].number)) begin
        tg_error_at[INSTANCE][inject_q[0].number]--;
      end
      void'(inject_q.pop_front());
    end
  endfunction

  // --------------------------------------------------------------------------
  // Late in each cycle: take, commands and the state of the next cycle
  // --------------------------------------------------------------------------
  function automatic void sample (longint cycle);
    fifo_entry_t entry;
    tg_state_e   current;

    current = state;

    // Take
    if (vec_valid_i && vec_ready_o) begin
      entry.word       = vec_data_i;
      entry.take_cycle = cycle;
      entry.period     = tg_period[INSTANCE][word_set(vec_data_i)];
      fifo.push_back(entry);
      if (vec_data_i[END_BIT]) end_taken = 1'b1;
    end

    // Abort command, before a start in the same cycle
    if (abort_index < tg_abort_q[INSTANCE].size() && tg_abort_q[INSTANCE][abort_index] <= cycle)
    begin
      abort_index++;
      log_line($sformatf("tgabort %0d %0d", INSTANCE, cycle));
      if (current == TG_ARMED) begin
        clear_run();
        set_state(cycle + 1, TG_IDLE);
        return;
      end
      if (current == TG_RUNNING) void'(detect(cycle, "abort", vector_count));
    end

    // End of the run
    if (current == TG_RUNNING) begin
      if (abort_cycle != NONE && cycle == abort_cycle) begin
        fifo.delete();
        set_state(cycle + 1, TG_DRAINING);
      end else if (last_left && abort_cycle == NONE) begin
        set_state(cycle + 1, TG_IDLE);
      end
    end else if (current == TG_DRAINING && cycle == abort_cycle + TG_DRAIN_CYCLES) begin
      set_state(cycle + 1, TG_IDLE);
    end

    // Arm, at the first cycle from the case cycle on in which the model is idle
    if (arm_index < tg_arm_q[INSTANCE].size() && tg_arm_q[INSTANCE][arm_index] <= cycle) begin
      arm_pending = 1'b1;
      arm_index++;
    end
    if (current == TG_IDLE && (arm_pending || tg_auto_level[INSTANCE] != 0)) begin
      arm_pending = 1'b0;
      clear_run();
      log_line($sformatf("tgarm %0d %0d", INSTANCE, cycle));
      set_state(cycle + 1, TG_ARMED);
      return;
    end

    // Start, likewise while armed
    if (start_index < tg_start_q[INSTANCE].size() && tg_start_q[INSTANCE][start_index] <= cycle)
    begin
      start_pending = 1'b1;
      start_index++;
    end
    if (current == TG_ARMED && (start_pending || auto_start)) begin
      start_pending = 1'b0;
      next_t0       = (cycle + TG_LEAD) <<< FRAC_W;
      u_device.run_start();
      log_line($sformatf("tgstart %0d %0d", INSTANCE, cycle));
      set_state(cycle + 1, TG_RUNNING);
    end
  endfunction

endmodule
