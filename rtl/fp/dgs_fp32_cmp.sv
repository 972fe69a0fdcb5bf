// Binary32 compare, combinational; unordered when either operand is NaN.
`include "dgs_assert.svh"

module dgs_fp32_cmp (
    input  dgs_pkg::fp32_t a_i,
    input  dgs_pkg::fp32_t b_i,
    output logic           lt_o,
    output logic           eq_o,
    output logic           unordered_o
);

  // CLASSIFY
  logic a_zero, b_zero, a_nan, b_nan;
  logic [30:0] a_mag, b_mag;

  assign a_zero = a_i[30:23] == 8'd0;
  assign b_zero = b_i[30:23] == 8'd0;
  assign a_nan  = (a_i[30:23] == 8'hff) && (a_i[22:0] != '0);
  assign b_nan  = (b_i[30:23] == 8'hff) && (b_i[22:0] != '0);
  assign a_mag  = a_zero ? '0 : a_i[30:0];
  assign b_mag  = b_zero ? '0 : b_i[30:0];

  // ORDER
  // Zeros of either sign compare equal, so the sign only counts for a nonzero operand.
  logic a_neg, b_neg;
  logic both_zero;
  logic less;

  assign a_neg = a_i[31] && !a_zero;
  assign b_neg = b_i[31] && !b_zero;
  assign both_zero = a_zero && b_zero;

  always_comb begin
    unique case ({
      a_neg, b_neg
    })
      2'b00:   less = a_mag < b_mag;
      2'b01:   less = 1'b0;
      2'b10:   less = 1'b1;
      default: less = a_mag > b_mag;
    endcase
  end

  assign unordered_o = a_nan || b_nan;
  assign eq_o = !unordered_o && (both_zero || (a_i == b_i));
  assign lt_o = !unordered_o && !both_zero && less;

endmodule
