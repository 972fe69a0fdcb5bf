// Directed rounding of the coverage datapath's float to fixed-point conversion.
module tb_binner_fix;
  import dgs_binner_pkg::*;

  int unsigned errors = 0;
  int unsigned checked = 0;

  // Exact value times 2^FixFrac, floored or ceiled
  function automatic longint expected(input shortreal value, input logic round_up);
    real scaled;
    scaled = real'(value) * real'(longint'(1) << FixFrac);
    return round_up ? longint'($ceil(scaled)) : longint'($floor(scaled));
  endfunction

  task automatic check(input shortreal value, input logic round_up);
    fix_t got;
    longint want;
    got  = cf_to_fix(cf_from_fp32($shortrealtobits(value)), round_up);
    want = expected(value, round_up);
    checked++;
    if (longint'(got) != want) begin
      errors++;
      if (errors < 10)
        $error("cf_to_fix(%h, up %0d) = %0d, expected %0d", $shortrealtobits(value), round_up,
               longint'(got), want);
    end
  endtask

  initial begin
    shortreal value;
    int unsigned seed;
    seed = 1;

    // EXACT VALUES, both signs and both directions
    for (int i = -5000; i <= 5000; i++) begin
      value = shortreal'(real'(i) / 64.0);
      check(value, 1'b0);
      check(value, 1'b1);
    end

    // INEXACT AND TINY VALUES
    for (int i = 0; i < 20000; i++) begin
      int unsigned exponent;
      logic [31:0] bits;
      exponent = 127 - 30 + ($urandom(seed) % 50);
      seed = seed + 1;
      bits = {1'($urandom() % 2), 8'(exponent), 23'($urandom())};
      value = $bitstoshortreal(bits);
      check(value, 1'b0);
      check(value, 1'b1);
    end

    $display("tb_binner_fix: %0d conversions checked, %0d errors", checked, errors);
    if (errors != 0) $fatal(1, "tb_binner_fix: FAIL");
    $finish;
  end

endmodule
