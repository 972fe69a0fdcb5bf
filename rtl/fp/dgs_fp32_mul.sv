// Binary32 multiplier in two or three stages, round to nearest even, subnormals flushed.
`include "dgs_assert.svh"

module dgs_fp32_mul #(
    parameter bit SplitStage = 1'b0,  // partial products and their sum in stages of their own
    parameter int unsigned Copies = 1,  // equal copies of each operand
    parameter int unsigned OutCopies = 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  dgs_pkg::fp32_t [   Copies-1:0] a_i,
    input  dgs_pkg::fp32_t [   Copies-1:0] b_i,
    output dgs_pkg::fp32_t [OutCopies-1:0] y_o
);

  localparam int unsigned SigW = 24;
  localparam int unsigned HalfW = SigW / 2;
  localparam int unsigned PartW = SigW + HalfW;
  localparam int unsigned ProdW = 2 * SigW;
  localparam int unsigned ExpW = 10;
  localparam int unsigned Depth = SplitStage ? 3 : 2;
  // Operand copy of the high partial product, and of the exponent and special cases
  localparam int unsigned HiCopy = (Copies > 1) ? 1 : 0;
  localparam int unsigned SideCopy = (Copies > 2) ? 2 : 0;

  // UNPACK
  logic [7:0] a_exp, b_exp;
  logic [SigW-1:0] a_sig, b_sig, a_sig_hi;
  logic a_zero, b_zero, a_inf, b_inf, a_nan, b_nan;

  assign a_exp    = a_i[SideCopy][30:23];
  assign b_exp    = b_i[SideCopy][30:23];
  assign a_zero   = a_exp == 8'd0;
  assign b_zero   = b_exp == 8'd0;
  assign a_inf    = (a_exp == 8'hff) && (a_i[SideCopy][22:0] == '0);
  assign b_inf    = (b_exp == 8'hff) && (b_i[SideCopy][22:0] == '0);
  assign a_nan    = (a_exp == 8'hff) && (a_i[SideCopy][22:0] != '0);
  assign b_nan    = (b_exp == 8'hff) && (b_i[SideCopy][22:0] != '0);
  assign a_sig    = {1'b1, a_i[0][22:0]};
  assign b_sig    = {1'b1, b_i[HiCopy][22:HalfW], b_i[0][HalfW-1:0]};
  assign a_sig_hi = {1'b1, a_i[HiCopy][22:0]};

  // STAGE 1
  logic signed [ExpW-1:0] exp_d, exp_q;
  logic sign_d, sign_q;
  logic zero_d, zero_q;
  logic inf_d, inf_q;
  logic nan_d, nan_q;

  assign exp_d  = $signed({2'b00, a_exp}) + $signed({2'b00, b_exp}) - ExpW'(127);
  assign sign_d = a_i[SideCopy][31] ^ b_i[SideCopy][31];
  assign zero_d = a_zero || b_zero;
  assign inf_d  = a_inf || b_inf;
  assign nan_d  = a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf);

  always_ff @(posedge clk_i) begin
    exp_q  <= exp_d;
    sign_q <= sign_d;
    zero_q <= zero_d;
    inf_q  <= inf_d;
    nan_q  <= nan_d;
  end

  // PRODUCT
  localparam int unsigned TopCopies = 3;  // low and high significand halves, guard and exponent

  logic [ProdW-1:0] product;
  logic [TopCopies-1:0] product_top;
  logic signed [ExpW-1:0] prod_exp;
  logic prod_sign, prod_zero, prod_inf, prod_nan;

  if (SplitStage) begin : g_split
    // Three 24x8 products make a shorter first stage than two 24x12 halves,
    // for a multiplier behind a copy tree or a long wire. Their sum gets a
    // stage of its own.
    localparam int unsigned Slices = 3;
    localparam int unsigned SliceW = SigW / Slices;
    localparam int unsigned SlicePartW = SigW + SliceW;

    logic [Slices-1:0][SlicePartW-1:0] slice_d, slice_q;

    // The top slice takes the operand copy of the high half
    for (genvar s = 0; s < Slices; s++) begin : g_slice
      logic [SigW-1:0] a_slice;

      assign a_slice = (s == Slices - 1) ? a_sig_hi : a_sig;
      assign slice_d[s] = a_slice * b_sig[s*SliceW+:SliceW];
    end

    always_ff @(posedge clk_i) begin
      slice_q <= slice_d;
    end

    // STAGE 2
    // The top bit selects the normalize shift of the whole significand, so it is
    // registered in copies that each take one group of those selects.
    logic [ProdW-1:0] product_d, product_q;
    logic [TopCopies-1:0] top_q;
    logic signed [ExpW-1:0] exp_q2;
    logic sign_q2, zero_q2, inf_q2, nan_q2;

    assign product_d = ProdW'(slice_q[0]) + ProdW'({slice_q[1], {SliceW{1'b0}}}) +
        {slice_q[2], {2 * SliceW{1'b0}}};

    always_ff @(posedge clk_i) begin
      product_q <= product_d;
      top_q     <= {TopCopies{product_d[ProdW-1]}};
      exp_q2    <= exp_q;
      sign_q2   <= sign_q;
      zero_q2   <= zero_q;
      inf_q2    <= inf_q;
      nan_q2    <= nan_q;
    end

    assign product     = product_q;
    assign product_top = top_q;
    assign prod_exp    = exp_q2;
    assign prod_sign = sign_q2;
    assign prod_zero = zero_q2;
    assign prod_inf  = inf_q2;
    assign prod_nan  = nan_q2;
  end else begin : g_halves
    // The product is split on b into two 24x12 halves so that each stage holds one multiply or one add.
    logic [PartW-1:0] part_hi_d, part_hi_q, part_lo_d, part_lo_q;

    assign part_hi_d = a_sig_hi * b_sig[SigW-1:HalfW];
    assign part_lo_d = a_sig * b_sig[HalfW-1:0];

    always_ff @(posedge clk_i) begin
      part_hi_q <= part_hi_d;
      part_lo_q <= part_lo_d;
    end

    // SUM HALVES
    assign product     = {part_hi_q, {HalfW{1'b0}}} + ProdW'(part_lo_q);
    assign product_top = {TopCopies{product[ProdW-1]}};
    assign prod_exp    = exp_q;
    assign prod_sign = sign_q;
    assign prod_zero = zero_q;
    assign prod_inf  = inf_q;
    assign prod_nan  = nan_q;
  end

  // NORMALIZE
  logic [SigW-1:0] sig_norm;
  logic guard;
  logic sticky;
  logic signed [ExpW-1:0] exp_norm;

  assign sig_norm[HalfW-1:0] = product_top[0] ? product[ProdW-1-HalfW-:HalfW] :
      product[ProdW-2-HalfW-:HalfW];
  assign sig_norm[SigW-1:HalfW] = product_top[1] ? product[ProdW-1-:HalfW] :
      product[ProdW-2-:HalfW];

  always_comb begin
    if (product_top[2]) begin
      guard    = product[SigW-1];
      sticky   = |product[SigW-2:0];
      exp_norm = prod_exp + ExpW'(1);
    end else begin
      guard    = product[SigW-2];
      sticky   = |product[SigW-3:0];
      exp_norm = prod_exp;
    end
  end

  // ROUND AND PACK
  dgs_pkg::fp32_t y_d;
  dgs_pkg::fp32_t [OutCopies-1:0] y_q;

  dgs_fp_round #(
      .ExpWidth(ExpW)
  ) u_round (
      .sign_i  (prod_sign),
      .exp_i   (exp_norm),
      .sig_i   (sig_norm),
      .guard_i (guard),
      .sticky_i(sticky),
      .zero_i  (prod_zero),
      .inf_i   (prod_inf),
      .nan_i   (prod_nan),
      .f_o     (y_d)
  );

  always_ff @(posedge clk_i) begin
    y_q <= {OutCopies{y_d}};
  end

  assign y_o = y_q;

  // ASSERTIONS
  `DGS_ASSERT(ProductNormal, $isunknown(product)
              || prod_zero || prod_inf || prod_nan || (product[ProdW-1:ProdW-2] != 2'b00), clk_i,
              rst_ni)
  `DGS_ASSERT(NanCanonical, $isunknown(y_q[0])
              || (y_q[0][30:23] != 8'hff) || (y_q[0][22:0] == '0) || (y_q[0] == 32'h7fc0_0000),
              clk_i, rst_ni)
  `DGS_ASSERT(TopCopiesEqual, $isunknown(product)
              || (product_top == {TopCopies{product[ProdW-1]}}), clk_i, rst_ni)
  if (Copies > 1) begin : g_operand_copies
    `DGS_ASSERT(OperandCopiesEqual, $isunknown({a_i, b_i}
                ) || ((a_i == {Copies{a_i[0]}}) && (b_i == {Copies{b_i[0]}})), clk_i, rst_ni)
  end
  if (OutCopies > 1) begin : g_out_copies
    `DGS_ASSERT(OutCopiesEqual, $isunknown(y_q) || (y_q == {OutCopies{y_q[0]}}), clk_i, rst_ni)
  end

  if (Depth != (SplitStage ? dgs_pkg::FpMulSplitLat : dgs_pkg::FpMulLat)) begin : g_latency_check
    $error("dgs_fp32_mul: pipeline depth differs from the package latency");
  end

endmodule
