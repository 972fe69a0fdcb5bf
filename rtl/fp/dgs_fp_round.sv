// Binary32 rounding to nearest even and packing, with flush of tiny results.
`include "dgs_assert.svh"

module dgs_fp_round #(
    parameter int unsigned ExpWidth = 10
) (
    input  logic                          sign_i,
    input  logic signed    [ExpWidth-1:0] exp_i,     // biased, for a significand in [1, 2)
    input  logic           [        23:0] sig_i,     // hidden bit at 23
    input  logic                          guard_i,
    input  logic                          sticky_i,
    input  logic                          zero_i,
    input  logic                          inf_i,
    input  logic                          nan_i,
    output dgs_pkg::fp32_t                f_o
);

  localparam logic signed [ExpWidth-1:0] ExpMax = ExpWidth'(255);

  logic                       round_up;
  logic        [        23:0] frac_rounded;  // carry and fraction
  logic signed [ExpWidth-1:0] exp_rounded;

  // ROUND
  assign round_up = guard_i & (sticky_i | sig_i[0]);
  assign frac_rounded = {1'b0, sig_i[22:0]} + 24'(round_up);
  assign exp_rounded = exp_i + ExpWidth'(frac_rounded[23]);

  // PACK
  // The exponent is checked after rounding, so a result that rounds up to 2^-126 is kept.
  always_comb begin
    if (nan_i) begin
      f_o = 32'h7fc0_0000;
    end else if (inf_i) begin
      f_o = {sign_i, 8'hff, 23'd0};
    end else if (zero_i || !sig_i[23] || exp_rounded <= 0) begin
      f_o = {sign_i, 31'd0};
    end else if (exp_rounded >= ExpMax) begin
      f_o = {sign_i, 8'hff, 23'd0};
    end else begin
      f_o = {sign_i, exp_rounded[7:0], frac_rounded[22:0]};
    end
  end

endmodule
