// Binary16 to binary32 conversion, exact, combinational.
`include "dgs_assert.svh"

module dgs_fp16_to_fp32 (
    input  logic    [15:0] h_i,
    output dgs_pkg::fp32_t f_o
);

  logic sign;
  logic [4:0] exp;
  logic [9:0] man;

  assign sign = h_i[15];
  assign exp  = h_i[14:10];
  assign man  = h_i[9:0];

  // SUBNORMAL NORMALIZE
  logic [3:0] lead_zeros;
  logic [9:0] man_norm;

  always_comb begin
    lead_zeros = '0;
    for (int i = 0; i < 10; i++) begin
      if (man[i]) begin
        lead_zeros = 4'(9 - i);
      end
    end
  end

  assign man_norm = man << (lead_zeros + 4'd1);

  // PACK
  always_comb begin
    if (exp == 5'h1f) begin
      f_o = (man == '0) ? {sign, 8'hff, 23'd0} : 32'h7fc0_0000;
    end else if (exp != 5'd0) begin
      f_o = {sign, 8'(exp) + 8'd112, man, 13'd0};
    end else if (man == '0) begin
      f_o = {sign, 31'd0};
    end else begin
      f_o = {sign, 8'd112 - 8'(lead_zeros), man_norm, 13'd0};
    end
  end

endmodule
