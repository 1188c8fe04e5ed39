// ============================================================================
// tmu_cal_line.sv : histogram, cumulative pass and center tables of one line
// ============================================================================

`include "tmu_assert.svh"

module tmu_cal_line
  import tmu_pkg::*;
#(
  parameter  int unsigned HITS_LOG2   = 23,
  localparam int unsigned HIST_ADDR_W = BIN_W - 1
) (
  input logic clk_i,
  input logic rst_ni,

  // Hits
  input  logic               hit_valid_i,
  input  logic [COUNT_W-1:0] hit_count_i,
  input  logic               flush_i,
  output logic               hit_busy_o,

  // Histogram clear
  input logic                   clear_valid_i,
  input logic [HIST_ADDR_W-1:0] clear_word_i,

  // Cumulative pass
  input  logic              pass_start_i,
  output logic              pass_busy_o,
  output logic              pass_valid_o,
  input  logic              pass_ready_i,
  output logic [ BIN_W-1:0] pass_bin_o,
  output logic [HITS_W-1:0] pass_hits_o,
  output logic [FINE_W-1:0] pass_center_o,
  output logic              pass_done_o,

  // Center tables and lookup
  input  logic                 active_i,
  input  logic                 table_valid_i,
  input  logic [TAP_NOM_W-1:0] tap_nominal_i,
  input  logic                 lookup_valid_i,
  input  logic [  COUNT_W-1:0] lookup_count_i,
  output logic [   FINE_W-1:0] lookup_fine_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned HIST_WORDS  = NUM_TAPS / 2;
  localparam int unsigned HIST_WORD_W = 2 * HITS_W;
  localparam int unsigned RAW_W       = HITS_W + 2;
  localparam int unsigned SHIFT       = HITS_LOG2 - 15;
  localparam int unsigned LIN_W       = COUNT_W + TAP_NOM_W;
  localparam int unsigned LIN_SHIFT   = 9;
  localparam int unsigned NUM_BANKS   = 2;
  localparam int unsigned FIFO_DEPTH  = 2;
  localparam int unsigned FIFO_LVL_W  = $clog2(FIFO_DEPTH + 1);

  localparam logic [HITS_W-1:0]    HITS_FULL   = HITS_W'(1) << HITS_LOG2;
  localparam logic [RAW_W-1:0]     ROUND       = RAW_W'(1) << (HITS_LOG2 - 16);
  localparam logic [FINE_W-1:0]    LATE_OFFSET = FINE_W'(1) << FRAC_W;
  localparam logic [LIN_W-1:0]     LIN_ROUND   = LIN_W'(1) << (LIN_SHIFT - 1);
  localparam logic [BIN_W-1:0]     LAST_BIN    = '1;
  localparam logic [HIST_ADDR_W:0] WORDS_END   = (HIST_ADDR_W + 1)'(HIST_WORDS);
  // verilog_format: on

  function automatic logic [BIN_W-1:0] count_to_bin(input logic [COUNT_W-1:0] count);
    return count[COUNT_W-1] ? LAST_BIN : count[BIN_W-1:0];
  endfunction

  // ==========================================================================
  // Histogram RAM
  // ==========================================================================
  logic                   hist_we;
  logic [HIST_ADDR_W-1:0] hist_waddr;
  logic [HIST_WORD_W-1:0] hist_wdata;
  logic                   hist_re;
  logic [HIST_ADDR_W-1:0] hist_raddr;
  logic [HIST_WORD_W-1:0] hist_rdata;

  tmu_ram_1r1w #(
    .DEPTH(HIST_WORDS),
    .WIDTH(HIST_WORD_W)
  ) u_hist_ram (
    .clk_i  (clk_i),
    .we_i   (hist_we),
    .waddr_i(hist_waddr),
    .wdata_i(hist_wdata),
    .re_i   (hist_re),
    .raddr_i(hist_raddr),
    .rdata_o(hist_rdata)
  );

  // ==========================================================================
  // Hit read-modify-write
  // ==========================================================================
  logic                   s1_valid_q;
  logic [      BIN_W-1:0] s1_bin_q;
  logic                   s2_valid_q;
  logic [      BIN_W-1:0] s2_bin_q;
  logic                   last_we_q;
  logic [HIST_ADDR_W-1:0] last_waddr_q;
  logic [HIST_WORD_W-1:0] last_wdata_q;
  logic                   forward;
  logic [HIST_WORD_W-1:0] base_word;
  logic [     HITS_W-1:0] base_low;
  logic [     HITS_W-1:0] base_high;
  logic [HIST_WORD_W-1:0] hit_word;

  // Stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= hit_valid_i;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_bin_q <= count_to_bin(hit_count_i);
    s2_bin_q <= s1_bin_q;
  end

  // The RAM returns the old word when the word read is written in the same
  // cycle, so the previous write is kept and forwarded on an address match.
  assign forward   = last_we_q && (last_waddr_q == s2_bin_q[BIN_W-1:1]);
  assign base_word = forward ? last_wdata_q : hist_rdata;
  assign base_low  = base_word[HITS_W-1:0];
  assign base_high = base_word[HIST_WORD_W-1:HITS_W];

  always_comb begin
    if (s2_bin_q[0]) begin
      hit_word = {base_high + 1'b1, base_low};
    end else begin
      hit_word = {base_high, base_low + 1'b1};
    end
  end

  assign hit_busy_o = s1_valid_q || s2_valid_q;

  // ==========================================================================
  // Pass read side
  // ==========================================================================
  logic                   pass_run_q;
  logic [  HIST_ADDR_W:0] read_word_q;
  logic                   read_inflight_q;
  logic                   zero_valid_q;
  logic [HIST_ADDR_W-1:0] zero_word_q;
  logic                   pass_read;
  logic                   fifo_in_ready;
  logic                   fifo_out_valid;
  logic [HIST_WORD_W-1:0] fifo_out_data;
  logic                   fifo_pop;
  logic [ FIFO_LVL_W-1:0] fifo_level;

  // Read a word only when the FIFO has room for it and the one in flight.
  assign pass_read = pass_run_q && (read_word_q != WORDS_END)
      && ((fifo_level + FIFO_LVL_W'(read_inflight_q)) < FIFO_LVL_W'(FIFO_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_word_q     <= '0;
      read_inflight_q <= 1'b0;
      zero_valid_q    <= 1'b0;
    end else begin
      read_inflight_q <= pass_read;
      zero_valid_q    <= pass_read;
      if (pass_start_i) begin
        read_word_q <= '0;
      end else if (pass_read) begin
        read_word_q <= read_word_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    zero_word_q <= read_word_q[HIST_ADDR_W-1:0];
  end

  tmu_fifo #(
    .WIDTH(HIST_WORD_W),
    .DEPTH(FIFO_DEPTH)
  ) u_word_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (pass_start_i),
    .in_valid_i (read_inflight_q),
    .in_data_i  (hist_rdata),
    .in_ready_o (fifo_in_ready),
    .out_valid_o(fifo_out_valid),
    .out_data_o (fifo_out_data),
    .out_ready_i(fifo_pop),
    .level_o    (fifo_level)
  );

  // ==========================================================================
  // Histogram port arbitration
  // ==========================================================================

  // Clear, the clear behind the pass and hits never overlap in time
  always_comb begin
    hist_we    = 1'b0;
    hist_waddr = s2_bin_q[BIN_W-1:1];
    hist_wdata = hit_word;
    if (clear_valid_i) begin
      hist_we    = 1'b1;
      hist_waddr = clear_word_i;
      hist_wdata = '0;
    end else if (zero_valid_q) begin
      hist_we    = 1'b1;
      hist_waddr = zero_word_q;
      hist_wdata = '0;
    end else if (s2_valid_q) begin
      hist_we = 1'b1;
    end
  end

  assign hist_re    = s1_valid_q || pass_read;
  assign hist_raddr = pass_read ? read_word_q[HIST_ADDR_W-1:0] : s1_bin_q[BIN_W-1:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_we_q <= 1'b0;
    end else begin
      last_we_q <= hist_we;
    end
  end

  always_ff @(posedge clk_i) begin
    last_waddr_q <= hist_waddr;
    last_wdata_q <= hist_wdata;
  end

  // ==========================================================================
  // Cumulative sum and centers
  // ==========================================================================
  logic [ BIN_W-1:0] bin_q;
  logic [HITS_W-1:0] sum_q;
  logic [HITS_W-1:0] fifo_hits;
  logic              e_valid_q;
  logic [ BIN_W-1:0] e_bin_q;
  logic [HITS_W-1:0] e_hits_q;
  logic [HITS_W-1:0] e_sum_q;
  logic              e_load;
  logic              e_free;
  logic              e_above;
  logic [ RAW_W-1:0] e_raw;
  logic [FINE_W-1:0] e_center;
  logic [FINE_W-1:0] center0_q;
  logic              o_valid_q;
  logic [ BIN_W-1:0] o_bin_q;
  logic [HITS_W-1:0] o_hits_q;
  logic [FINE_W-1:0] o_center_q;
  logic              o_load;
  logic              o_free;
  logic              o_pop;
  logic              write_valid_q;
  logic              pass_empty;
  logic              pass_finish;
  logic              pass_done_q;

  assign fifo_hits = bin_q[0] ? fifo_out_data[HIST_WORD_W-1:HITS_W] : fifo_out_data[HITS_W-1:0];

  assign o_pop = o_valid_q && pass_ready_i;
  assign o_free = !o_valid_q || pass_ready_i;
  assign o_load = e_valid_q && o_free;
  assign e_free = !e_valid_q || o_load;
  assign e_load = fifo_out_valid && e_free;
  assign fifo_pop = e_load && bin_q[0];

  // The pass ends once every word is read and the pipeline has drained
  assign pass_empty = !read_inflight_q && (fifo_level == '0) && !e_valid_q && !o_valid_q
      && !write_valid_q;
  assign pass_finish = pass_run_q && (read_word_q == WORDS_END) && pass_empty;

  // A bin whose lower sum already holds every hit lies above the highest bin
  // with hits, which needs no look-ahead over the histogram.
  assign e_above = (e_sum_q == HITS_FULL);
  assign e_raw = {e_sum_q, 1'b0} + RAW_W'(e_hits_q) + ROUND;
  assign e_center = e_above ? (LATE_OFFSET + center0_q) : FINE_W'(e_raw >> SHIFT);

  // Pass control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_run_q  <= 1'b0;
      pass_done_q <= 1'b0;
      bin_q       <= '0;
      sum_q       <= '0;
      e_valid_q   <= 1'b0;
      o_valid_q   <= 1'b0;
    end else begin
      pass_done_q <= pass_finish;
      if (pass_start_i) begin
        pass_run_q <= 1'b1;
        bin_q      <= '0;
        sum_q      <= '0;
        e_valid_q  <= 1'b0;
        o_valid_q  <= 1'b0;
      end else begin
        if (pass_finish) begin
          pass_run_q <= 1'b0;
        end
        if (e_load) begin
          bin_q <= bin_q + 1'b1;
          sum_q <= sum_q + fifo_hits;
        end
        if (e_load) begin
          e_valid_q <= 1'b1;
        end else if (o_load) begin
          e_valid_q <= 1'b0;
        end
        if (o_load) begin
          o_valid_q <= 1'b1;
        end else if (o_pop) begin
          o_valid_q <= 1'b0;
        end
      end
    end
  end

  // Pass data
  always_ff @(posedge clk_i) begin
    if (e_load) begin
      e_bin_q  <= bin_q;
      e_hits_q <= fifo_hits;
      e_sum_q  <= sum_q;
    end
    if (o_load) begin
      o_bin_q    <= e_bin_q;
      o_hits_q   <= e_hits_q;
      o_center_q <= e_center;
    end
    if (o_load && (e_bin_q == '0)) begin
      center0_q <= e_center;
    end
  end

  assign pass_busy_o   = pass_run_q;
  assign pass_valid_o  = o_valid_q;
  assign pass_bin_o    = o_bin_q;
  assign pass_hits_o   = o_hits_q;
  assign pass_center_o = o_center_q;
  assign pass_done_o   = pass_done_q;

  // ==========================================================================
  // Center tables
  // ==========================================================================
  logic [    BIN_W-1:0]             write_bin_q;
  logic [   FINE_W-1:0]             write_center_q;
  logic                             pass_bank_q;
  logic [    BIN_W-1:0]             lookup_bin;
  logic [NUM_BANKS-1:0]             bank_read;
  logic [NUM_BANKS-1:0]             bank_write;
  logic [NUM_BANKS-1:0][FINE_W-1:0] bank_rdata;

  // Table writes lag the output stage by one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      pass_bank_q   <= 1'b0;
    end else begin
      write_valid_q <= o_load;
      if (pass_start_i) begin
        pass_bank_q <= !active_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    write_bin_q    <= e_bin_q;
    write_center_q <= e_center;
  end

  assign lookup_bin = count_to_bin(lookup_count_i);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign bank_read[bank]  = lookup_valid_i && (active_i == 1'(bank));
    assign bank_write[bank] = write_valid_q && (pass_bank_q == 1'(bank));

    tmu_ram_1p #(
      .DEPTH(NUM_TAPS),
      .WIDTH(FINE_W)
    ) u_table_ram (
      .clk_i  (clk_i),
      .en_i   (bank_read[bank] || bank_write[bank]),
      .we_i   (bank_write[bank]),
      .addr_i (bank_write[bank] ? write_bin_q : lookup_bin),
      .wdata_i(write_center_q),
      .rdata_o(bank_rdata[bank])
    );
  end

  // ==========================================================================
  // Lookup
  // ==========================================================================
  logic              l1_valid_q;
  logic [ BIN_W-1:0] l1_bin_q;
  logic              l1_bank_q;
  logic              l1_table_q;
  logic [ LIN_W-1:0] linear_raw;
  logic [FINE_W-1:0] linear_center;
  logic [FINE_W-1:0] fine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q <= 1'b0;
    end else begin
      l1_valid_q <= lookup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) begin
      l1_bin_q   <= lookup_bin;
      l1_bank_q  <= active_i;
      l1_table_q <= table_valid_i;
    end
  end

  // Linear table
  assign linear_raw    = LIN_W'({l1_bin_q, 1'b1}) * LIN_W'(tap_nominal_i) + LIN_ROUND;
  assign linear_center = FINE_W'(linear_raw >> LIN_SHIFT);

  always_ff @(posedge clk_i) begin
    if (l1_valid_q) begin
      fine_q <= l1_table_q ? bank_rdata[l1_bank_q] : linear_center;
    end
  end

  assign lookup_fine_o = fine_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // Checker state is kept for simulation and for the Yosys proof, which
  // reads the design with SYNTHESIS defined.
`ifndef SYNTHESIS
  `define TMU_CAL_LINE_CHECKER
`endif
`ifdef FORMAL
  `define TMU_CAL_LINE_CHECKER
`endif

`ifdef TMU_CAL_LINE_CHECKER
  logic                 same_word;
  logic                 pass_content;
  logic [NUM_BANKS-1:0] table_partial_q;
  logic [NUM_BANKS-1:0] fill_mask;

  assign same_word = (s1_bin_q[BIN_W-1:1] == s2_bin_q[BIN_W-1:1]);
  assign pass_content = read_inflight_q || (fifo_level != '0) || e_valid_q || o_valid_q
      || write_valid_q;
  assign fill_mask = NUM_BANKS'(1) << pass_bank_q;

  // Banks holding part of a table, from the first write to the end of the pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_partial_q <= '0;
    end else begin
      table_partial_q <= (table_partial_q | bank_write) & ~{NUM_BANKS{pass_finish}};
    end
  end

`ifdef FORMAL
  // Immediate forms for the Yosys proof, the property first, then the
  // invariants that make it inductive
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      f_no_half_written_read : assert (!(lookup_valid_i && table_partial_q[active_i]));
      f_content_in_pass : assert (!pass_content || pass_run_q);
      f_partial_in_pass : assert ((table_partial_q == '0) || pass_run_q);
      f_partial_bank : assert ((table_partial_q & ~fill_mask) == '0);
      f_done_idle : assert (!(pass_done_q && pass_run_q));
      f_fill_standby : assert (!(pass_run_q && (active_i == pass_bank_q)));
    end
  end
`endif
  `undef TMU_CAL_LINE_CHECKER
`endif

  `TMU_ASSERT_INIT(a_hits_log2, HITS_LOG2 >= 16 && HITS_LOG2 < HITS_W)

  // Port use
  `TMU_ASSERT(a_write_port_free, !(s2_valid_q && (clear_valid_i || zero_valid_q)), clk_i, rst_ni)
  `TMU_ASSERT(a_read_port_free, !(s1_valid_q && pass_run_q), clk_i, rst_ni)
  `TMU_ASSERT(a_clear_idle, !(clear_valid_i && pass_run_q), clk_i, rst_ni)
  `TMU_ASSERT(a_pass_no_collide, !(pass_read && hist_we && (hist_waddr == hist_raddr)), clk_i,
              rst_ni)

  // Forwarding
  `TMU_ASSERT(a_forward_on_collide,
              s1_valid_q && !flush_i && hist_we && (hist_waddr == hist_raddr) |=> forward, clk_i,
              rst_ni)
  `TMU_ASSERT(a_forward_only_hits, forward && s2_valid_q |-> !pass_run_q, clk_i, rst_ni)
  `TMU_ASSERT(a_bin_no_wrap,
              s2_valid_q && !clear_valid_i |-> (s2_bin_q[0] ? base_high : base_low) < HITS_FULL,
              clk_i, rst_ni)

  // Pass
  `TMU_ASSERT(a_fifo_room, read_inflight_q |-> fifo_in_ready, clk_i, rst_ni)
  `TMU_ASSERT(a_pass_total, e_load && (bin_q == LAST_BIN) |-> (sum_q + fifo_hits) == HITS_FULL,
              clk_i, rst_ni)
  `TMU_ASSERT(a_above_empty, o_load && e_above |-> e_hits_q == '0, clk_i, rst_ni)
  `TMU_ASSERT(a_start_idle, pass_start_i |-> !pass_run_q && !hit_busy_o, clk_i, rst_ni)
  `TMU_ASSERT(a_pass_hold, pass_valid_o && !pass_ready_i |=> pass_valid_o && $stable(pass_bin_o)
                           && $stable(pass_hits_o) && $stable(pass_center_o), clk_i, rst_ni)

  // Tables
  `TMU_ASSERT(a_no_half_written_read, !(lookup_valid_i && table_partial_q[active_i]), clk_i, rst_ni)
  `TMU_ASSERT(a_fill_standby, !(pass_run_q && (active_i == pass_bank_q)), clk_i, rst_ni)
  `TMU_ASSERT(a_content_in_pass, !pass_content || pass_run_q, clk_i, rst_ni)
  `TMU_ASSERT(a_partial_in_pass, (table_partial_q == '0) || pass_run_q, clk_i, rst_ni)
  `TMU_ASSERT(a_partial_bank, (table_partial_q & ~fill_mask) == '0, clk_i, rst_ni)
  `TMU_ASSERT(a_done_idle, !(pass_done_q && pass_run_q), clk_i, rst_ni)
  `TMU_ASSERT(a_bank_one_user, (bank_read & bank_write) == '0, clk_i, rst_ni)
  `TMU_ASSERT(a_write_in_pass, write_valid_q |-> pass_run_q, clk_i, rst_ni)

  `TMU_COVER(c_forward, s2_valid_q && forward, clk_i, rst_ni)
  `TMU_COVER(c_same_bin, s1_valid_q && s2_valid_q && (s1_bin_q == s2_bin_q), clk_i, rst_ni)
  `TMU_COVER(c_word_pair, s1_valid_q && s2_valid_q && (s1_bin_q != s2_bin_q) && same_word, clk_i,
             rst_ni)
  `TMU_COVER(c_pass_stall, pass_valid_o && !pass_ready_i, clk_i, rst_ni)

endmodule
