// ============================================================================
// tb_mul.sv : self-checking testbench of the pipelined multiplier
// ============================================================================

`timescale 1ns / 1ps

module tb_mul;

  // ==========================================================================
  // Configurations under test
  // ==========================================================================
  localparam int unsigned SEED = 1;
  localparam int unsigned VECTORS = 4000;
  localparam int unsigned TAG_W = 16;

  typedef logic signed [127:0] wide_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Femtosecond conversion shape and the statistics square shape
  logic             fs_valid_in;
  logic [     41:0] fs_a;
  logic [     31:0] fs_b;
  logic [TAG_W-1:0] fs_tag_in;
  logic             fs_valid_out;
  logic [     73:0] fs_p;
  logic [TAG_W-1:0] fs_tag_out;

  logic             sq_valid_in;
  logic [     48:0] sq_a;
  logic [TAG_W-1:0] sq_tag_in;
  logic             sq_valid_out;
  logic [     97:0] sq_p;
  logic [TAG_W-1:0] sq_tag_out;

  tmu_mul #(
      .A_W       (42),
      .B_W       (32),
      .A_SIGNED  (1'b1),
      .B_SIGNED  (1'b0),
      .ADD_STAGES(2),
      .SIDE_W    (TAG_W)
  ) u_fs (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(fs_valid_in),
      .a_i    (fs_a),
      .b_i    (fs_b),
      .side_i (fs_tag_in),
      .valid_o(fs_valid_out),
      .p_o    (fs_p),
      .side_o (fs_tag_out)
  );

  tmu_mul #(
      .A_W       (49),
      .B_W       (49),
      .A_SIGNED  (1'b1),
      .B_SIGNED  (1'b1),
      .ADD_STAGES(3),
      .SIDE_W    (TAG_W)
  ) u_square (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(sq_valid_in),
      .a_i    (sq_a),
      .b_i    (sq_a),
      .side_i (sq_tag_in),
      .valid_o(sq_valid_out),
      .p_o    (sq_p),
      .side_o (sq_tag_out)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  logic [73:0] fs_expected[VECTORS];
  logic [97:0] sq_expected[VECTORS];
  int          fs_checked;
  int          sq_checked;
  int          errors;

  function automatic logic [63:0] corner_or_random(input int unsigned width, input int index);
    logic [63:0] value;
    value = {$urandom, $urandom};
    case (index % 8)
      0: value = '0;
      1: value = '1;
      2: value = 64'(1) << (width - 1);
      3: value = (64'(1) << (width - 1)) - 1;
      4: value = 64'd1;
      default: begin
      end
    endcase
    return value;
  endfunction

  always @(posedge clk) begin
    if (fs_valid_out) begin
      if (fs_p !== fs_expected[fs_tag_out]) begin
        errors++;
        if (errors < 10) begin
          $display("FAIL 42x32 vector %0d: got %h expected %h", fs_tag_out, fs_p,
                   fs_expected[fs_tag_out]);
        end
      end
      if (fs_tag_out != TAG_W'(fs_checked)) begin
        errors++;
        $display("FAIL 42x32 order: got vector %0d expected %0d", fs_tag_out, fs_checked);
      end
      fs_checked++;
    end
    if (sq_valid_out) begin
      if (sq_p !== sq_expected[sq_tag_out]) begin
        errors++;
        if (errors < 10) begin
          $display("FAIL 49x49 vector %0d: got %h expected %h", sq_tag_out, sq_p,
                   sq_expected[sq_tag_out]);
        end
      end
      sq_checked++;
    end
  end

  initial begin
    wide_t a_wide;
    wide_t b_wide;
    wide_t product;
    logic [63:0] raw;

    process::self().srandom(SEED);
    errors      = 0;
    fs_checked  = 0;
    sq_checked  = 0;
    rst_n       = 1'b0;
    fs_valid_in = 1'b0;
    sq_valid_in = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int i = 0; i < VECTORS; i++) begin
      @(posedge clk);
      raw            = corner_or_random(42, i);
      a_wide         = wide_t'($signed(raw[41:0]));
      raw            = corner_or_random(32, i / 8);
      b_wide         = wide_t'({1'b0, raw[31:0]});
      product        = a_wide * b_wide;
      fs_expected[i] = product[73:0];
      fs_a        <= a_wide[41:0];
      fs_b        <= b_wide[31:0];
      fs_tag_in   <= TAG_W'(i);
      fs_valid_in <= 1'b1;

      raw            = corner_or_random(49, i);
      a_wide         = wide_t'($signed(raw[48:0]));
      product        = a_wide * a_wide;
      sq_expected[i] = product[97:0];
      sq_a        <= a_wide[48:0];
      sq_tag_in   <= TAG_W'(i);
      sq_valid_in <= ($urandom_range(3) != 0);
    end
    @(posedge clk);
    fs_valid_in <= 1'b0;
    sq_valid_in <= 1'b0;
    repeat (20) @(posedge clk);

    if (fs_checked != VECTORS) begin
      errors++;
      $display("FAIL 42x32: %0d of %0d products seen", fs_checked, VECTORS);
    end
    if (errors != 0) begin
      $display("FAIL tb_mul: %0d errors", errors);
      $fatal(1, "tb_mul failed");
    end
    $display("PASS tb_mul: %0d signed x unsigned 42x32 and %0d signed 49x49 squares", fs_checked,
             sq_checked);
    $finish;
  end

endmodule
