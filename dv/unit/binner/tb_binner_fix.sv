// Directed rounding of the coverage datapath's float to fixed-point conversion.
module tb_binner_fix;
  import dgs_binner_pkg::*;

  int unsigned errors = 0;
  int unsigned checked = 0;

  // Binary32 values are carried as bits, because Verilator keeps shortreal as a
  // 64-bit real
  function automatic real fp32_value(input logic [31:0] bits);
    real magnitude;
    if (bits[30:0] == '0) return 0.0;
    magnitude = (1.0 + real'(bits[22:0]) / 8388608.0) * (2.0 ** (real'(bits[30:23]) - 127.0));
    return bits[31] ? -magnitude : magnitude;
  endfunction

  // Only for values that binary32 holds exactly
  function automatic logic [31:0] fp32_bits(input real value);
    logic [63:0] double_bits;
    if (value == 0.0) return '0;
    double_bits = $realtobits(value);
    return {double_bits[63], 8'(int'(double_bits[62:52]) - 1023 + 127), double_bits[51:29]};
  endfunction

  // Exact value times 2^FixFrac, floored or ceiled
  function automatic longint expected(input real value, input logic round_up);
    real scaled;
    scaled = value * real'(longint'(1) << FixFrac);
    return round_up ? longint'($ceil(scaled)) : longint'($floor(scaled));
  endfunction

  task automatic check(input logic [31:0] bits, input logic round_up);
    fix_t   got;
    longint want;
    got  = cf_to_fix(cf_from_fp32(bits), round_up);
    want = expected(fp32_value(bits), round_up);
    checked++;
    if (longint'(got) != want) begin
      errors++;
      if (errors < 10)
        $error("cf_to_fix(%h, up %0d) = %0d, expected %0d", bits, round_up, longint'(got), want);
    end
  endtask

  initial begin
    logic [31:0] bits;
    int unsigned seed;
    seed = 1;

    // EXACT VALUES, both signs and both directions
    for (int i = -5000; i <= 5000; i++) begin
      bits = fp32_bits(real'(i) / 64.0);
      check(bits, 1'b0);
      check(bits, 1'b1);
    end

    // INEXACT AND TINY VALUES
    for (int i = 0; i < 20000; i++) begin
      int unsigned exponent;
      exponent = 127 - 30 + ($urandom(seed) % 50);
      seed = seed + 1;
      bits = {1'($urandom() % 2), 8'(exponent), 23'($urandom())};
      check(bits, 1'b0);
      check(bits, 1'b1);
    end

    $display("tb_binner_fix: %0d conversions checked, %0d errors", checked, errors);
    if (errors != 0) $fatal(1, "tb_binner_fix: FAIL");
    $finish;
  end

endmodule
