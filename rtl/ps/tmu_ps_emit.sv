// ============================================================================
// tmu_ps_emit.sv : repeats, pads and the vector output register
// ============================================================================

`include "tmu_assert.svh"

module tmu_ps_emit
  import tmu_ps_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Run control
  input ps_ctrl_t             ctrl_i,
  input logic     [SET_W-1:0] pad_set_i,

  // Line queue
  input  logic         lq_valid_i,
  input  ps_lq_entry_t lq_entry_i,
  output logic         lq_pop_o,

  // Stop, registered pulse from the tracker
  input logic stop_take_i,

  // Vector stream, from the output register
  output logic       vec_valid_o,
  input  logic       vec_ready_i,
  output ps_vector_t vec_data_o,

  // Tracker entry, valid in the cycle its vector is taken. No vector is
  // loaded while track_full_i is high.
  output ps_track_entry_t track_push_o,
  input  logic            track_full_i,

  // Status
  output logic      [VNUM_W-1:0] vector_count_o,
  output logic                   wrap_o,
  output logic                   end_sent_o,
  output logic                   stopped_o,
  output logic                   stopped_set_o,
  output ps_error_t              pattern_err_o
);

  // ==========================================================================
  // Output register state
  // ==========================================================================
  logic            out_valid_q;
  ps_vector_t      out_vector_q;
  ps_track_entry_t out_entry_q;

  logic            taken;
  logic            reg_free;
  logic            can_load;

  assign taken    = out_valid_q && vec_ready_i;
  assign reg_free = !out_valid_q || vec_ready_i;

  // ==========================================================================
  // Load choice
  // ==========================================================================
  logic                   done_q;  // END vector or END pad loaded
  logic                   wait_q;  // match wait, pads until the next line
  logic                   stop_pending_q;
  logic [   REPEAT_W-1:0] repeat_q;
  logic [LINE_ADDR_W-1:0] last_addr_q;

  logic                   stop_now;
  logic                   load_stop;
  logic                   load_error;
  logic                   load_line;
  logic                   load_pad;
  logic                   load;
  logic                   last_repeat;
  logic                   line_is_end;
  logic                   line_is_endmatch;

  assign stop_now         = (stop_take_i || stop_pending_q) && !done_q;
  assign can_load         = ctrl_i.running && !ctrl_i.flush && reg_free && !track_full_i && !done_q;

  assign last_repeat      = (repeat_q == lq_entry_i.line.repeats);
  assign line_is_end      = (lq_entry_i.line.op == OP_END);
  assign line_is_endmatch = (lq_entry_i.line.op == OP_ENDMATCH);

  // A stop replaces whatever the queue holds, an error line included
  assign load_stop        = can_load && stop_now;
  assign load_error       = can_load && !stop_now && lq_valid_i && lq_entry_i.error;
  assign load_line        = can_load && !stop_now && lq_valid_i && !lq_entry_i.error;
  assign load_pad         = can_load && !stop_now && !lq_valid_i && wait_q;
  assign load             = load_stop || load_error || load_line || load_pad;

  assign lq_pop_o         = load_error || (load_line && last_repeat);

  // ==========================================================================
  // Next vector and its tracker marks
  // ==========================================================================
  ps_vector_t      next_vector;
  ps_track_entry_t next_entry;

  always_comb begin
    if (load_line) begin
      next_vector.codes = lq_entry_i.line.codes;
      next_vector.set   = lq_entry_i.line.set;
      next_vector.trig  = lq_entry_i.line.trig && (repeat_q == '0);
      next_vector.last  = line_is_end && last_repeat;
    end else begin
      next_vector = pad_vector(pad_set_i, load_stop || load_error);
    end

    next_entry.valid      = 1'b1;
    next_entry.addr       = load_line || load_error ? lq_entry_i.addr : last_addr_q;
    next_entry.pad        = !load_line;
    next_entry.body       = load_line && lq_entry_i.body;
    next_entry.iter_end   = load_line && line_is_endmatch && last_repeat;
    next_entry.match_last = load_line && line_is_endmatch && last_repeat && lq_entry_i.match_last;
    next_entry.last       = next_vector.last;
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_vector_q <= '0;
      out_entry_q  <= '0;
    end else if (ctrl_i.start || ctrl_i.flush) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q  <= 1'b1;
      out_vector_q <= next_vector;
      out_entry_q  <= next_entry;
    end else if (taken) begin
      out_valid_q <= 1'b0;
    end
  end

  assign vec_valid_o = out_valid_q;
  assign vec_data_o  = out_vector_q;

  always_comb begin
    track_push_o       = out_entry_q;
    track_push_o.valid = taken;
  end

  // ==========================================================================
  // Repeats, match wait and run end
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q         <= 1'b0;
      wait_q         <= 1'b0;
      stop_pending_q <= 1'b0;
      repeat_q       <= '0;
      last_addr_q    <= '0;
    end else if (ctrl_i.start || ctrl_i.flush) begin
      done_q         <= 1'b0;
      wait_q         <= 1'b0;
      stop_pending_q <= 1'b0;
      repeat_q       <= '0;
      last_addr_q    <= '0;
    end else begin
      if (load_stop || load_error || (load_line && line_is_end && last_repeat)) begin
        done_q <= 1'b1;
      end

      // A stop that finds the register busy waits for it
      if (load_stop || done_q) begin
        stop_pending_q <= 1'b0;
      end else if (stop_take_i && ctrl_i.running) begin
        stop_pending_q <= 1'b1;
      end

      if (load_line) begin
        repeat_q    <= last_repeat ? '0 : repeat_q + 1'b1;
        wait_q      <= line_is_endmatch && last_repeat;
        last_addr_q <= lq_entry_i.addr;
      end else if (load_stop) begin
        wait_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Counts and status
  // ==========================================================================
  logic      [VNUM_W-1:0] count_q;
  logic                   count_carry_q;
  logic                   wrap_q;
  logic                   end_sent_q;
  logic                   stopped_q;
  ps_error_t              pattern_err_q;
  logic      [VNUM_W-1:0] next_number;

  // Number the vector loaded now will carry when it is taken
  assign next_number = count_q + VNUM_W'(taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      count_carry_q <= 1'b0;
      wrap_q        <= 1'b0;
      end_sent_q    <= 1'b0;
      stopped_q     <= 1'b0;
      pattern_err_q <= '0;
    end else if (ctrl_i.start) begin
      count_q       <= '0;
      count_carry_q <= 1'b0;
      wrap_q        <= 1'b0;
      end_sent_q    <= 1'b0;
      stopped_q     <= 1'b0;
      pattern_err_q <= '0;
    end else begin
      if (taken) begin
        count_q <= count_q + 1'b1;
        if (count_q == '1) begin
          count_carry_q <= 1'b1;
        end
        if (count_carry_q) begin
          wrap_q <= 1'b1;
        end
        if (out_entry_q.last) begin
          end_sent_q <= 1'b1;
        end
      end

      if (load_stop) begin
        stopped_q <= 1'b1;
      end

      pattern_err_q.valid <= load_error;
      if (load_error) begin
        pattern_err_q.code  <= ERR_PATTERN;
        pattern_err_q.cause <= lq_entry_i.cause;
        pattern_err_q.addr  <= lq_entry_i.addr;
        pattern_err_q.vnum  <= next_number;
      end
    end
  end

  assign vector_count_o = count_q;
  assign wrap_o         = wrap_q;
  assign end_sent_o     = end_sent_q;
  assign stopped_o      = stopped_q;
  assign stopped_set_o  = load_stop;
  assign pattern_err_o  = pattern_err_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic run_end_loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_end_loaded_q <= 1'b0;
    end else if (ctrl_i.start) begin
      run_end_loaded_q <= 1'b0;
    end else if (load && next_vector.last) begin
      run_end_loaded_q <= 1'b1;
    end
  end

  `TMU_ASSERT(
      a_hold_until_taken,
      out_valid_q && !vec_ready_i && !ctrl_i.flush && !ctrl_i.start |=> out_valid_q && $stable
      (out_vector_q), clk_i, rst_ni)
  `TMU_ASSERT(a_no_load_when_full, track_full_i |-> !load, clk_i, rst_ni)
  `TMU_ASSERT(a_pop_needs_head, lq_pop_o |-> lq_valid_i, clk_i, rst_ni)
  `TMU_ASSERT(a_one_end_per_run, load && next_vector.last |-> !run_end_loaded_q, clk_i, rst_ni)
  `TMU_ASSERT(a_idle_quiet, !ctrl_i.running && !ctrl_i.flush |-> !load, clk_i, rst_ni)
  `TMU_ASSERT(a_push_marks, track_push_o.valid |-> track_push_o.last == vec_data_o.last, clk_i,
              rst_ni)

  // Corner cases
  `TMU_COVER(c_pad_in_wait, load_pad, clk_i, rst_ni)
  `TMU_COVER(c_stop_pad, load_stop, clk_i, rst_ni)
  `TMU_COVER(c_stop_waits_for_register, stop_take_i && !reg_free, clk_i, rst_ni)
  `TMU_COVER(c_error_pad, load_error, clk_i, rst_ni)
  `TMU_COVER(c_error_after_repeats, load_error && (repeat_q == '0) && out_valid_q, clk_i, rst_ni)
  `TMU_COVER(c_trig_repeat, load_line && next_vector.trig && (lq_entry_i.line.repeats != '0),
             clk_i, rst_ni)
  `TMU_COVER(c_full_hold, track_full_i && reg_free && lq_valid_i, clk_i, rst_ni)
`endif

endmodule
