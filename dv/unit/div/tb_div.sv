// ============================================================================
// tb_div.sv : self-checking testbench of the radix-4 divider
// ============================================================================

`timescale 1ns / 1ps

module tb_div #(
    parameter int unsigned QUO_W = 48
);

  // ==========================================================================
  // Configuration
  // ==========================================================================
  localparam int unsigned NUM_W = 66;
  localparam int unsigned DEN_W = 48;
  localparam int unsigned SEED = 1;
  localparam int unsigned MAX_CASES = 8192;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic             in_valid;
  logic             in_ready;
  logic [NUM_W-1:0] num;
  logic [DEN_W-1:0] den;
  logic             out_valid;
  logic             out_ready;
  logic [QUO_W-1:0] quot;
  logic             overflow;

  tmu_div #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .QUO_W(QUO_W)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .num_i      (num),
      .den_i      (den),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .quot_o     (quot),
      .overflow_o (overflow)
  );

  // ==========================================================================
  // Vectors
  // ==========================================================================
  logic   [NUM_W-1:0] vec_num       [MAX_CASES];
  logic   [DEN_W-1:0] vec_den       [MAX_CASES];
  logic   [     63:0] vec_quot      [MAX_CASES];
  int                 vec_overflow  [MAX_CASES];
  int                 cases;
  int                 received;
  int                 errors;
  int                 ready_percent;
  longint             busy_cycles;

  task automatic load_vectors();
    string path;
    int    handle;
    int    fields;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "FAIL tb_div: no +vectors= file given");
    end
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $fatal(1, "FAIL tb_div: cannot open %s", path);
    end
    cases = 0;
    while (!$feof(
        handle
    ) && (cases < MAX_CASES)) begin
      fields = $fscanf(
          handle,
          "%h %h %h %d\n",
          vec_num[cases],
          vec_den[cases],
          vec_quot[cases],
          vec_overflow[cases]
      );
      if (fields == 4) begin
        cases++;
      end else if (fields > 0) begin
        $fatal(1, "FAIL tb_div: bad line %0d in %s", cases + 1, path);
      end else begin
        break;
      end
    end
    $fclose(handle);
    if (cases < 100) begin
      $fatal(1, "FAIL tb_div: only %0d vectors in %s", cases, path);
    end
  endtask

  // ==========================================================================
  // Output checker with random backpressure
  // ==========================================================================
  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) < ready_percent);
    if (rst_n && !in_ready) begin
      busy_cycles <= busy_cycles + 1;
    end
    if (rst_n && out_valid && out_ready) begin
      if (received >= cases) begin
        errors++;
        $display("FAIL unexpected quotient");
      end else if ((64'(quot) !== vec_quot[received])
                   || (int'(overflow) != vec_overflow[received])) begin
        errors++;
        if (errors < 20) begin
          $display("FAIL case %0d: %h / %h gave %h overflow %0d, expected %h overflow %0d",
                   received, vec_num[received], vec_den[received], quot, overflow,
                   vec_quot[received], vec_overflow[received]);
        end
      end
      received++;
    end
  end

  // ==========================================================================
  // Operand driver
  // ==========================================================================
  bit driving;
  int issued;
  int gap;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      issued = 0;
      gap    = 0;
    end else begin
      if (in_valid && in_ready) begin
        issued++;
        in_valid <= 1'b0;
        gap = $urandom_range(2);
        if (issued == cases / 2) begin
          ready_percent = 100;
        end
      end
      if (driving && (issued < cases) && (!in_valid || in_ready)) begin
        if (gap == 0) begin
          in_valid <= 1'b1;
          num      <= vec_num[issued];
          den      <= vec_den[issued];
        end else begin
          gap--;
        end
      end
    end
  end

  // ==========================================================================
  // Main sequence
  // ==========================================================================
  initial begin
    process::self().srandom(SEED);
    errors        = 0;
    received      = 0;
    busy_cycles   = 0;
    ready_percent = 60;
    driving       = 1'b0;
    num           = '0;
    den           = '0;
    rst_n         = 1'b0;
    load_vectors();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    driving = 1'b1;
    wait (issued == cases);
    driving = 1'b0;

    fork
      wait (received == cases);
      begin
        repeat (200) @(posedge clk);
      end
    join_any
    disable fork;

    if (received != cases) begin
      errors++;
      $display("FAIL %0d of %0d quotients received", received, cases);
    end
    if (errors != 0) begin
      $display("FAIL tb_div QUO_W=%0d: %0d errors in %0d cases", QUO_W, errors, cases);
      $fatal(1, "tb_div failed");
    end
    $display("PASS tb_div QUO_W=%0d: %0d cases, %0d busy cycles", QUO_W, cases, busy_cycles);
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "FAIL tb_div: watchdog");
  end

endmodule
