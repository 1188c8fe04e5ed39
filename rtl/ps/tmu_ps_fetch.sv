// ============================================================================
// tmu_ps_fetch.sv : pattern memory, control flow and line queue
// ============================================================================

`include "tmu_assert.svh"

module tmu_ps_fetch
  import tmu_ps_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Run control
  input ps_ctrl_t                   ctrl_i,
  input logic     [LINE_ADDR_W-1:0] start_addr_i,

  // Decisions, registered pulses from the tracker
  input ps_decision_t decision_i,
  input logic         stop_take_i,

  // Line queue head. The head is read straight from the queue flops, and a
  // pop removes it at the end of the cycle.
  output logic         lq_valid_o,
  output ps_lq_entry_t lq_entry_o,
  input  logic         lq_pop_i,

  // Pattern memory access while idle
  input  ps_pm_req_t                  pm_req_i,
  output logic                        pm_ready_o,
  output logic       [APB_DATA_W-1:0] pm_rdata_o
);

  localparam int unsigned BANK_W = $clog2(PM_BANKS);
  localparam int unsigned BANK_ADDR_W = $clog2(PM_BANK_DEPTH);
  localparam int unsigned LQ_PTR_W = $clog2(LQ_DEPTH);
  localparam int unsigned PUSH_W = $clog2(LQ_PUSH_MAX + 1);
  localparam int unsigned LQ_ROOM_LEVEL = LQ_DEPTH - LQ_PUSH_MAX;
  localparam int unsigned LAST_POS = LINES_PER_WORD - 1;
  localparam int unsigned HALF_W = APB_DATA_W;
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned NEST_W = $clog2(NEST_DEPTH + 1);

  // Kind of an open structure, innermost first on the nesting stack
  typedef enum logic [1:0] {
    NEST_NONE  = 2'd0,
    NEST_LOOP  = 2'd1,
    NEST_CALL  = 2'd2,
    NEST_MATCH = 2'd3
  } nest_e;

  // Loop or match context. count is the number of iterations left after the
  // current one, and last is set exactly when count is zero.
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] body;
    logic [ITER_W-1:0]      count;
    logic                   last;
  } iter_entry_t;

  typedef enum logic [1:0] {
    PM_IDLE  = 2'd0,
    PM_MERGE = 2'd1,
    PM_DONE  = 2'd2
  } pm_state_e;

  // ==========================================================================
  // State
  // ==========================================================================

  // read in flight
  logic                                               rd_valid_q;
  logic         [   LINE_ADDR_W-1:0]                  rd_addr_q;
  logic         [      PM_BANKS-1:0]                  bank_q;
  logic         [LINES_PER_WORD-1:0]                  pos_q;
  logic                                               wait_q;

  // stacks
  logic         [    LOOP_DEPTH-1:0]                  loop_valid_q;
  iter_entry_t  [    LOOP_DEPTH-1:0]                  loop_q;
  logic         [    CALL_DEPTH-1:0]                  call_valid_q;
  logic         [    CALL_DEPTH-1:0][LINE_ADDR_W-1:0] call_q;
  logic                                               match_open_q;
  iter_entry_t                                        match_q;
  nest_e        [    NEST_DEPTH-1:0]                  nest_q;

  // line queue
  ps_lq_entry_t                                       lq_q         [LQ_DEPTH];
  logic         [      LQ_PTR_W-1:0]                  lq_wr_q;
  logic         [      LQ_PTR_W-1:0]                  lq_rd_q;
  logic         [    LQ_LEVEL_W-1:0]                  lq_level_q;
  logic                                               lq_room_q;
  logic                                               lq_valid_q;

  // memory access
  pm_state_e                                          pm_state_q;
  logic         [        HALF_W-1:0]                  pm_rdata_q;

  // ==========================================================================
  // Pattern memory
  // ==========================================================================
  logic         [      PM_BANKS-1:0]                  ram_en;
  logic                                               ram_we;
  logic         [   BANK_ADDR_W-1:0]                  ram_addr;
  ps_line_t     [LINES_PER_WORD-1:0]                  ram_wdata;
  logic         [      PM_BANKS-1:0][  PM_WORD_W-1:0] ram_rdata;
  logic                                               ram_read;
  logic         [   LINE_ADDR_W-1:0]                  next_addr;
  logic         [        BANK_W-1:0]                  next_bank;
  logic         [PM_WORD_ADDR_W-1:0]                  word_addr;
  logic         [     PM_WORD_W-1:0]                  word;
  ps_line_t     [LINES_PER_WORD-1:0]                  lines;

  for (genvar bank = 0; bank < PM_BANKS; bank++) begin : g_bank
    tmu_ram_1p #(
      .DEPTH(PM_BANK_DEPTH),
      .WIDTH(PM_WORD_W)
    ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en[bank]),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata[bank])
    );

    assign ram_en[bank] = (ram_read || ram_we) && (next_bank == BANK_W'(bank));
  end

  assign word_addr = rd_addr_q[LINE_ADDR_W-1:POS_W];
  assign next_bank = next_addr[LINE_ADDR_W-1-:BANK_W];
  assign ram_addr  = next_addr[POS_W+:BANK_ADDR_W];

  // Bank select, one-hot from a flop
  always_comb begin
    word = '0;
    for (int bank = 0; bank < PM_BANKS; bank++) begin
      word |= ram_rdata[bank] & {PM_WORD_W{bank_q[bank]}};
    end
  end

  assign lines = word;

  // ==========================================================================
  // Line decode
  // ==========================================================================
  logic [LINES_PER_WORD-1:0]                  is_next;
  logic [LINES_PER_WORD-1:0]                  is_loop;
  logic [LINES_PER_WORD-1:0]                  is_endloop;
  logic [LINES_PER_WORD-1:0]                  is_jump;
  logic [LINES_PER_WORD-1:0]                  is_call;
  logic [LINES_PER_WORD-1:0]                  is_return;
  logic [LINES_PER_WORD-1:0]                  is_match;
  logic [LINES_PER_WORD-1:0]                  is_endmatch;
  logic [LINES_PER_WORD-1:0]                  is_end;
  logic [LINES_PER_WORD-1:0]                  is_reserved;
  logic [LINES_PER_WORD-1:0]                  arg_zero;
  logic [LINES_PER_WORD-1:0]                  line_error;
  logic [LINES_PER_WORD-1:0][    CAUSE_W-1:0] line_cause;
  logic [LINES_PER_WORD-1:0][LINE_ADDR_W-1:0] line_seq;
  logic [LINES_PER_WORD-1:0][LINE_ADDR_W-1:0] line_next;
  logic                                       loop_full;
  logic                                       call_full;
  logic                                       inner_loop;
  logic                                       inner_call;
  logic                                       inner_match;
  logic                                       loop_again;
  logic [PM_WORD_ADDR_W-1:0]                  word_after;

  assign loop_full   = loop_valid_q[LOOP_DEPTH-1];
  assign call_full   = call_valid_q[CALL_DEPTH-1];
  assign inner_loop  = (nest_q[0] == NEST_LOOP);
  assign inner_call  = (nest_q[0] == NEST_CALL);
  assign inner_match = (nest_q[0] == NEST_MATCH);
  assign loop_again  = !loop_q[0].last;
  assign word_after  = word_addr + PM_WORD_ADDR_W'(1);

  for (genvar pos = 0; pos < LINES_PER_WORD; pos++) begin : g_line
    logic [OP_W-1:0] op;

    assign op = lines[pos].op;
    assign is_next[pos] = (op == OP_NEXT);
    assign is_loop[pos] = (op == OP_LOOP);
    assign is_endloop[pos] = (op == OP_ENDLOOP);
    assign is_jump[pos] = (op == OP_JUMP);
    assign is_call[pos] = (op == OP_CALL);
    assign is_return[pos] = (op == OP_RETURN);
    assign is_match[pos] = (op == OP_MATCH);
    assign is_endmatch[pos] = (op == OP_ENDMATCH);
    assign is_end[pos] = (op == OP_END);
    assign is_reserved[pos] = is_reserved_op(op);
    assign arg_zero[pos] = (lines[pos].arg == '0);

    // Pattern errors against the registered nesting state
    assign line_error[pos] = is_reserved[pos] ||
        (is_loop[pos] && loop_full) ||
        (is_call[pos] && call_full) ||
        ((is_match[pos] || is_end[pos]) && match_open_q) ||
        (is_endloop[pos] && !inner_loop) ||
        (is_return[pos] && !inner_call) ||
        (is_endmatch[pos] && !inner_match);

    always_comb begin
      line_cause[pos] = CAUSE_RESERVED_OP;
      if (is_loop[pos]) line_cause[pos] = CAUSE_LOOP_DEPTH;
      if (is_call[pos]) line_cause[pos] = CAUSE_CALL_DEPTH;
      if (is_match[pos]) line_cause[pos] = CAUSE_MATCH_NESTED;
      if (is_end[pos]) line_cause[pos] = CAUSE_END_IN_MATCH;
      if (is_endloop[pos]) line_cause[pos] = CAUSE_ENDLOOP;
      if (is_return[pos]) line_cause[pos] = CAUSE_RETURN;
      if (is_endmatch[pos]) line_cause[pos] = CAUSE_ENDMATCH;
    end

    // Line after this one, in the same word or at the start of the next
    if (pos == LAST_POS) begin : g_word_end
      assign line_seq[pos] = {word_after, POS_W'(0)};
    end else begin : g_word_inner
      assign line_seq[pos] = {word_addr, POS_W'(pos + 1)};
    end

    // Next address if this line ends the segment. The selects ignore pattern
    // errors, because an erroneous line stops the fetch.
    logic take_arg;
    logic take_loop;
    logic take_return;
    logic take_seq;

    assign take_arg = is_jump[pos] || is_call[pos];
    assign take_loop = is_endloop[pos] && loop_again;
    assign take_return = is_return[pos];
    assign take_seq = !(take_arg || take_loop || take_return);
    assign line_next[pos] = (line_seq[pos] & {LINE_ADDR_W{take_seq}}) |
        (lines[pos].arg[LINE_ADDR_W-1:0] & {LINE_ADDR_W{take_arg}}) |
        (loop_q[0].body & {LINE_ADDR_W{take_loop}}) |
        (call_q[0] & {LINE_ADDR_W{take_return}});
  end

  // ==========================================================================
  // Segment
  // ==========================================================================
  // in_segment marks the lines from the entry position up to the first line
  // that is not NEXT, and segment_end marks that last line.
  logic [LINES_PER_WORD-1:0] in_segment;
  logic [LINES_PER_WORD-1:0] segment_end;
  logic [LINES_PER_WORD-1:0] segment_halt;
  logic [   LINE_ADDR_W-1:0] segment_next;
  logic [   LINE_ADDR_W-1:0] segment_seq;
  logic [         ARG_W-1:0] segment_arg;
  logic                      segment_arg_zero;
  logic [        PUSH_W-1:0] segment_lines;
  logic                      decode;
  logic                      halt;
  logic                      wait_start;

  assign in_segment[0] = pos_q[0];
  for (genvar pos = 1; pos < LINES_PER_WORD; pos++) begin : g_chain
    assign in_segment[pos] = pos_q[pos] || (in_segment[pos-1] && is_next[pos-1]);
  end

  assign segment_end  = in_segment & ~{1'b0, is_next[LAST_POS-1:0]};
  assign segment_halt = segment_end & (line_error | is_end | is_endmatch);

  always_comb begin
    segment_next     = '0;
    segment_seq      = '0;
    segment_arg      = '0;
    segment_arg_zero = 1'b0;
    segment_lines    = '0;
    for (int pos = 0; pos < LINES_PER_WORD; pos++) begin
      segment_next |= line_next[pos] & {LINE_ADDR_W{segment_end[pos]}};
      segment_seq |= line_seq[pos] & {LINE_ADDR_W{segment_end[pos]}};
      segment_arg |= lines[pos].arg & {ARG_W{segment_end[pos]}};
      segment_arg_zero |= arg_zero[pos] && segment_end[pos];
      segment_lines += PUSH_W'(in_segment[pos]);
    end
  end

  // The word is taken only with four free places in the queue, otherwise it
  // is read again from the held address.
  assign decode     = rd_valid_q && lq_room_q && !stop_take_i && !ctrl_i.flush;
  assign halt       = |segment_halt;
  assign wait_start = decode && |(segment_end & is_endmatch & ~line_error);

  // ==========================================================================
  // Next address
  // ==========================================================================
  logic                   resume;
  logic                   match_again;
  logic [LINE_ADDR_W-1:0] held_next;

  // Match decision, taken while the fetch waits after ENDMATCH
  assign resume      = wait_q && decision_i.valid && !stop_take_i && !ctrl_i.flush;
  assign match_again = !decision_i.pass && !match_q.last;

  // Choices that come from flops alone
  always_comb begin
    if (ctrl_i.start) begin
      held_next = start_addr_i;
    end else if (!ctrl_i.running) begin
      held_next = pm_req_i.line;
    end else if (resume && match_again) begin
      held_next = match_q.body;
    end else begin
      held_next = rd_addr_q;
    end
  end

  assign next_addr = decode ? segment_next : held_next;

  // ==========================================================================
  // Fetch control
  // ==========================================================================
  logic clear;
  logic run_stop;

  assign clear = ctrl_i.start || ctrl_i.flush || stop_take_i;
  assign run_stop = ctrl_i.flush || stop_take_i || !ctrl_i.running;
  assign ram_read = ctrl_i.start ||
      (ctrl_i.running && !ctrl_i.flush && !stop_take_i && (rd_valid_q || resume)) ||
      (pm_state_q == PM_IDLE && pm_req_i.valid && !ctrl_i.running);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_addr_q  <= '0;
      bank_q     <= '0;
      pos_q      <= '0;
      wait_q     <= 1'b0;
    end else begin
      rd_addr_q <= next_addr;
      bank_q    <= PM_BANKS'(1) << next_bank;
      pos_q     <= LINES_PER_WORD'(1) << next_addr[POS_W-1:0];

      if (ctrl_i.start) begin
        rd_valid_q <= 1'b1;
      end else if (run_stop) begin
        rd_valid_q <= 1'b0;
      end else if (decode) begin
        rd_valid_q <= !halt;
      end else if (resume) begin
        rd_valid_q <= 1'b1;
      end

      if (clear || resume) begin
        wait_q <= 1'b0;
      end else if (wait_start) begin
        wait_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Loop, call and match stacks
  // ==========================================================================
  logic  segment_ok_loop;
  logic  segment_ok_endloop;
  logic  segment_ok_call;
  logic  segment_ok_return;
  logic  segment_ok_match;
  logic  loop_push;
  logic  loop_back;
  logic  loop_pop;
  logic  call_push;
  logic  call_pop;
  logic  match_open;
  logic  match_back;
  logic  match_close;
  logic  nest_push;
  logic  nest_pop;
  nest_e nest_kind;

  assign segment_ok_loop    = |(segment_end & is_loop & ~line_error);
  assign segment_ok_endloop = |(segment_end & is_endloop & ~line_error);
  assign segment_ok_call    = |(segment_end & is_call & ~line_error);
  assign segment_ok_return  = |(segment_end & is_return & ~line_error);
  assign segment_ok_match   = |(segment_end & is_match & ~line_error);

  assign loop_push          = decode && segment_ok_loop;
  assign loop_back          = decode && segment_ok_endloop && loop_again;
  assign loop_pop           = decode && segment_ok_endloop && !loop_again;
  assign call_push          = decode && segment_ok_call;
  assign call_pop           = decode && segment_ok_return;
  assign match_open         = decode && segment_ok_match;
  assign match_back         = resume && match_again;
  assign match_close        = resume && !match_again;

  assign nest_push          = loop_push || call_push || match_open;
  assign nest_pop           = loop_pop || call_pop || match_close;

  always_comb begin
    nest_kind = NEST_MATCH;
    if (loop_push) nest_kind = NEST_LOOP;
    if (call_push) nest_kind = NEST_CALL;
  end

  // Valid bits, reset and cleared at START
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_valid_q <= '0;
      call_valid_q <= '0;
      match_open_q <= 1'b0;
      for (int level = 0; level < NEST_DEPTH; level++) begin
        nest_q[level] <= NEST_NONE;
      end
    end else if (ctrl_i.start) begin
      loop_valid_q <= '0;
      call_valid_q <= '0;
      match_open_q <= 1'b0;
      for (int level = 0; level < NEST_DEPTH; level++) begin
        nest_q[level] <= NEST_NONE;
      end
    end else begin
      if (loop_push) begin
        loop_valid_q <= {loop_valid_q[LOOP_DEPTH-2:0], 1'b1};
      end else if (loop_pop) begin
        loop_valid_q <= {1'b0, loop_valid_q[LOOP_DEPTH-1:1]};
      end

      if (call_push) begin
        call_valid_q <= {call_valid_q[CALL_DEPTH-2:0], 1'b1};
      end else if (call_pop) begin
        call_valid_q <= {1'b0, call_valid_q[CALL_DEPTH-1:1]};
      end

      if (match_open) begin
        match_open_q <= 1'b1;
      end else if (match_close) begin
        match_open_q <= 1'b0;
      end

      if (nest_push) begin
        nest_q[0] <= nest_kind;
        for (int level = 1; level < NEST_DEPTH; level++) begin
          nest_q[level] <= nest_q[level-1];
        end
      end else if (nest_pop) begin
        for (int level = 0; level < NEST_DEPTH - 1; level++) begin
          nest_q[level] <= nest_q[level+1];
        end
        nest_q[NEST_DEPTH-1] <= NEST_NONE;
      end
    end
  end

  // Contents, read only under their valid bits
  always_ff @(posedge clk_i) begin
    if (loop_push) begin
      loop_q <= {
        loop_q[LOOP_DEPTH-2:0],
        iter_entry_t'{body: segment_seq, count: segment_arg, last: segment_arg_zero}
      };
    end else if (loop_pop) begin
      loop_q <= {loop_q[0], loop_q[LOOP_DEPTH-1:1]};
    end else if (loop_back) begin
      loop_q[0].count <= loop_q[0].count - ITER_W'(1);
      loop_q[0].last  <= (loop_q[0].count == ITER_W'(1));
    end

    if (call_push) begin
      call_q <= {call_q[CALL_DEPTH-2:0], segment_seq};
    end else if (call_pop) begin
      call_q <= {call_q[0], call_q[CALL_DEPTH-1:1]};
    end

    if (match_open) begin
      match_q <= '{body: segment_seq, count: segment_arg, last: segment_arg_zero};
    end else if (match_back) begin
      match_q.count <= match_q.count - ITER_W'(1);
      match_q.last  <= (match_q.count == ITER_W'(1));
    end
  end

  // ==========================================================================
  // Line queue
  // ==========================================================================
  ps_lq_entry_t [LINES_PER_WORD-1:0]            push_entry;
  logic         [      LQ_DEPTH-1:0]            slot_write;
  logic         [      LQ_DEPTH-1:0][POS_W-1:0] slot_source;
  logic         [        PUSH_W-1:0]            push_count;
  logic                                         pop;
  logic         [    LQ_LEVEL_W-1:0]            level_next;

  for (genvar pos = 0; pos < LINES_PER_WORD; pos++) begin : g_push_entry
    assign push_entry[pos] = '{
            line: lines[pos],
            addr: {word_addr, POS_W'(pos)},
            body: match_open_q,
            match_last: is_endmatch[pos] && !line_error[pos] && match_q.last,
            error: line_error[pos],
            cause: line_error[pos] ? line_cause[pos] : '0
        };
  end

  // Slot s takes the line that is s - lq_wr_q places after the entry
  // position. The selects come from flops, and only the write enables wait
  // for the segment decode.
  for (genvar slot = 0; slot < LQ_DEPTH; slot++) begin : g_slot
    logic [LQ_PTR_W-1:0] offset;
    logic [  LQ_PTR_W:0] source;

    assign offset = LQ_PTR_W'(slot) - lq_wr_q;
    assign source = {1'b0, offset} + (LQ_PTR_W + 1)'(rd_addr_q[POS_W-1:0]);
    assign slot_source[slot] = source[POS_W-1:0];
    assign slot_write[slot]  = decode && (source < (LQ_PTR_W + 1)'(LINES_PER_WORD)) &&
        in_segment[source[POS_W-1:0]];

    always_ff @(posedge clk_i) begin
      if (slot_write[slot]) begin
        lq_q[slot] <= push_entry[slot_source[slot]];
      end
    end
  end

  assign push_count = decode ? segment_lines : '0;
  assign pop        = lq_pop_i && !clear;
  assign level_next = lq_level_q + LQ_LEVEL_W'(push_count) - LQ_LEVEL_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_wr_q    <= '0;
      lq_rd_q    <= '0;
      lq_level_q <= '0;
      lq_room_q  <= 1'b1;
      lq_valid_q <= 1'b0;
    end else if (clear) begin
      lq_wr_q    <= '0;
      lq_rd_q    <= '0;
      lq_level_q <= '0;
      lq_room_q  <= 1'b1;
      lq_valid_q <= 1'b0;
    end else begin
      lq_wr_q    <= lq_wr_q + LQ_PTR_W'(push_count);
      lq_rd_q    <= lq_rd_q + LQ_PTR_W'(pop);
      lq_level_q <= level_next;
      lq_room_q  <= (level_next <= LQ_LEVEL_W'(LQ_ROOM_LEVEL));
      lq_valid_q <= (level_next != '0);
    end
  end

  assign lq_valid_o = lq_valid_q;
  assign lq_entry_o = lq_q[lq_rd_q];

  // ==========================================================================
  // Memory access while idle
  // ==========================================================================
  // A write reads the word, merges the strobed bytes of one half line and
  // writes the word back in the next cycle.
  logic     [HALF_W-1:0] pm_old_half;
  logic     [HALF_W-1:0] pm_new_half;
  ps_line_t              pm_old_line;
  ps_line_t              pm_new_line;
  logic     [ POS_W-1:0] pm_pos;

  assign pm_pos      = pm_req_i.line[POS_W-1:0];
  assign pm_old_line = lines[pm_pos];
  assign pm_old_half = pm_req_i.high ? pm_old_line[LINE_W-1:HALF_W] : pm_old_line[HALF_W-1:0];

  always_comb begin
    for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
      pm_new_half[byte_index*8+:8] = pm_req_i.strb[byte_index] ?
          pm_req_i.wdata[byte_index*8+:8] : pm_old_half[byte_index*8+:8];
    end
    pm_new_line = pm_old_line;
    if (pm_req_i.high) begin
      pm_new_line[LINE_W-1:HALF_W] = pm_new_half;
    end else begin
      pm_new_line[HALF_W-1:0] = pm_new_half;
    end
    ram_wdata         = lines;
    ram_wdata[pm_pos] = pm_new_line;
  end

  assign ram_we = (pm_state_q == PM_MERGE) && pm_req_i.write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pm_state_q <= PM_IDLE;
      pm_rdata_q <= '0;
    end else begin
      unique case (pm_state_q)
        PM_IDLE: begin
          if (pm_req_i.valid && !ctrl_i.running) begin
            pm_state_q <= PM_MERGE;
          end
        end
        PM_MERGE: begin
          pm_state_q <= PM_DONE;
          pm_rdata_q <= pm_old_half;
        end
        default: begin
          pm_state_q <= PM_IDLE;
        end
      endcase
    end
  end

  assign pm_ready_o = (pm_state_q == PM_DONE);
  assign pm_rdata_o = pm_rdata_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [NEST_W-1:0] nest_depth;
  logic [NEST_W-1:0] open_count;

  always_comb begin
    nest_depth = '0;
    for (int level = 0; level < NEST_DEPTH; level++) begin
      nest_depth += NEST_W'(nest_q[level] != NEST_NONE);
    end
    open_count = NEST_W'($countones(loop_valid_q)) + NEST_W'($countones(call_valid_q)) +
        NEST_W'(match_open_q);
  end
`endif

  `TMU_ASSERT(a_lq_level, lq_level_q <= LQ_LEVEL_W'(LQ_DEPTH), clk_i, rst_ni)
  `TMU_ASSERT(a_lq_no_overflow, push_count != '0 |-> lq_level_q <= LQ_LEVEL_W'(LQ_ROOM_LEVEL),
              clk_i, rst_ni)
  `TMU_ASSERT(a_lq_no_pop_empty, lq_pop_i |-> lq_valid_o, clk_i, rst_ni)
  `TMU_ASSERT(a_lq_valid_level, lq_valid_q == (lq_level_q != '0), clk_i, rst_ni)
  `TMU_ASSERT(a_segment_end_one, decode |-> $onehot(segment_end), clk_i, rst_ni)
  `TMU_ASSERT(a_one_stack_op, $onehot0({loop_push, loop_back, loop_pop, call_push, call_pop,
                                        match_open, match_back, match_close}), clk_i, rst_ni)
  `TMU_ASSERT(a_loop_push_room, loop_push |-> !loop_full, clk_i, rst_ni)
  `TMU_ASSERT(a_loop_close_open, loop_back || loop_pop |-> loop_valid_q[0], clk_i, rst_ni)
  `TMU_ASSERT(a_call_push_room, call_push |-> !call_full, clk_i, rst_ni)
  `TMU_ASSERT(a_call_pop_open, call_pop |-> call_valid_q[0], clk_i, rst_ni)
  `TMU_ASSERT(a_match_one, match_open |-> !match_open_q, clk_i, rst_ni)
  `TMU_ASSERT(a_match_close_open, match_back || match_close |-> match_open_q, clk_i, rst_ni)
  `TMU_ASSERT(a_loop_stack_shape, (loop_valid_q & (loop_valid_q + 1'b1)) == '0, clk_i, rst_ni)
  `TMU_ASSERT(a_call_stack_shape, (call_valid_q & (call_valid_q + 1'b1)) == '0, clk_i, rst_ni)
  `TMU_ASSERT(a_nest_depth, nest_depth == open_count, clk_i, rst_ni)
  `TMU_ASSERT(a_decision_in_wait, decision_i.valid |-> wait_q, clk_i, rst_ni)
  `TMU_ASSERT(a_wait_not_reading, wait_q |-> !rd_valid_q, clk_i, rst_ni)
  `TMU_ASSERT(a_idle_quiet, !ctrl_i.running |-> !rd_valid_q && !wait_q, clk_i, rst_ni)
  `TMU_ASSERT(a_pm_idle, pm_req_i.valid |-> !ctrl_i.running, clk_i, rst_ni)
  `TMU_ASSERT(a_pm_held, pm_req_i.valid && !pm_ready_o |=> pm_req_i.valid && $stable(pm_req_i),
              clk_i, rst_ni)

  // Every operation as the last line of a segment, at every word position
  for (genvar pos = 0; pos < LINES_PER_WORD; pos++) begin : g_cover
    logic ends_here;

    assign ends_here = decode && segment_end[pos] && !line_error[pos];

    `TMU_COVER(c_loop, ends_here && is_loop[pos], clk_i, rst_ni)
    `TMU_COVER(c_endloop_back, ends_here && is_endloop[pos] && loop_again, clk_i, rst_ni)
    `TMU_COVER(c_endloop_exit, ends_here && is_endloop[pos] && !loop_again, clk_i, rst_ni)
    `TMU_COVER(c_jump, ends_here && is_jump[pos], clk_i, rst_ni)
    `TMU_COVER(c_call, ends_here && is_call[pos], clk_i, rst_ni)
    `TMU_COVER(c_return, ends_here && is_return[pos], clk_i, rst_ni)
    `TMU_COVER(c_match, ends_here && is_match[pos], clk_i, rst_ni)
    `TMU_COVER(c_endmatch, ends_here && is_endmatch[pos], clk_i, rst_ni)
    `TMU_COVER(c_end, ends_here && is_end[pos], clk_i, rst_ni)
    `TMU_COVER(c_error, decode && segment_end[pos] && line_error[pos], clk_i, rst_ni)
    `TMU_COVER(c_entry, decode && pos_q[pos], clk_i, rst_ni)
    `TMU_COVER(c_transfer_in, decode && pos_q[pos] && !is_next[pos] && segment_end[pos], clk_i,
               rst_ni)
  end

  `TMU_COVER(c_word_end, decode && segment_end[LAST_POS] && is_next[LAST_POS], clk_i, rst_ni)
  `TMU_COVER(c_hold, rd_valid_q && !lq_room_q, clk_i, rst_ni)
  `TMU_COVER(c_queue_full, lq_level_q == LQ_LEVEL_W'(LQ_DEPTH), clk_i, rst_ni)
  `TMU_COVER(c_match_pass, resume && decision_i.pass, clk_i, rst_ni)
  `TMU_COVER(c_match_again, match_back, clk_i, rst_ni)
  `TMU_COVER(c_match_timeout, resume && !decision_i.pass && match_q.last, clk_i, rst_ni)
  `TMU_COVER(c_stop_in_wait, wait_q && stop_take_i, clk_i, rst_ni)
  `TMU_COVER(c_stop_in_hold, rd_valid_q && !lq_room_q && stop_take_i, clk_i, rst_ni)
  `TMU_COVER(c_pm_write, ram_we, clk_i, rst_ni)
  `TMU_COVER(c_loop_full, loop_full && inner_loop, clk_i, rst_ni)
  `TMU_COVER(c_call_full, call_full && inner_call, clk_i, rst_ni)

endmodule
