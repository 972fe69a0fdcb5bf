// Signed fixed point with FracBits fraction bits to binary32, round to nearest even, one register stage.
`include "dgs_assert.svh"

module dgs_fix_to_fp32 #(
    parameter int unsigned Width = 32,
    parameter int unsigned FracBits = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic signed    [Width-1:0] fix_i,
    output dgs_pkg::fp32_t             f_o
);

  localparam int unsigned SigW = 24;
  localparam int unsigned NormW = Width + SigW + 2;
  localparam int unsigned CountW = $clog2(Width + 1);
  localparam int unsigned ExpW = 10;
  localparam int ExpTop = 127 + Width - 1 - FracBits;  // biased exponent of the top magnitude bit

  // MAGNITUDE
  logic sign;
  logic [Width-1:0] magnitude;

  assign sign = fix_i[Width-1];
  assign magnitude = sign ? Width'(-fix_i) : Width'(fix_i);

  // NORMALIZE
  logic [CountW-1:0] lead_zeros;
  logic [ NormW-1:0] norm;

  always_comb begin
    lead_zeros = '0;
    for (int i = 0; i < Width; i++) begin
      if (magnitude[i]) begin
        lead_zeros = CountW'(Width - 1 - i);
      end
    end
  end

  assign norm = {magnitude, {(SigW + 2) {1'b0}}} << lead_zeros;

  // ROUND AND PACK
  dgs_pkg::fp32_t f_d, f_q;
  logic signed [ExpW-1:0] exp;

  assign exp = ExpW'(ExpTop) - $signed(ExpW'(lead_zeros));

  dgs_fp_round #(
      .ExpWidth(ExpW)
  ) u_round (
      .sign_i  (sign),
      .exp_i   (exp),
      .sig_i   (norm[NormW-1-:SigW]),
      .guard_i (norm[NormW-1-SigW]),
      .sticky_i(|norm[NormW-2-SigW:0]),
      .zero_i  (magnitude == '0),
      .inf_i   (1'b0),
      .nan_i   (1'b0),
      .f_o     (f_d)
  );

  always_ff @(posedge clk_i) begin
    f_q <= f_d;
  end

  assign f_o = f_q;

  // ASSERTIONS
  `DGS_ASSERT_NEVER(NonFinite, !$isunknown(f_o) && f_o[30:23] == 8'hff, clk_i, rst_ni)

endmodule
