`timescale 1ns / 1ps

module tb_fp32;
  import fb_pkg::*;

  import "DPI-C" function int unsigned fp32_model_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned fp32_model_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned fp32_model_minmax(
    input int unsigned a,
    input int unsigned b,
    input int take_max
  );
  import "DPI-C" function int fp32_model_add_class(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int fp32_model_mul_class(
    input int unsigned a,
    input int unsigned b
  );

  localparam int unsigned ADD_LATENCY = 2;
  localparam int unsigned MUL_LATENCY = 3;
  localparam int unsigned RANDOM_VECTORS = 240000;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned MAX_REPORTS = 20;

  localparam int unsigned NUM_CORNERS = 32;
  localparam logic [31:0] CORNERS[NUM_CORNERS] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h7F80_0000,
      32'hFF80_0000,
      32'h7FC0_0000,
      32'hFFC0_0001,
      32'h7F80_0001,
      32'hFFBF_FFFF,
      32'h0000_0001,
      32'h8000_0001,
      32'h007F_FFFF,
      32'h807F_FFFF,
      32'h0080_0000,
      32'h8080_0000,
      32'h0080_0001,
      32'h7F7F_FFFF,
      32'hFF7F_FFFF,
      32'h7F7F_FFFE,
      32'h3F80_0000,
      32'hBF80_0000,
      32'h3F80_0001,
      32'h3FFF_FFFF,
      32'h4000_0000,
      32'h3400_0000,
      32'h3380_0000,
      32'h3F00_0000,
      32'h0040_0000,
      32'h1C80_0000,
      32'h0000_0200,
      32'h3F7F_FFFF,
      32'h4B80_0000,
      32'h3300_0001
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_fp32: watchdog expired at cycle %0d", cycle);
    end
  end

  function automatic void fail(input string what);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("tb_fp32: %s", what);
    end
  endfunction

  // operand draws
  function automatic logic [31:0] pack(input logic sign, input int exp, input logic [22:0] frac);
    return {sign, 8'(exp), frac};
  endfunction

  function automatic logic [22:0] random_frac();
    logic [22:0] frac = 23'($urandom);
    case ($urandom_range(
        5, 0
    ))
      0: frac = frac & ~23'($urandom_range(23, 0) == 23 ? '1 : (1 << $urandom_range(22, 0)) - 1);
      1: frac = frac & (23'h7F_FFFF << $urandom_range(22, 8));
      2: frac = '1;
      3: frac = 23'($urandom_range(3, 0));
      default: ;
    endcase
    return frac;
  endfunction

  function automatic logic [31:0] random_normal();
    return pack(1'($urandom), $urandom_range(254, 1), random_frac());
  endfunction

  function automatic logic [31:0] corner();
    return CORNERS[$urandom_range(NUM_CORNERS-1, 0)];
  endfunction

  function automatic void draw_add(output logic [31:0] a, output logic [31:0] b);
    int exp_a;
    int exp_b;
    logic [22:0] frac;
    case ($urandom_range(
        11, 0
    ))
      0: begin
        a = $urandom;
        b = $urandom;
      end
      1: begin
        a = random_normal();
        b = random_normal();
      end
      2: begin
        // near path, equal exponents
        exp_a = $urandom_range(254, 0);
        a = pack(1'($urandom), exp_a, random_frac());
        b = pack(!a[31], exp_a, random_frac());
      end
      3: begin
        // near path, exponents one apart
        exp_a = $urandom_range(254, 1);
        a = pack(1'($urandom), exp_a, random_frac());
        b = pack(!a[31], exp_a - 1, random_frac());
      end
      4: begin
        // massive cancellation
        exp_a = $urandom_range(254, 0);
        frac = random_frac();
        a = pack(1'($urandom), exp_a, frac);
        b = pack(
            !a[31],
            exp_a,
            frac ^ 23'($urandom_range(
                23, 0
            ) == 0 ? 0 : $urandom & ((1 << $urandom_range(
                23, 1)) - 1))
        );
        if ($urandom_range(1, 0) == 1 && exp_a > 0) begin
          b = pack(!a[31], exp_a - 1, '1 ^ 23'($urandom_range(7, 0)));
          a = pack(a[31], exp_a, 23'($urandom_range(7, 0)));
        end
      end
      5: begin
        // far path, small exponent gaps
        exp_a = $urandom_range(254, 1);
        exp_b = exp_a - $urandom_range(30, 0);
        a = pack(1'($urandom), exp_a, random_frac());
        b = pack(1'($urandom), exp_b < 0 ? 0 : exp_b, random_frac());
      end
      6: begin
        // rounding around half an ulp
        exp_a = $urandom_range(254, 25);
        a = pack(1'($urandom), exp_a, random_frac());
        b = pack(1'($urandom), exp_a - $urandom_range(26, 22), 23'($urandom_range(3, 0)) << 21);
      end
      7: begin
        // subnormal neighbourhood
        a = pack(1'($urandom), $urandom_range(3, 0), random_frac());
        b = pack(1'($urandom), $urandom_range(3, 0), random_frac());
      end
      8: begin
        // overflow neighbourhood
        a = pack(1'($urandom), $urandom_range(254, 252), random_frac());
        b = pack(a[31], $urandom_range(254, 228), random_frac());
      end
      9: begin
        a = corner();
        b = corner();
      end
      10: begin
        a = corner();
        b = $urandom_range(1, 0) ? random_normal() : 32'($urandom);
      end
      default: begin
        a = $urandom;
        b = {!a[31], a[30:0]};
        if ($urandom_range(1, 0) == 1) begin
          b[22:0] = b[22:0] ^ 23'($urandom_range(15, 1));
        end
      end
    endcase
    if ($urandom_range(1, 0) == 1) begin
      {a, b} = {b, a};
    end
  endfunction

  function automatic void draw_mul(output logic [31:0] a, output logic [31:0] b);
    int exp_a;
    int exp_sum;
    case ($urandom_range(
        9, 0
    ))
      0: begin
        a = $urandom;
        b = $urandom;
      end
      1: begin
        a = random_normal();
        b = random_normal();
      end
      2: begin
        // bf16 by bf16, normals and subnormals
        a = {16'($urandom), 16'h0000};
        b = {16'($urandom), 16'h0000};
      end
      3: begin
        // bf16 products that stay normal, so exact
        exp_a = $urandom_range(190, 64);
        a = {pack(1'($urandom), exp_a, 23'($urandom) & 23'h7F_0000)};
        b = {
          pack(1'($urandom), 254 - exp_a + $urandom_range(60, 0) - 30, 23'($urandom) & 23'h7F_0000)
        };
      end
      4: begin
        // underflow to subnormal and to zero
        exp_sum = $urandom_range(130, 95);
        exp_a = $urandom_range(exp_sum - 1 > 254 ? 254 : exp_sum - 1, 1);
        a = pack(1'($urandom), exp_a, random_frac());
        b = pack(1'($urandom), exp_sum - exp_a, random_frac());
      end
      5: begin
        // overflow
        exp_sum = $urandom_range(390, 375);
        exp_a = $urandom_range(254, exp_sum - 254);
        a = pack(1'($urandom), exp_a, random_frac());
        b = pack(1'($urandom), exp_sum - exp_a, random_frac());
      end
      6: begin
        // subnormal times a large number
        a = pack(1'($urandom), 0, random_frac());
        b = pack(1'($urandom), $urandom_range(254, 100), random_frac());
      end
      7: begin
        a = corner();
        b = corner();
      end
      8: begin
        a = corner();
        b = $urandom_range(1, 0) ? random_normal() : 32'($urandom);
      end
      default: begin
        // short mantissas give exact products and ties
        a = pack(1'($urandom), $urandom_range(200, 60), 23'($urandom) & (23'h7F_FFFF << 11));
        b = pack(1'($urandom), $urandom_range(200, 60), 23'($urandom) & (23'h7F_FFFF << 11));
      end
    endcase
    if ($urandom_range(1, 0) == 1) begin
      {a, b} = {b, a};
    end
  endfunction

  // devices
  logic in_valid;
  logic [31:0] add_a;
  logic [31:0] add_b;
  logic [31:0] mul_a;
  logic [31:0] mul_b;
  logic take_max;
  logic add_valid;
  logic [31:0] sum;
  logic mul_valid;
  logic [31:0] prod;
  logic [31:0] minmax;

  fb_fp32_add u_add (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(in_valid),
      .a_i    (add_a),
      .b_i    (add_b),
      .valid_o(add_valid),
      .sum_o  (sum)
  );

  fb_fp32_mul u_mul (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(in_valid),
      .a_i    (mul_a),
      .b_i    (mul_b),
      .valid_o(mul_valid),
      .prod_o (prod)
  );

  fb_fp32_minmax u_minmax (
      .a_i     (add_a),
      .b_i     (add_b),
      .max_i   (take_max),
      .result_o(minmax)
  );

  // scoreboards
  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] expected;
  } vector_t;

  vector_t add_queue[$];
  vector_t mul_queue[$];
  logic [MUL_LATENCY:1] valid_history = '0;
  int unsigned add_checked = 0;
  int unsigned mul_checked = 0;
  int unsigned add_ties = 0;
  int unsigned add_inexact = 0;
  int unsigned mul_ties = 0;
  int unsigned mul_inexact = 0;
  int unsigned add_subnormal = 0;
  int unsigned add_zero = 0;
  int unsigned add_near = 0;
  int unsigned add_overflow = 0;
  int unsigned mul_subnormal = 0;
  int unsigned mul_underflow_zero = 0;
  int unsigned mul_overflow = 0;
  int unsigned mul_bf16_exact = 0;
  int unsigned minmax_checked = 0;

  function automatic logic is_subnormal(input logic [31:0] value);
    return value[30:23] == '0 && value[22:0] != '0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      valid_history <= {valid_history[MUL_LATENCY-1:1], in_valid};
      if (add_valid !== valid_history[ADD_LATENCY]) begin
        fail($sformatf("adder valid_o %b, expected %b", add_valid, valid_history[ADD_LATENCY]));
      end
      if (mul_valid !== valid_history[MUL_LATENCY]) begin
        fail($sformatf("multiplier valid_o %b, expected %b", mul_valid, valid_history[MUL_LATENCY]
             ));
      end

      if (add_valid) begin
        if (add_queue.size() == 0) begin
          fail("adder result with nothing expected");
        end else begin
          automatic vector_t vector = add_queue.pop_front();
          if (sum !== vector.expected) begin
            fail($sformatf("add %h + %h = %h, expected %h", vector.a, vector.b, sum, vector.expected
                 ));
          end
          add_checked++;
        end
      end
      if (mul_valid) begin
        if (mul_queue.size() == 0) begin
          fail("multiplier result with nothing expected");
        end else begin
          automatic vector_t vector = mul_queue.pop_front();
          if (prod !== vector.expected) begin
            fail($sformatf(
                 "mul %h * %h = %h, expected %h", vector.a, vector.b, prod, vector.expected));
          end
          mul_checked++;
        end
      end

      if (in_valid) begin
        automatic vector_t vector;
        automatic int rounding;
        vector.a = add_a;
        vector.b = add_b;
        vector.expected = fp32_model_add(add_a, add_b);
        add_queue.push_back(vector);
        rounding = fp32_model_add_class(add_a, add_b);
        add_inexact += rounding & 1;
        add_ties += (rounding >> 1) & 1;
        add_subnormal += is_subnormal(vector.expected);
        add_zero += vector.expected[30:0] == '0 && add_a[30:0] != '0;
        add_near += (add_a[31] != add_b[31]) && (add_a[30:23] - add_b[30:23] + 8'd1 <= 8'd2);
        add_overflow += vector.expected[30:0] == 31'h7F80_0000 &&
            add_a[30:23] != 8'hFF && add_b[30:23] != 8'hFF;

        vector.a = mul_a;
        vector.b = mul_b;
        vector.expected = fp32_model_mul(mul_a, mul_b);
        mul_queue.push_back(vector);
        rounding = fp32_model_mul_class(mul_a, mul_b);
        mul_inexact += rounding & 1;
        mul_ties += (rounding >> 1) & 1;
        mul_subnormal += is_subnormal(vector.expected);
        mul_underflow_zero += vector.expected[30:0] == '0 && mul_a[30:0] != '0 &&
            mul_b[30:0] != '0 && mul_a[30:23] != 8'hFF && mul_b[30:23] != 8'hFF;
        mul_overflow += vector.expected[30:0] == 31'h7F80_0000 &&
            mul_a[30:23] != 8'hFF && mul_b[30:23] != 8'hFF;
        mul_bf16_exact += mul_a[15:0] == '0 && mul_b[15:0] == '0 && (rounding & 1) == 0;

        if (minmax !== fp32_model_minmax(add_a, add_b, int'(take_max))) begin
          fail($sformatf(
               "%s(%h, %h) = %h, expected %h",
               take_max ? "max" : "min",
               add_a,
               add_b,
               minmax,
               fp32_model_minmax(
                   add_a, add_b, int'(take_max)
               )
               ));
        end
        minmax_checked++;
      end
    end
  end

  // stimulus
  task automatic drive(input logic [31:0] a, input logic [31:0] b, input logic [31:0] c,
                       input logic [31:0] d);
    @(negedge clk);
    in_valid = 1'b1;
    add_a = a;
    add_b = b;
    mul_a = c;
    mul_b = d;
    take_max = 1'($urandom);
  endtask

  task automatic idle();
    @(negedge clk);
    in_valid = 1'b0;
    add_a = $urandom;
    add_b = $urandom;
    mul_a = $urandom;
    mul_b = $urandom;
  endtask

  task automatic expect_value(input string what, input logic [31:0] seen,
                              input logic [31:0] expected);
    if (seen !== expected) begin
      fail($sformatf("%s gives %h, expected %h", what, seen, expected));
    end
  endtask

  initial begin
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] d;

    in_valid = 1'b0;
    add_a = '0;
    add_b = '0;
    mul_a = '0;
    mul_b = '0;
    take_max = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // the model against rules it must follow
    expect_value("model 2^-70 * 2^-70", fp32_model_mul(32'h1C80_0000, 32'h1C80_0000),
                 32'h0000_0200);
    expect_value("model x + -x", fp32_model_add(32'h4049_0FDB, 32'hC049_0FDB), 32'h0000_0000);
    expect_value("model -0 + -0", fp32_model_add(32'h8000_0000, 32'h8000_0000), 32'h8000_0000);
    expect_value("model inf - inf", fp32_model_add(32'h7F80_0000, 32'hFF80_0000), FP32_CANON_NAN);
    expect_value("model signalling nan", fp32_model_mul(32'h7F80_0001, 32'h3F80_0000),
                 FP32_CANON_NAN);

    // every pair of corners on both units
    foreach (CORNERS[i]) begin
      foreach (CORNERS[j]) begin
        drive(CORNERS[i], CORNERS[j], CORNERS[j], CORNERS[i]);
      end
    end

    // near path sweep: every small gap, both orders, cancellation depths
    for (int exp = 0; exp < 255; exp++) begin
      for (int gap = 0; gap < 2; gap++) begin
        if (exp - gap >= 0) begin
          drive(pack(1'b0, exp, 23'($urandom)), pack(1'b1, exp - gap, 23'($urandom)), pack(
                1'b0, exp, 23'h00_0000), pack(1'b0, 254 - exp, 23'h00_0000));
          drive(pack(1'b1, exp, 23'h00_0000), pack(1'b0, exp - gap, 23'h7F_FFFF), pack(
                1'b1, exp, 23'h40_0000), pack(1'b0, 127 - exp / 2, 23'h40_0000));
        end
      end
      for (int depth = 0; depth < 23; depth++) begin
        a = pack(1'($urandom), exp, 23'($urandom));
        b = {!a[31], a[30:0] ^ 31'(1 << depth)};
        drive(a, b, a, b);
      end
    end

    // underflow sweep on the multiplier: every exponent sum near the bottom
    for (int exp_sum = 90; exp_sum < 132; exp_sum++) begin
      for (int k = 0; k < 16; k++) begin
        automatic int exp_a = $urandom_range(exp_sum - 1 > 254 ? 254 : exp_sum - 1, 1);
        c = pack(1'($urandom), exp_a, random_frac());
        d = pack(1'($urandom), exp_sum - exp_a, random_frac());
        drive(c, d, c, d);
      end
    end

    // random vectors with gaps in the valid stream
    for (int n = 0; n < RANDOM_VECTORS; n++) begin
      if ($urandom_range(15, 0) == 0) begin
        idle();
      end
      draw_add(a, b);
      draw_mul(c, d);
      drive(a, b, c, d);
    end
    idle();
    repeat (MUL_LATENCY + 2) @(posedge clk);

    $display(
        "adder: %0d checked, %0d inexact, %0d ties, %0d near path, %0d zero, %0d subnormal, %0d overflow",
        add_checked, add_inexact, add_ties, add_near, add_zero, add_subnormal, add_overflow);
    $display(
        "multiplier: %0d checked, %0d inexact, %0d ties, %0d subnormal, %0d underflow to zero, %0d overflow, %0d exact bf16",
        mul_checked, mul_inexact, mul_ties, mul_subnormal, mul_underflow_zero, mul_overflow,
        mul_bf16_exact);
    $display("minmax: %0d checked", minmax_checked);
    if (add_checked < RANDOM_VECTORS || mul_checked < RANDOM_VECTORS) begin
      fail("too few vectors checked");
    end
    if (add_queue.size() != 0 || mul_queue.size() != 0) begin
      fail("results missing at the end");
    end
    if (add_ties < 1000 || mul_ties < 1000 || add_subnormal < 1000 || mul_subnormal < 1000 ||
        mul_underflow_zero < 1000 || add_overflow < 100 || mul_overflow < 1000 ||
        add_zero < 1000 || mul_bf16_exact < 1000) begin
      fail("a corner class was hit too rarely");
    end
    if (errors == 0) begin
      $display("PASS tb_fp32");
    end else begin
      $display("FAIL tb_fp32: %0d errors", errors);
    end
    $finish;
  end

endmodule
