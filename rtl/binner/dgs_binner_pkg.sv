// Number format and arithmetic steps of the binner's coverage datapath.
package dgs_binner_pkg;

  // CUSTOM FLOAT, value = (-1)^sign * mant * 2^(exp - MantW + 1)
  localparam int unsigned MantW = 24;
  localparam int unsigned ExpW = 10;
  localparam int unsigned HalfW = MantW / 2;

  typedef struct packed {
    logic                   zero;
    logic                   sign;
    logic signed [ExpW-1:0] exp;
    logic [MantW-1:0]       mant;  // bit MantW-1 set unless zero
  } cf_t;

  typedef struct packed {
    logic                   zero;
    logic                   sign;
    logic signed [ExpW-1:0] exp;
    logic [MantW+HalfW-1:0] hi;    // mant_a * mant_b[MantW-1:HalfW]
    logic [MantW+HalfW-1:0] lo;    // mant_a * mant_b[HalfW-1:0]
  } cf_prod_t;

  typedef struct packed {
    logic                   zero;
    logic                   sign;
    logic signed [ExpW-1:0] exp;
    logic [MantW+1:0]       total;  // carry bit, mantissa, guard bit
  } cf_sum_t;

  // Fixed point of pixel coordinates, signed with FixFrac fraction bits
  localparam int unsigned FixFrac = 12;
  localparam int unsigned FixW = 36;
  typedef logic signed [FixW-1:0] fix_t;

  localparam int signed ExpHuge = 200;

  // BINARY32 AND FLOAT24 DECODE, subnormals flush to zero
  function automatic cf_t cf_from_fp32(input logic [31:0] f);
    cf_t r;
    r.sign = f[31];
    r.zero = (f[30:23] == 8'd0);
    r.exp  = (f[30:23] == 8'hff) ? ExpW'(ExpHuge) : ExpW'($signed({2'b00, f[30:23]}) - 127);
    r.mant = {1'b1, f[22:0]};
    return r;
  endfunction

  function automatic cf_t cf_from_f24(input logic [23:0] f);
    cf_t r;
    r.sign = f[23];
    r.zero = (f[22:15] == 8'd0);
    r.exp  = (f[22:15] == 8'hff) ? ExpW'(ExpHuge) : ExpW'($signed({2'b00, f[22:15]}) - 127);
    r.mant = {1'b1, f[14:0], 8'd0};
    return r;
  endfunction

  function automatic cf_t cf_neg(input cf_t a);
    cf_t r;
    r = a;
    r.sign = !a.sign;
    return r;
  endfunction

  // MULTIPLY, partial products then sum and normalize
  function automatic cf_prod_t cf_mul_part(input cf_t a, input cf_t b);
    cf_prod_t p;
    p.zero = a.zero || b.zero;
    p.sign = a.sign ^ b.sign;
    p.exp  = a.exp + b.exp;
    p.hi   = a.mant * b.mant[MantW-1:HalfW];
    p.lo   = a.mant * b.mant[HalfW-1:0];
    return p;
  endfunction

  function automatic cf_t cf_mul_norm(input cf_prod_t p);
    logic [2*MantW-1:0] full;
    cf_t r;
    full   = {p.hi, {HalfW{1'b0}}} + {{HalfW{1'b0}}, p.lo};
    r.zero = p.zero;
    r.sign = p.sign;
    if (full[2*MantW-1]) begin
      r.exp  = p.exp + 1'b1;
      r.mant = full[2*MantW-1:MantW];
    end else begin
      r.exp  = p.exp;
      r.mant = full[2*MantW-2:MantW-1];
    end
    return r;
  endfunction

  // ADD, align and add then normalize
  function automatic cf_sum_t cf_add_align(input cf_t a, input cf_t b);
    cf_t larger, smaller;
    logic [ExpW:0] diff;
    logic [MantW+1:0] smaller_aligned;
    cf_sum_t acc;
    if (b.zero || (!a.zero && ((a.exp > b.exp) || ((a.exp == b.exp) && (a.mant >= b.mant))))) begin
      larger  = a;
      smaller = b;
    end else begin
      larger  = b;
      smaller = a;
    end
    diff = (ExpW + 1)'(larger.exp) - (ExpW + 1)'(smaller.exp);
    if (smaller.zero || (diff > (ExpW + 1)'(MantW + 1))) begin
      smaller_aligned = '0;
    end else begin
      smaller_aligned = {1'b0, smaller.mant, 1'b0} >> diff;
    end
    acc.zero = larger.zero;
    acc.sign = larger.sign;
    acc.exp  = larger.exp;
    if (larger.sign == smaller.sign) begin
      acc.total = {1'b0, larger.mant, 1'b0} + smaller_aligned;
    end else begin
      acc.total = {1'b0, larger.mant, 1'b0} - smaller_aligned;
    end
    return acc;
  endfunction

  function automatic cf_t cf_add_norm(input cf_sum_t acc);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MantW+1:0] v;  // guard bits are dropped
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned lead;
    cf_t r;
    lead = 0;
    for (int i = 0; i <= MantW + 1; i++) begin
      if (acc.total[i]) lead = i;
    end
    v = acc.total << (MantW + 1 - lead);
    r.sign = acc.sign;
    r.zero = acc.zero || (acc.total == '0);
    r.exp = acc.exp + ExpW'(signed'(lead)) - ExpW'(MantW);
    r.mant = v[MantW+1:2];
    return r;
  endfunction

  // FIXED POINT CONVERSION
  function automatic cf_t cf_from_fix(input fix_t x);
    logic [FixW-1:0] mag;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FixW-1:0] v;  // bits past the mantissa are dropped
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned lead;
    cf_t r;
    mag  = x[FixW-1] ? FixW'(-x) : FixW'(x);
    lead = 0;
    for (int i = 0; i < FixW; i++) begin
      if (mag[i]) lead = i;
    end
    v = mag << (FixW - 1 - lead);
    r.sign = x[FixW-1];
    r.zero = (mag == '0);
    r.exp = ExpW'(signed'(lead)) - ExpW'(FixFrac);
    r.mant = v[FixW-1-:MantW];
    return r;
  endfunction

  // Truncates toward minus infinity when round_up is clear and toward plus
  // infinity when it is set, and saturates.
  function automatic fix_t cf_to_fix(input cf_t a, input logic round_up);
    logic [2*MantW-1:0] wide;
    logic [FixW-1:0] mag;
    logic inexact;
    int signed sh;
    fix_t r;
    sh = int'(a.exp) - (int'(MantW) - 1 - int'(FixFrac));
    wide = '0;
    inexact = 1'b0;
    if (a.zero) begin
      mag = '0;
    end else if (sh > int'(FixW) - int'(MantW) - 1) begin
      mag = {1'b0, {(FixW - 1) {1'b1}}};
    end else if (sh >= 0) begin
      mag = FixW'({{FixW{1'b0}}, a.mant} << sh);
    end else if (sh > -int'(MantW) - 1) begin
      wide = {a.mant, {MantW{1'b0}}} >> (-sh);
      mag = FixW'(wide[2*MantW-1:MantW]);
      inexact = (wide[MantW-1:0] != '0);
    end else begin
      mag = '0;
      inexact = 1'b1;
    end
    if (a.sign) begin
      r = -fix_t'(mag);
      if (inexact && !round_up) r = r - 1'b1;
    end else begin
      r = fix_t'(mag);
      if (inexact && round_up) r = r + 1'b1;
    end
    return r;
  endfunction

  // COMPARE, a < b
  function automatic logic cf_lt(input cf_t a, input cf_t b);
    logic mag_lt, mag_gt;
    if (a.zero && b.zero) return 1'b0;
    if (a.zero) return !b.sign;
    if (b.zero) return a.sign;
    if (a.sign != b.sign) return a.sign;
    mag_lt = (a.exp < b.exp) || ((a.exp == b.exp) && (a.mant < b.mant));
    mag_gt = (a.exp > b.exp) || ((a.exp == b.exp) && (a.mant > b.mant));
    return a.sign ? mag_gt : mag_lt;
  endfunction

  // BINARY32 TO FIXED, used for the mean
  function automatic fix_t fp32_to_fix(input logic [31:0] f);
    return cf_to_fix(cf_from_fp32(f), 1'b0);
  endfunction

endpackage
