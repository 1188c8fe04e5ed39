// ============================================================================
// tb_decoder.sv : thermometer decoder against reference vectors
// ============================================================================

`timescale 1ps / 1ps

module tb_decoder;
  import tmu_pkg::*;

  localparam int unsigned PERIOD = 2778;
  localparam int unsigned MAX_WORDS = 8192;
  localparam int unsigned RESET_AT = 1500;
  localparam int unsigned RESET_CYCLES = 3;

  // ==========================================================================
  // Device
  // ==========================================================================
  logic                clk;
  logic                rst_n;
  logic [NUM_TAPS-1:0] word;
  logic                anyset;
  logic [ COUNT_W-1:0] count;
  logic                nonmono;
  logic                overrun;

  tmu_therm_decoder u_dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .word_i   (word),
    .anyset_o (anyset),
    .count_o  (count),
    .nonmono_o(nonmono),
    .overrun_o(overrun)
  );

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  // ==========================================================================
  // Vectors
  // ==========================================================================
  logic        [NUM_TAPS-1:0] words         [MAX_WORDS];
  logic        [ COUNT_W-1:0] expect_count  [MAX_WORDS];
  logic                       expect_nonmono[MAX_WORDS];
  logic                       expect_overrun[MAX_WORDS];
  logic                       expect_anyset [MAX_WORDS];
  int unsigned                word_total;

  task automatic load_vectors();
    string                path;
    int                   file;
    int                   fields;
    logic  [NUM_TAPS-1:0] value;
    logic [31:0] c, m, o, a;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "FAIL decoder: no +vectors=<file>");
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "FAIL decoder: cannot open %s", path);
    end
    word_total = 0;
    while (!$feof(
      file
    ) && word_total < MAX_WORDS - 8) begin
      fields = $fscanf(file, "%h %h %h %h %h\n", value, c, m, o, a);
      if (fields == 5) begin
        words[word_total]          = value;
        expect_count[word_total]   = COUNT_W'(c);
        expect_nonmono[word_total] = m[0];
        expect_overrun[word_total] = o[0];
        expect_anyset[word_total]  = a[0];
        word_total++;
      end else if (fields > 0) begin
        $fatal(1, "FAIL decoder: bad vector line %0d", word_total);
      end
    end
    $fclose(file);
    for (int i = 0; i < 8; i++) begin
      words[word_total+i]          = '0;
      expect_count[word_total+i]   = '0;
      expect_nonmono[word_total+i] = 1'b0;
      expect_overrun[word_total+i] = 1'b0;
      expect_anyset[word_total+i]  = 1'b0;
    end
    if (word_total < 100) begin
      $fatal(1, "FAIL decoder: only %0d vectors", word_total);
    end
  endtask

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================
  // The reset is asserted a quarter period after an edge and released just
  // after an edge, so a cycle either holds it at its middle or does not.
  logic        reset_at_middle[MAX_WORDS + 8];
  int unsigned errors;
  int unsigned checks;
  int unsigned nonmono_seen;
  int unsigned overrun_seen;

  function automatic bit word_survives(int cycle, int latency);
    for (int c = cycle; c <= cycle + latency; c++) begin
      if (c < 0 || reset_at_middle[c]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic check_cycle(int cycle);
    logic [COUNT_W-1:0] want_count;
    logic               want_nonmono;
    logic               want_overrun;
    logic               want_anyset;
    int                 source;

    source      = cycle - 1;
    want_anyset = (source >= 0 && word_survives(source, 1)) ? expect_anyset[source] : 1'b0;

    source      = cycle - int'(DEC_LAT);
    if (source >= 0 && word_survives(source, DEC_LAT)) begin
      want_count   = expect_count[source];
      want_nonmono = expect_nonmono[source];
      want_overrun = expect_overrun[source];
    end else begin
      want_count   = '0;
      want_nonmono = 1'b0;
      want_overrun = 1'b0;
    end

    checks++;
    if (anyset !== want_anyset || count !== want_count || nonmono !== want_nonmono
        || overrun !== want_overrun) begin
      errors++;
      if (errors <= 10) begin
        $display(
          "FAIL decoder cycle %0d: got any=%b count=%0d nonmono=%b overrun=%b, want %b %0d %b %b",
          cycle, anyset, count, nonmono, overrun, want_anyset, want_count, want_nonmono,
          want_overrun);
      end
    end
    nonmono_seen += int'(nonmono === 1'b1);
    overrun_seen += int'(overrun === 1'b1);
  endtask

  initial begin
    errors       = 0;
    checks       = 0;
    nonmono_seen = 0;
    overrun_seen = 0;
    load_vectors();

    rst_n = 1'b0;
    word  = '1;
    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < int'(word_total) + 4; cycle++) begin
      @(posedge clk);
      #(PERIOD / 8);
      word = words[cycle];
      if (cycle == 0 || cycle == RESET_AT + RESET_CYCLES) begin
        rst_n = 1'b1;
      end
      #(PERIOD / 8);
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
      end
      #(PERIOD / 4);
      reset_at_middle[cycle] = !rst_n;
      check_cycle(cycle);
    end

    if (nonmono_seen == 0 || overrun_seen == 0) begin
      errors++;
      $display("FAIL decoder: flags never raised (nonmono %0d, overrun %0d)", nonmono_seen,
               overrun_seen);
    end
    if (errors != 0) begin
      $fatal(1, "FAIL decoder: %0d of %0d cycle checks failed", errors, checks);
    end
    $display("PASS decoder: %0d words, %0d cycle checks, %0d non-monotone, %0d overrun",
             word_total, checks, nonmono_seen, overrun_seen);
    $finish;
  end

endmodule
