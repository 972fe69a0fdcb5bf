// Binary32 reciprocal by table and Newton step.
`include "dgs_assert.svh"

module dgs_fp32_rcp (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  dgs_pkg::fp32_t a_i,
    output dgs_pkg::fp32_t y_o
);

  localparam int unsigned IndexW = 7;
  localparam int unsigned OffsetW = 23 - IndexW;  // significand bits below the index
  localparam int unsigned C0W = 18;  // seed fraction bits
  localparam int unsigned C1W = 13;
  localparam int unsigned ErrW = 21;  // x * y0 - 1, weights 2^-14 down to 2^-34
  localparam int unsigned RcpW = 34;  // refined reciprocal, 34 fraction bits
  localparam int unsigned ExpW = 10;
  localparam int unsigned SideStages = dgs_pkg::FpRcpLat - 1;

  typedef struct packed {
    logic sign;
    logic signed [ExpW-1:0] exp;  // biased exponent of the result
    logic zero;
    logic infinity;
    logic nan;
  } side_t;

  // UNPACK
  logic [7:0] a_exp;
  side_t side_d;

  assign a_exp = a_i[30:23];
  assign side_d.sign = a_i[31];
  assign side_d.exp = ExpW'(253) - $signed({2'b00, a_exp});
  assign side_d.zero = (a_exp == 8'hff) && (a_i[22:0] == '0);
  assign side_d.infinity = a_exp == 8'd0;
  assign side_d.nan = (a_exp == 8'hff) && (a_i[22:0] != '0);

  // STAGE 1: SEED TABLE
  logic [C0W-1:0] c0_d, c0_q;
  logic [C1W-1:0] c1_d, c1_q;
  logic [22:0] man_q1;

  dgs_fp_rcp_table u_table (
      .index_i(a_i[22-:IndexW]),
      .c0_o   (c0_d),
      .c1_o   (c1_d)
  );

  always_ff @(posedge clk_i) begin
    c0_q   <= c0_d;
    c1_q   <= c1_d;
    man_q1 <= a_i[22:0];
  end

  // STAGE 2: LINEAR SEED
  logic [C1W+OffsetW-1:0] slope_term;
  logic [C0W-1:0] seed_d, seed_q;
  logic [22:0] man_q2;

  assign slope_term = c1_q * man_q1[OffsetW-1:0];
  assign seed_d = c0_q - C0W'(slope_term >> (C1W + 23 - C0W));

  always_ff @(posedge clk_i) begin
    seed_q <= seed_d;
    man_q2 <= man_q1;
  end

  // STAGE 3: RESIDUAL x * y0 - 1
  logic [24+C0W-1:0] check;
  logic signed [ErrW-1:0] error_d, error_q;
  logic [C0W-1:0] seed_q3;

  assign check   = {1'b1, man_q2} * seed_q;
  assign error_d = $signed(check[23+C0W-14-:ErrW]);

  always_ff @(posedge clk_i) begin
    error_q <= error_d;
    seed_q3 <= seed_q;
  end

  // STAGE 4: NEWTON STEP y1 = y0 - y0 * error
  logic signed [C0W+ErrW:0] correction;
  logic [RcpW:0] recip_d;
  logic [RcpW-1:0] recip_q;

  // The refined value stays below one even for x = 1, where it is 1 - (1 - y0)^2.
  assign correction = $signed({1'b0, seed_q3}) * error_q;
  assign recip_d = (RcpW + 1)'({seed_q3, 16'd0}) - (RcpW + 1)'(correction >>> C0W);

  always_ff @(posedge clk_i) begin
    recip_q <= recip_d[RcpW-1:0];
  end

  // SIDE BAND
  side_t side_delayed;

  dgs_delay #(
      .Width($bits(side_t)),
      .Depth(SideStages)
  ) u_side (
      .clk_i(clk_i),
      .d_i  (side_d),
      .q_o  (side_delayed)
  );

  // STAGE 5: ROUND AND PACK
  side_t side_out;
  dgs_pkg::fp32_t y_d, y_q;

  assign side_out = side_delayed;

  dgs_fp_round #(
      .ExpWidth(ExpW)
  ) u_round (
      .sign_i  (side_out.sign),
      .exp_i   (side_out.exp),
      .sig_i   (recip_q[RcpW-1-:24]),
      .guard_i (recip_q[RcpW-25]),
      .sticky_i(|recip_q[RcpW-26:0]),
      .zero_i  (side_out.zero),
      .inf_i   (side_out.infinity),
      .nan_i   (side_out.nan),
      .f_o     (y_d)
  );

  always_ff @(posedge clk_i) begin
    y_q <= y_d;
  end

  assign y_o = y_q;

  // ASSERTIONS
  // The residual keeps only bits from 2^-14 down, so every higher bit must copy its sign.
  `DGS_ASSERT(ResidualInRange, $isunknown(check)
              || (check[23+C0W:23+C0W-14] == ({15{check[23+C0W-14]}} ^ 15'h4000)), clk_i, rst_ni)
  `DGS_ASSERT(RecipInRange, $isunknown(recip_d) || (recip_d[RcpW:RcpW-1] == 2'b01), clk_i, rst_ni)

endmodule
