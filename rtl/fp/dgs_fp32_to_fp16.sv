// Binary32 to binary16 conversion, round to nearest even, one register stage.
`include "dgs_assert.svh"

module dgs_fp32_to_fp16 (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  dgs_pkg::fp32_t        f_i,
    output logic           [15:0] h_o
);

  logic sign;
  logic [7:0] exp;
  logic [22:0] man;

  assign sign = f_i[31];
  assign exp  = f_i[30:23];
  assign man  = f_i[22:0];

  // ROUND
  logic round_up;
  logic [10:0] man_rounded;  // carry and ten fraction bits
  logic signed [9:0] exp_rounded;

  assign round_up = man[12] && ((|man[11:0]) || man[13]);
  assign man_rounded = {1'b0, man[22:13]} + 11'(round_up);
  assign exp_rounded = $signed({2'b00, exp}) - 10'sd112 + 10'(man_rounded[10]);

  // PACK
  // Binary16 subnormals are flushed, so the rounded exponent alone decides zero and overflow.
  logic [15:0] h_d, h_q;

  always_comb begin
    if (exp == 8'hff) begin
      h_d = (man == '0) ? {sign, 5'h1f, 10'd0} : 16'h7e00;
    end else if (exp == 8'd0 || exp_rounded <= 0) begin
      h_d = {sign, 15'd0};
    end else if (exp_rounded >= 10'sd31) begin
      h_d = {sign, 5'h1f, 10'd0};
    end else begin
      h_d = {sign, exp_rounded[4:0], man_rounded[9:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    h_q <= h_d;
  end

  assign h_o = h_q;

  // ASSERTIONS
  `DGS_ASSERT_NEVER(SubnormalOut, !$isunknown(h_o) && h_o[14:10] == 5'd0 && h_o[9:0] != '0, clk_i,
                    rst_ni)

endmodule
