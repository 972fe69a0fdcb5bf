// Reciprocal square root of a binary32 significand by table and Newton step, four stages.
`include "dgs_assert.svh"

module dgs_fp_rsqrt_core (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [22:0] man_i,   // fraction of the operand
    input  logic        odd_i,   // unbiased exponent is odd, operand taken as 2 x 1.m
    output logic [30:0] rsqrt_o  // one integer and 30 fraction bits
);

  localparam int unsigned IndexW = 7;
  localparam int unsigned OffsetW = 23 - IndexW + 1;  // index takes one exponent bit
  localparam int unsigned C0W = 18;
  localparam int unsigned C1W = 13;
  localparam int unsigned XW = 25;
  localparam int unsigned RootW = 32;  // x * y0, two integer and 30 fraction bits
  localparam int unsigned ErrW = 22;  // x * y0^2 - 1, weights 2^-13 down to 2^-34
  localparam int unsigned OutW = 31;

  // STAGE 1: SEED
  logic [C0W-1:0] c0;
  logic [C1W-1:0] c1;
  logic [C1W+OffsetW-1:0] slope_term;
  logic [C0W-1:0] seed_d, seed_q1;
  logic [XW-1:0] x_d, x_q1;

  dgs_fp_rsqrt_table u_table (
      .index_i({odd_i, man_i[22-:IndexW-1]}),
      .c0_o   (c0),
      .c1_o   (c1)
  );

  assign slope_term = c1 * man_i[OffsetW-1:0];
  assign seed_d = c0 - C0W'(slope_term >> (C1W + 23 - C0W));
  assign x_d = odd_i ? {1'b1, man_i, 1'b0} : {2'b01, man_i};

  always_ff @(posedge clk_i) begin
    seed_q1 <= seed_d;
    x_q1    <= x_d;
  end

  // STAGE 2: ROOT ESTIMATE x * y0
  logic [XW+C0W-1:0] root_full;
  logic [RootW-1:0] root_q;
  logic [C0W-1:0] seed_q2;

  assign root_full = x_q1 * seed_q1;

  always_ff @(posedge clk_i) begin
    root_q  <= RootW'(root_full >> (XW + C0W - RootW));
    seed_q2 <= seed_q1;
  end

  // STAGE 3: RESIDUAL x * y0^2 - 1
  logic [RootW+C0W-1:0] check;
  logic signed [ErrW-1:0] error_q;
  logic [C0W-1:0] seed_q3;

  assign check = root_q * seed_q2;

  always_ff @(posedge clk_i) begin
    error_q <= $signed(check[RootW+C0W-2-13-:ErrW]);
    seed_q3 <= seed_q2;
  end

  // STAGE 4: NEWTON STEP y1 = y0 - y0 * error / 2
  logic signed [C0W+ErrW:0] correction;
  logic [OutW-1:0] rsqrt_d, rsqrt_q;

  assign correction = $signed({1'b0, seed_q3}) * error_q;
  assign rsqrt_d = OutW'({seed_q3, 12'd0}) - OutW'(correction >>> (C0W + 5));

  always_ff @(posedge clk_i) begin
    rsqrt_q <= rsqrt_d;
  end

  assign rsqrt_o = rsqrt_q;

  // ASSERTIONS
  // The residual keeps only bits from 2^-13 down, so every higher bit must copy its sign.
  `DGS_ASSERT(
      ResidualInRange, $isunknown(check)
      || (check[RootW+C0W-1:RootW+C0W-2-13] == (check[RootW+C0W-2-13] ? 15'h1fff : 15'h2000)),
      clk_i, rst_ni)

endmodule
