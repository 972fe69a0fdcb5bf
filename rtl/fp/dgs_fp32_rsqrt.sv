// Binary32 reciprocal square root by table and Newton step.
`include "dgs_assert.svh"

module dgs_fp32_rsqrt (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  dgs_pkg::fp32_t a_i,
    output dgs_pkg::fp32_t y_o
);

  localparam int unsigned CoreLat = 4;
  localparam int unsigned OutW = 31;
  localparam int unsigned ExpW = 10;

  typedef struct packed {
    logic sign;
    logic signed [ExpW-1:0] exp;  // biased exponent when the significand is exactly one
    logic zero;
    logic infinity;
    logic nan;
  } side_t;

  // UNPACK
  logic [7:0] a_exp;
  logic signed [ExpW-1:0] half_exp;  // floor of the unbiased exponent over two
  logic a_zero, a_inf, a_nan;
  side_t side_d;

  assign a_exp = a_i[30:23];
  assign a_zero = a_exp == 8'd0;
  assign a_inf = (a_exp == 8'hff) && (a_i[22:0] == '0);
  assign a_nan = (a_exp == 8'hff) && (a_i[22:0] != '0);
  assign half_exp = ($signed({2'b00, a_exp}) - ExpW'(127)) >>> 1;

  assign side_d.sign = a_i[31];
  assign side_d.exp = ExpW'(127) - half_exp;
  assign side_d.zero = a_inf && !a_i[31];
  assign side_d.infinity = a_zero;
  assign side_d.nan = a_nan || (a_i[31] && !a_zero);

  // SIGNIFICAND
  logic [OutW-1:0] rsqrt;

  dgs_fp_rsqrt_core u_core (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .man_i  (a_i[22:0]),
      .odd_i  (!a_exp[0]),
      .rsqrt_o(rsqrt)
  );

  // SIDE BAND
  side_t side_delayed;

  dgs_delay #(
      .Width($bits(side_t)),
      .Depth(CoreLat)
  ) u_side (
      .clk_i(clk_i),
      .d_i  (side_d),
      .q_o  (side_delayed)
  );

  // NORMALIZE, ROUND AND PACK
  side_t side_out;
  logic [23:0] sig_norm;
  logic guard;
  logic sticky;
  logic signed [ExpW-1:0] exp_norm;
  dgs_pkg::fp32_t y_d, y_q;

  assign side_out = side_delayed;

  always_comb begin
    if (rsqrt[OutW-1]) begin
      sig_norm = rsqrt[OutW-1-:24];
      guard    = rsqrt[OutW-25];
      sticky   = |rsqrt[OutW-26:0];
      exp_norm = side_out.exp;
    end else begin
      sig_norm = rsqrt[OutW-2-:24];
      guard    = rsqrt[OutW-26];
      sticky   = |rsqrt[OutW-27:0];
      exp_norm = side_out.exp - ExpW'(1);
    end
  end

  dgs_fp_round #(
      .ExpWidth(ExpW)
  ) u_round (
      .sign_i  (side_out.sign),
      .exp_i   (exp_norm),
      .sig_i   (sig_norm),
      .guard_i (guard),
      .sticky_i(sticky),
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
  `DGS_ASSERT(RsqrtNormal, $isunknown(rsqrt) || rsqrt[OutW-1] || rsqrt[OutW-2], clk_i, rst_ni)

  if (dgs_pkg::FpRsqrtLat != CoreLat + 1) begin : g_latency_check
    $error("dgs_fp32_rsqrt: pipeline depth differs from FpRsqrtLat");
  end

endmodule
