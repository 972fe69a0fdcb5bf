// Binary32 to signed fixed point with FracBits fraction bits, saturating, one register stage.
`include "dgs_assert.svh"

module dgs_fp32_to_fix #(
    parameter int unsigned Width = 32,
    parameter int unsigned FracBits = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  dgs_pkg::fp32_t             f_i,
    output logic signed    [Width-1:0] fix_o
);

  localparam int unsigned SigW = 24;
  localparam int unsigned AlignW = Width + SigW;
  localparam int unsigned ShiftW = $clog2(AlignW + 2);
  localparam int ShiftBase = Width + 150 - FracBits;  // right shift for a biased exponent of zero
  localparam int ExpInRange = Width + 126 - FracBits;  // largest biased exponent that scales below 2^Width

  localparam logic signed [Width-1:0] FixMax = {1'b0, {(Width - 1) {1'b1}}};
  localparam logic signed [Width-1:0] FixMin = {1'b1, {(Width - 1) {1'b0}}};

  logic sign;
  logic [7:0] exp;
  logic nan;
  logic zero;

  assign sign = f_i[31];
  assign exp  = f_i[30:23];
  assign nan  = (exp == 8'hff) && (f_i[22:0] != '0);
  assign zero = exp == 8'd0;

  // ALIGN
  // The significand starts left of a Width-bit integer field and is shifted right by the exponent.
  int shift_full;
  logic [ShiftW-1:0] shift;
  logic [2*AlignW-1:0] aligned;
  logic [Width:0] integer_part;
  logic guard;
  logic sticky;

  assign shift_full = ShiftBase - int'(exp);
  assign shift = (shift_full > int'(AlignW + 1)) ? ShiftW'(AlignW + 1) :
                 (shift_full < 0) ? '0 : ShiftW'(shift_full);
  assign aligned = {1'b1, f_i[22:0], {(Width + AlignW) {1'b0}}} >> shift;
  assign integer_part = aligned[AlignW+:(Width+1)];
  assign guard = aligned[AlignW-1];
  assign sticky = |aligned[AlignW-2:0];

  // ROUND
  logic round_up;
  logic [Width:0] magnitude;

  assign round_up  = guard && (sticky || integer_part[0]);
  assign magnitude = integer_part + (Width + 1)'(round_up);

  // SATURATE
  logic too_large;
  logic signed [Width-1:0] fix_d, fix_q;

  assign too_large = (int'(exp) > ExpInRange) ||
                     (!sign && magnitude[Width:Width-1] != 2'b00) ||
                     (sign && magnitude > {2'b01, {(Width - 1) {1'b0}}});

  always_comb begin
    if (nan || zero) begin
      fix_d = '0;
    end else if (too_large) begin
      fix_d = sign ? FixMin : FixMax;
    end else if (sign) begin
      fix_d = -$signed(magnitude[Width-1:0]);
    end else begin
      fix_d = $signed(magnitude[Width-1:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    fix_q <= fix_d;
  end

  assign fix_o = fix_q;

  // ASSERTIONS
  `DGS_ASSERT(NanToZero, $isunknown($past(f_i)) || !$past(nan) || (fix_o == '0), clk_i, rst_ni)

endmodule
