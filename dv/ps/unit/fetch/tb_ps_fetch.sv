// ============================================================================
// tb_ps_fetch.sv : unit testbench of the pattern sequencer fetch unit
// ============================================================================

module tb_ps_fetch;
  import tmu_ps_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int     PROGRAMS_DEFAULT = 2000;
  localparam int     MAX_PROGRAM      = 700;
  localparam int     MAX_REPORTS      = 20;
  localparam int     STALL_LIMIT      = 200;
  localparam int     PM_WAIT_LIMIT    = 6;
  localparam int     QUIET_CYCLES     = 4;
  localparam longint WATCHDOG         = 64'd200_000_000;

  // Cycles from the start pulse, and from a decision pulse, to the line at
  // the queue head: the memory read and the queue write.
  localparam int     HEAD_LATENCY     = 2;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                         clk;
  logic                         rst_n;
  ps_ctrl_t                     ctrl;
  logic         [LINE_ADDR_W-1:0] start_addr;
  ps_decision_t                 decision;
  logic                         stop_take;
  logic                         lq_valid;
  ps_lq_entry_t                 lq_entry;
  logic                         lq_pop;
  ps_pm_req_t                   pm_req;
  logic                         pm_ready;
  logic         [ APB_DATA_W-1:0] pm_rdata;

  tmu_ps_fetch u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .ctrl_i      (ctrl),
    .start_addr_i(start_addr),
    .decision_i  (decision),
    .stop_take_i (stop_take),
    .lq_valid_o  (lq_valid),
    .lq_entry_o  (lq_entry),
    .lq_pop_i    (lq_pop),
    .pm_req_i    (pm_req),
    .pm_ready_o  (pm_ready),
    .pm_rdata_o  (pm_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // ==========================================================================
  // Results
  // ==========================================================================
  int     errors = 0;
  int     programs = 0;
  int     runs = 0;
  longint lines_compared = 0;
  int     error_lines = 0;
  int     end_lines = 0;
  int     decisions = 0;
  int     stops = 0;
  int     flushes = 0;
  int     resets = 0;
  int     pm_writes = 0;
  int     pm_reads = 0;
  int     measured_runs = 0;
  longint measured_cycles = 0;
  longint bubbles = 0;
  longint wait_cycles = 0;
  int     op_seen[16];
  int     entry_seen[LINES_PER_WORD];
  int     cause_seen[8];

  // Lines by kind and word position. Every line but NEXT ends its segment,
  // so these count each operation as the last line of a segment.
  typedef enum int {
    SEEN_LOOP,
    SEEN_ENDLOOP_BACK,
    SEEN_ENDLOOP_EXIT,
    SEEN_JUMP,
    SEEN_CALL,
    SEEN_RETURN,
    SEEN_MATCH,
    SEEN_ENDMATCH,
    SEEN_END,
    SEEN_ERROR,
    SEEN_WORD_END,
    SEEN_TARGET,
    SEEN_KINDS
  } seen_e;

  int     seen_at[SEEN_KINDS][LINES_PER_WORD];

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("FAIL [cycle %0d] %s", cyc, msg);
    end
  endfunction

  task automatic tick();
    @(posedge clk);
    #1;
    if (cyc > WATCHDOG) begin
      $display("FAIL watchdog after %0d cycles", cyc);
      $fatal(1, "watchdog");
    end
  endtask

  function automatic int unsigned chance(int unsigned per_mille);
    return ($urandom_range(999, 0) < per_mille) ? 1 : 0;
  endfunction

  function automatic string list(int counts[]);
    string text = "";
    foreach (counts[index]) text = {text, $sformatf(" %0d", counts[index])};
    return text;
  endfunction

  function automatic int wrap_line(int line);
    return ((line % PM_LINES) + PM_LINES) % PM_LINES;
  endfunction

  // ==========================================================================
  // Pattern memory image, as written through the access port
  // ==========================================================================
  ps_line_t image[PM_LINES];

  task automatic idle_inputs();
    ctrl       = '0;
    decision   = '0;
    stop_take  = 1'b0;
    lq_pop     = 1'b0;
    pm_req     = '0;
    start_addr = '0;
  endtask

  // One access, held until ready. The request is dropped in the cycle after
  // the ready cycle.
  task automatic pm_access(input bit write, input int line, input bit high, input logic [3:0] strb,
                           input logic [31:0] wdata, output logic [31:0] rdata);
    int waits;
    pm_req = '{
        valid: 1'b1,
        write: write,
        line: LINE_ADDR_W'(line),
        high: high,
        strb: strb,
        wdata: wdata
    };
    waits = 0;
    while (!pm_ready) begin
      tick();
      waits++;
      if (waits > PM_WAIT_LIMIT) begin
        fail($sformatf("pattern memory access to line %0d never completed", line));
        break;
      end
    end
    rdata = pm_rdata;
    tick();
    pm_req = '0;
  endtask

  task automatic pm_write_half(int line, bit high, logic [3:0] strb, logic [31:0] wdata);
    logic [31:0] rdata;
    logic [63:0] value;
    pm_access(1'b1, line, high, strb, wdata, rdata);
    value = image[line];
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) value[32*high+8*lane+:8] = wdata[8*lane+:8];
    end
    image[line] = value;
    pm_writes++;
  endtask

  task automatic pm_check_half(int line, bit high);
    logic [31:0] rdata;
    logic [63:0] value;
    pm_access(1'b0, line, high, 4'h0, $urandom, rdata);
    value = image[line];
    if (rdata !== value[32*high+:32]) begin
      fail($sformatf("read of line %0d half %0d gave %08x, expected %08x", line, high, rdata,
                     value[32*high+:32]));
    end
    pm_reads++;
  endtask

  // A line is written as two halves, or at times in pieces with random
  // strobes after random contents, which exercises the read-modify-write.
  task automatic pm_load_line(int line, ps_line_t value);
    logic [63:0] bits;
    logic [ 3:0] strb;
    bits = value;
    if (chance(150)) begin
      for (int high = 0; high < 2; high++) begin
        pm_write_half(line, high[0], 4'hf, $urandom);
        strb = 4'($urandom);
        pm_write_half(line, high[0], strb, bits[32*high+:32]);
        pm_write_half(line, high[0], ~strb, bits[32*high+:32]);
        if (chance(100)) pm_write_half(line, high[0], 4'h0, $urandom);
      end
    end else begin
      pm_write_half(line, 1'b0, 4'hf, bits[31:0]);
      pm_write_half(line, 1'b1, 4'hf, bits[63:32]);
    end
    if (image[line] !== value) fail($sformatf("image of line %0d not as written", line));
  endtask

  // ==========================================================================
  // Program generator
  // ==========================================================================
  // Lines are generated in order from a base address, with calls patched
  // once every subroutine has its place.
  ps_line_t program_lines[$];
  int       program_base;
  int       patch_line[$];
  int       patch_sub[$];
  int       sub_entry[$];
  int       sub_count;

  function automatic ps_line_t make_line(int op, int arg);
    ps_line_t line;
    line.codes    = 24'($urandom);
    line.set      = 6'($urandom);
    line.reserved = 1'($urandom);
    line.trig     = 1'($urandom);
    line.repeats  = chance(200) ? 12'($urandom) : 12'($urandom_range(3, 0));
    line.op       = ps_op_e'(op);
    line.arg      = 16'(arg);
    return line;
  endfunction

  function automatic int here();
    return program_lines.size();
  endfunction

  function automatic int absolute(int relative);
    return wrap_line(program_base + relative);
  endfunction

  function automatic void emit(int op, int arg);
    program_lines.push_back(make_line(op, arg));
  endfunction

  // Loop and match counts, mostly small so that runs reach END
  function automatic int count_arg();
    int pick = $urandom_range(99, 0);
    if (pick < 60) return $urandom_range(2, 0);
    if (pick < 85) return $urandom_range(8, 3);
    if (pick < 96) return $urandom_range(40, 9);
    return $urandom_range(65535, 0);
  endfunction

  // Any operation, with targets inside the program
  function automatic ps_line_t random_line(int size);
    int op;
    int pick = $urandom_range(99, 0);
    if (pick < 35) op = OP_NEXT;
    else if (pick < 90) op = $urandom_range(int'(OP_END), int'(OP_LOOP));
    else op = $urandom_range(15, 9);
    if (op == OP_JUMP || op == OP_CALL) begin
      return make_line(op, absolute($urandom_range(size - 1, 0)) | ($urandom_range(15, 0) << 12));
    end
    if (op == OP_LOOP || op == OP_MATCH) return make_line(op, count_arg());
    return make_line(op, $urandom);
  endfunction

  function automatic void emit_plain(int count);
    for (int index = 0; index < count; index++) emit(OP_NEXT, $urandom);
  endfunction

  function automatic void gen_block(int depth, int loops, bit in_match, int sub);
    int items = $urandom_range(4, 1);
    for (int item = 0; item < items; item++) begin
      int pick = (here() > MAX_PROGRAM / 2) ? 0 : $urandom_range(99, 0);
      if (pick < 28) begin
        emit_plain($urandom_range(3, 1));
      end else if (pick < 48 && depth > 0) begin
        // loop, at times with the ENDLOOP as its only body line
        emit(OP_LOOP, count_arg());
        if (!chance(300)) gen_block(depth - 1, loops + 1, in_match, sub);
        emit(OP_ENDLOOP, $urandom);
      end else if (pick < 58 && depth > 0 && (!in_match || chance(30))) begin
        emit(OP_MATCH, $urandom_range(4, 0));
        if (!chance(300)) gen_block(depth - 1, loops, 1'b1, sub);
        emit(OP_ENDMATCH, $urandom);
      end else if (pick < 70 && sub + 1 < sub_count) begin
        patch_line.push_back(here());
        patch_sub.push_back($urandom_range(sub_count - 1, sub + 1));
        emit(OP_CALL, 0);
      end else if (pick < 78) begin
        // JUMP over dead lines, to any position of a word
        int skip = $urandom_range(4, 0);
        emit(OP_JUMP, absolute(here() + 1 + skip));
        for (int index = 0; index < skip; index++) program_lines.push_back(random_line(here() + 1));
      end else if (pick < 85 && loops < LOOP_DEPTH) begin
        // LOOP, NEXT, ENDLOOP, NEXT in one word
        while (absolute(here()) % LINES_PER_WORD != 0) emit(OP_NEXT, $urandom);
        emit(OP_LOOP, $urandom_range(3, 0));
        emit(OP_NEXT, $urandom);
        emit(OP_ENDLOOP, $urandom);
        emit(OP_NEXT, $urandom);
      end else if (pick < 88) begin
        emit(OP_CALL, absolute(here() + 1));
      end else begin
        emit_plain(1);
      end
    end
  endfunction

  // mode 0: structured, 1: structured with a few random lines, 2: random
  function automatic void gen_program(int mode);
    program_lines.delete();
    patch_line.delete();
    patch_sub.delete();
    sub_entry.delete();
    program_base = $urandom_range(PM_LINES - 1, 0);

    if (mode == 2) begin
      int size = $urandom_range(48, 4);
      for (int index = 0; index < size - 1; index++) program_lines.push_back(random_line(size));
      emit(OP_END, $urandom);
      return;
    end

    sub_count = $urandom_range(5, 0);
    gen_block(3, 0, 1'b0, -1);
    emit(OP_END, $urandom);
    for (int sub = 0; sub < sub_count; sub++) begin
      for (int index = $urandom_range(3, 0); index > 0; index--) begin
        program_lines.push_back(random_line(here() + 1));
      end
      sub_entry.push_back(here());
      if (!chance(250)) gen_block(1, 0, 1'b0, sub);
      emit(OP_RETURN, $urandom);
    end
    foreach (patch_line[index]) begin
      program_lines[patch_line[index]].arg = 16'(absolute(sub_entry[patch_sub[index]]));
    end

    if (mode == 1) begin
      for (int count = $urandom_range(3, 1); count > 0; count--) begin
        program_lines[$urandom_range(here() - 2, 0)] = random_line(here());
      end
    end
  endfunction

  // Short programs for the named corner cases, at a random base
  function automatic void gen_directed(int index);
    program_lines.delete();
    program_base = $urandom_range(PM_LINES / LINES_PER_WORD - 1, 0) * LINES_PER_WORD;
    unique case (index)
      0: begin
        // LOOP, NEXT, ENDLOOP, NEXT in one word
        emit(OP_LOOP, 2);
        emit(OP_NEXT, 0);
        emit(OP_ENDLOOP, 0);
        emit(OP_NEXT, 0);
        emit(OP_END, 0);
      end
      1: begin
        // nested loops ending on consecutive lines
        emit(OP_LOOP, 1);
        emit(OP_LOOP, 2);
        emit(OP_NEXT, 0);
        emit(OP_ENDLOOP, 0);
        emit(OP_ENDLOOP, 0);
        emit(OP_END, 0);
      end
      2: begin
        // CALL to the next line, whose second RETURN has no call open
        emit(OP_CALL, absolute(1));
        emit(OP_NEXT, 0);
        emit(OP_RETURN, 0);
      end
      3: begin
        // RETURN right after CALL, one-line subroutine
        emit(OP_CALL, absolute(2));
        emit(OP_END, 0);
        emit(OP_RETURN, 0);
      end
      4: begin
        // ENDLOOP followed by ENDMATCH
        emit(OP_MATCH, 3);
        emit(OP_LOOP, 1);
        emit(OP_ENDLOOP, 0);
        emit(OP_ENDMATCH, 0);
        emit(OP_END, 0);
      end
      5: begin
        // one-line loop and one-line match body
        emit(OP_LOOP, 3);
        emit(OP_ENDLOOP, 0);
        emit(OP_MATCH, 2);
        emit(OP_ENDMATCH, 0);
        emit(OP_END, 0);
      end
      6: begin
        // transfers into positions 3, 2, 1 and 0
        emit(OP_JUMP, absolute(7));
        emit_plain(6);
        emit(OP_JUMP, absolute(10));
        emit_plain(2);
        emit(OP_JUMP, absolute(13));
        emit_plain(2);
        emit(OP_JUMP, absolute(16));
        emit_plain(2);
        emit(OP_END, 0);
      end
      7: begin
        // five nested loops
        for (int level = 0; level < 5; level++) emit(OP_LOOP, 1);
        emit(OP_END, 0);
      end
      8: begin
        // five nested calls, each to the next line
        for (int level = 0; level < 5; level++) emit(OP_CALL, absolute(level + 1));
        emit(OP_END, 0);
      end
      9: begin
        // MATCH in a match body, then END in a match body
        emit(OP_MATCH, 1);
        emit(OP_MATCH, 1);
      end
      10: begin
        emit(OP_MATCH, 1);
        emit(OP_END, 0);
      end
      11: begin
        // ENDLOOP inside a call opened in the loop
        emit(OP_LOOP, 1);
        emit(OP_CALL, absolute(2));
        emit(OP_ENDLOOP, 0);
      end
      12: begin
        // RETURN and ENDMATCH with nothing open
        emit(OP_NEXT, 0);
        emit(OP_RETURN, 0);
      end
      13: begin
        emit(OP_ENDMATCH, 0);
      end
      14: begin
        // reserved operation at the last position
        emit_plain(3);
        emit(9 + $urandom_range(6, 0), 0);
      end
      default: begin
        // four full words of NEXT, then END at position 0
        emit_plain(16);
        emit(OP_END, 0);
      end
    endcase
  endfunction

  localparam int DIRECTED = 16;

  task automatic load_program();
    foreach (program_lines[index]) pm_load_line(absolute(index), program_lines[index]);
    for (int count = $urandom_range(8, 2); count > 0; count--) begin
      pm_check_half(absolute($urandom_range(program_lines.size() - 1, 0)), 1'($urandom));
    end
  endtask

  // ==========================================================================
  // Next-line model
  // ==========================================================================
  typedef enum {
    NEST_LOOP,
    NEST_CALL,
    NEST_MATCH
  } model_nest_e;

  int          model_pc;
  model_nest_e model_nest     [$];
  int          model_loop_body[$];
  int          model_loop_done[$];
  int          model_loop_total[$];
  int          model_return   [$];
  bit          model_match;
  int          model_match_body;
  int          model_match_done;
  int          model_match_total;

  function automatic void model_start(int addr);
    model_pc = addr;
    model_nest.delete();
    model_loop_body.delete();
    model_loop_done.delete();
    model_loop_total.delete();
    model_return.delete();
    model_match = 1'b0;
  endfunction

  function automatic bit innermost(model_nest_e kind);
    return model_nest.size() != 0 && model_nest[$] == kind;
  endfunction

  function automatic ps_lq_entry_t model_expect();
    ps_lq_entry_t expect_entry;
    ps_line_t     line;
    int           op;
    bit           error;
    int           cause;
    line  = image[model_pc];
    op    = int'(line.op);
    error = 1'b0;
    cause = 0;
    case (op)
      OP_NEXT, OP_JUMP: ;
      OP_LOOP: begin
        error = (model_loop_body.size() == LOOP_DEPTH);
        cause = 1;
      end
      OP_CALL: begin
        error = (model_return.size() == CALL_DEPTH);
        cause = 2;
      end
      OP_MATCH: begin
        error = model_match;
        cause = 3;
      end
      OP_END: begin
        error = model_match;
        cause = 4;
      end
      OP_ENDLOOP: begin
        error = !innermost(NEST_LOOP);
        cause = 5;
      end
      OP_RETURN: begin
        error = !innermost(NEST_CALL);
        cause = 6;
      end
      OP_ENDMATCH: begin
        error = !innermost(NEST_MATCH);
        cause = 7;
      end
      default: begin
        error = 1'b1;
        cause = 0;
      end
    endcase
    expect_entry = '{
        line: line,
        addr: LINE_ADDR_W'(model_pc),
        body: model_match,
        match_last: (op == OP_ENDMATCH) && !error && (model_match_done + 1 == model_match_total),
        error: error,
        cause: error ? CAUSE_W'(cause) : '0
    };
    return expect_entry;
  endfunction

  // Moves past the line at model_pc. pass is the decision of an ENDMATCH.
  function automatic void model_advance(bit pass);
    ps_line_t line = image[model_pc];
    int       after = wrap_line(model_pc + 1);
    int       pos = model_pc % LINES_PER_WORD;
    case (int'(line.op))
      OP_NEXT: if (pos == LINES_PER_WORD - 1) seen_at[SEEN_WORD_END][pos]++;
      OP_LOOP: seen_at[SEEN_LOOP][pos]++;
      OP_ENDLOOP: begin
        if (model_loop_done[$] + 1 < model_loop_total[$]) seen_at[SEEN_ENDLOOP_BACK][pos]++;
        else seen_at[SEEN_ENDLOOP_EXIT][pos]++;
      end
      OP_JUMP: seen_at[SEEN_JUMP][pos]++;
      OP_CALL: seen_at[SEEN_CALL][pos]++;
      OP_RETURN: seen_at[SEEN_RETURN][pos]++;
      OP_MATCH: seen_at[SEEN_MATCH][pos]++;
      OP_ENDMATCH: seen_at[SEEN_ENDMATCH][pos]++;
      default: ;
    endcase
    case (int'(line.op))
      OP_LOOP: begin
        model_nest.push_back(NEST_LOOP);
        model_loop_body.push_back(after);
        model_loop_done.push_back(0);
        model_loop_total.push_back(int'(line.arg) + 1);
        model_pc = after;
      end
      OP_ENDLOOP: begin
        model_loop_done[$]++;
        if (model_loop_done[$] < model_loop_total[$]) begin
          model_pc = model_loop_body[$];
        end else begin
          void'(model_nest.pop_back());
          void'(model_loop_body.pop_back());
          void'(model_loop_done.pop_back());
          void'(model_loop_total.pop_back());
          model_pc = after;
        end
      end
      OP_JUMP: model_pc = int'(line.arg[LINE_ADDR_W-1:0]);
      OP_CALL: begin
        model_nest.push_back(NEST_CALL);
        model_return.push_back(after);
        model_pc = int'(line.arg[LINE_ADDR_W-1:0]);
      end
      OP_RETURN: begin
        void'(model_nest.pop_back());
        model_pc = model_return.pop_back();
      end
      OP_MATCH: begin
        model_nest.push_back(NEST_MATCH);
        model_match       = 1'b1;
        model_match_body  = after;
        model_match_done  = 0;
        model_match_total = int'(line.arg) + 1;
        model_pc          = after;
      end
      OP_ENDMATCH: begin
        model_match_done++;
        if (pass || model_match_done == model_match_total) begin
          void'(model_nest.pop_back());
          model_match = 1'b0;
          model_pc    = after;
        end else begin
          model_pc = model_match_body;
        end
      end
      default: model_pc = after;
    endcase
    if (model_pc != after) seen_at[SEEN_TARGET][model_pc%LINES_PER_WORD]++;
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================
  typedef enum {
    END_BY_PROGRAM,
    END_BY_STOP,
    END_BY_FLUSH,
    END_BY_RESET
  } run_end_e;

  task automatic apply_reset();
    #2;
    rst_n = 1'b0;
    idle_inputs();
    repeat ($urandom_range(3, 1)) tick();
    rst_n = 1'b1;
    resets++;
    if (lq_valid) fail("line queue not empty in reset");
  endtask

  task automatic run_program(int pop_per_mille, int pass_per_mille, run_end_e finish,
                             int limit);
    ps_lq_entry_t expect_entry;
    longint       start_cycle;
    longint       decision_due;
    longint       decision_cycle;
    longint       head_cycle;
    bit           decision_pass;
    bit           in_wait;
    bit           done;
    bit           ended;
    bit           measure;
    int           popped;
    int           stall;

    runs++;
    measure        = (pop_per_mille == 1000);
    model_start(absolute(0));
    start_addr     = LINE_ADDR_W'(absolute(0));
    ctrl           = '{running: 1'b1, start: 1'b1, flush: 1'b0};
    start_cycle    = cyc;
    decision_due   = -1;
    decision_cycle = -1;
    head_cycle     = -1;
    in_wait        = 1'b0;
    done           = 1'b0;
    ended          = 1'b0;
    popped         = 0;
    stall          = 0;
    if (measure) measured_runs++;

    while (!ended) begin
      tick();
      ctrl.start = 1'b0;
      decision   = '0;
      stop_take  = 1'b0;
      lq_pop     = 1'b0;

      // first line and the line after each decision, at a fixed latency
      if (head_cycle < 0 && lq_valid) begin
        head_cycle = cyc;
        if (cyc != start_cycle + HEAD_LATENCY) begin
          fail($sformatf("first line at the head %0d cycles after start", cyc - start_cycle));
        end
      end
      if (decision_cycle >= 0 && cyc <= decision_cycle + HEAD_LATENCY) begin
        if (lq_valid != (cyc == decision_cycle + HEAD_LATENCY)) begin
          fail($sformatf("line queue valid %0b %0d cycles after a decision", lq_valid,
                         cyc - decision_cycle));
        end
        if (cyc == decision_cycle + HEAD_LATENCY) begin
          decision_cycle = -1;
          in_wait        = 1'b0;
        end
      end

      if (decision_due == cyc) begin
        decision       = '{valid: 1'b1, pass: decision_pass};
        decision_cycle = cyc;
        decision_due   = -1;
        decisions++;
      end

      // Bubbles: cycles without a line between the first line and END, other
      // than match waits
      if (measure && head_cycle >= 0 && !done) begin
        measured_cycles++;
        if (in_wait) begin
          wait_cycles++;
        end else if (!lq_valid) begin
          bubbles++;
        end
      end

      if (done) begin
        // Nothing more after END or a pattern error
        stall++;
        if (lq_valid) fail("line in the queue after the last line of the run");
        if (stall >= QUIET_CYCLES) begin
          ended = 1'b1;
          ctrl  = '0;
        end
      end else if (finish == END_BY_RESET && popped >= limit) begin
        apply_reset();
        pm_check_half(absolute(0), 1'($urandom));
        ended = 1'b1;
      end else if (popped >= limit) begin
        decision_due   = -1;
        decision_cycle = -1;
        in_wait        = 1'b0;
        done           = 1'b1;
        stall          = 0;
        if (finish == END_BY_FLUSH) begin
          ctrl.flush = 1'b1;
          flushes++;
          tick();
          ctrl = '{running: 1'b0, start: 1'b0, flush: 1'b0};
          stall = 1;
        end else begin
          stop_take = 1'b1;
          stops++;
        end
        if (lq_valid && stall == 1) fail("line queue not emptied by the flush");
      end else begin
        if (lq_valid && chance(pop_per_mille)) begin
          lq_pop       = 1'b1;
          expect_entry = model_expect();
          popped++;
          lines_compared++;
          if (lq_entry !== expect_entry) begin
            fail($sformatf(
                 "line %0d: got addr %03x op %0d error %0b cause %0d body %0b last %0b, expected addr %03x op %0d error %0b cause %0d body %0b last %0b",
                 popped, lq_entry.addr, lq_entry.line.op, lq_entry.error, lq_entry.cause,
                 lq_entry.body, lq_entry.match_last, expect_entry.addr, expect_entry.line.op,
                 expect_entry.error, expect_entry.cause, expect_entry.body,
                 expect_entry.match_last));
            limit = popped;
          end
          op_seen[expect_entry.line.op]++;
          if (expect_entry.error) begin
            error_lines++;
            cause_seen[expect_entry.cause]++;
            seen_at[SEEN_ERROR][expect_entry.addr[POS_W-1:0]]++;
            done  = 1'b1;
            stall = 0;
          end else if (expect_entry.line.op == OP_END) begin
            end_lines++;
            seen_at[SEEN_END][expect_entry.addr[POS_W-1:0]]++;
            done  = 1'b1;
            stall = 0;
          end else if (expect_entry.line.op == OP_ENDMATCH) begin
            decision_pass = chance(pass_per_mille);
            decision_due  = cyc + $urandom_range(12, 1);
            in_wait       = 1'b1;
            model_advance(decision_pass);
          end else begin
            model_advance(1'b0);
          end
        end

        // The fetch never idles outside a match wait
        if (lq_valid || in_wait) begin
          stall = 0;
        end else begin
          stall++;
          if (stall > STALL_LIMIT) begin
            fail("no line in the queue for too long");
            limit = popped;
          end
        end
      end
    end
  endtask

  // Records the entry position of every fetched word
  always @(posedge clk) begin
    if (rst_n && u_dut.decode) begin
      for (int pos = 0; pos < LINES_PER_WORD; pos++) begin
        if (u_dut.pos_q[pos]) entry_seen[pos]++;
      end
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================
  task automatic one_program(int mode, int directed);
    int       pick;
    int       pop_per_mille;
    int       pass_per_mille;
    run_end_e finish;
    int       limit;

    if (directed >= 0) begin
      gen_directed(directed);
    end else begin
      do gen_program(mode); while (program_lines.size() > MAX_PROGRAM);
    end
    programs++;
    load_program();
    tick();

    pick = $urandom_range(99, 0);
    pop_per_mille = (pick < 45) ? 1000 : (pick < 70) ? 700 : (pick < 90) ? 300 : 100;
    pass_per_mille = $urandom_range(2, 0) * 400 + 100;
    limit = $urandom_range(3000, 50);
    pick = $urandom_range(99, 0);
    finish = (pick < 60) ? END_BY_PROGRAM : (pick < 80) ? END_BY_STOP :
        (pick < 95) ? END_BY_FLUSH : END_BY_RESET;
    if (finish != END_BY_PROGRAM) limit = $urandom_range(limit, 1);
    run_program(pop_per_mille, pass_per_mille, finish, limit);

    // an access in the first cycle after the run
    if (chance(100)) begin
      pm_check_half(absolute(0), 1'($urandom));
    end
  endtask

  initial begin
    int program_total;
    int mode_pick;

    if (!$value$plusargs("programs=%d", program_total)) program_total = PROGRAMS_DEFAULT;
    foreach (image[line]) image[line] = 'x;
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;

    // access in the first cycle after reset
    pm_write_half(0, 1'b0, 4'hf, $urandom);
    pm_check_half(0, 1'b0);

    for (int index = 0; index < DIRECTED; index++) begin
      repeat (2) one_program(0, index);
    end
    for (int index = 0; index < program_total; index++) begin
      mode_pick = $urandom_range(99, 0);
      one_program((mode_pick < 55) ? 0 : (mode_pick < 80) ? 1 : 2, -1);
    end

    $display("tb_ps_fetch: %0d programs, %0d runs, %0d lines compared", programs, runs,
             lines_compared);
    $display("tb_ps_fetch: %0d END lines, %0d pattern errors, %0d decisions", end_lines,
             error_lines, decisions);
    $display("tb_ps_fetch: %0d stops, %0d flushes, %0d resets, %0d writes, %0d reads", stops,
             flushes, resets, pm_writes, pm_reads);
    $display("tb_ps_fetch: popped every clock in %0d runs, %0d cycles, %0d in match waits, %0d bubbles",
             measured_runs, measured_cycles, wait_cycles, bubbles);
    $display("tb_ps_fetch: lines by operation 0 to 15: %s", list(op_seen));
    $display("tb_ps_fetch: pattern errors by cause 0 to 7: %s", list(cause_seen));
    $display("tb_ps_fetch: words entered at positions 0 to 3: %s", list(entry_seen));
    for (int kind = 0; kind < SEEN_KINDS; kind++) begin
      $display("tb_ps_fetch: %-16s at positions 0 to 3: %s", seen_e'(kind), list(seen_at[kind]));
      for (int pos = 0; pos < LINES_PER_WORD; pos++) begin
        if (seen_at[kind][pos] == 0 && (kind != SEEN_WORD_END || pos == LINES_PER_WORD - 1)) begin
          fail($sformatf("%s never seen at position %0d", seen_e'(kind), pos));
        end
      end
    end

    if (bubbles != 0) fail($sformatf("%0d bubbles with the queue popped every clock", bubbles));
    for (int cause = 0; cause < 8; cause++) begin
      if (cause_seen[cause] == 0) fail($sformatf("pattern error cause %0d never seen", cause));
    end
    for (int op = 0; op <= int'(OP_END); op++) begin
      if (op_seen[op] == 0) fail($sformatf("operation %0d never popped", op));
    end

    if (errors != 0) begin
      $display("FAIL tb_ps_fetch: %0d errors", errors);
      $fatal(1, "tb_ps_fetch failed");
    end
    $display("PASS tb_ps_fetch");
    $finish;
  end

endmodule
