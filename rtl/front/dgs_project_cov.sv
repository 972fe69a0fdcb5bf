// Screen-space covariance, determinant, factored conic and eigenvalue radius.
`include "dgs_assert.svh"

module dgs_project_cov
  import dgs_pkg::*;
  import dgs_front_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  fp32_t [        1:0][2:0] jw_i,           // J times W
    input  fp32_t [        2:0][2:0] rs_i,           // R times diag(scale)
    input  fp32_t                    dilation_i,
    input  fp32_t                    dilation_sq_i,
    input  fp32_t                    k_sigma_i,
    output fp32_t                    det_o,          // at CovDetLat
    output fp32_t                    conic_a_o,      // at CovALat
    output fp32_t                    conic_r_o,      // at CovRLat
    output fp32_t                    conic_e_o,      // at CovELat
    output logic  [RadiusW-1:0]      radius_o        // at CovRadiusLat
);

  // Sigma_2 = N N^T with N = (J W)(R S), so the determinant is the sum of the squared 2x2
  // minors of N and never comes from a difference of two large products. The dilation
  // then adds d*(Sxx + Syy) + d^2, all terms being non-negative.

  // N = JW * RS
  fp32_t [1:0][2:0][2:0] n_product;
  fp32_t [1:0][2:0] n_pair, n_last, n;

  for (genvar a = 0; a < 2; a++) begin : g_n_row
    for (genvar c = 0; c < 3; c++) begin : g_n_col
      for (genvar i = 0; i < 3; i++) begin : g_term
        dgs_fp32_mul u_mul (
            .clk_i (clk_i),
            .rst_ni(rst_ni),
            .a_i   (jw_i[a][i]),
            .b_i   (rs_i[i][c]),
            .y_o   (n_product[a][c][i])
        );
      end

      dgs_fp32_add u_pair (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (n_product[a][c][0]),
          .b_i   (n_product[a][c][1]),
          .y_o   (n_pair[a][c])
      );

      dgs_delay #(
          .Width(32),
          .Depth(FpAddLat)
      ) u_last_delay (
          .clk_i(clk_i),
          .d_i  (n_product[a][c][2]),
          .q_o  (n_last[a][c])
      );

      dgs_fp32_add u_sum (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (n_pair[a][c]),
          .b_i   (n_last[a][c]),
          .y_o   (n[a][c])
      );
    end
  end

  // SIGMA_2 WITHOUT DILATION: xx, yy, xy
  localparam int unsigned Sxx = 0;
  localparam int unsigned Syy = 1;
  localparam int unsigned Sxy = 2;

  fp32_t [2:0][2:0] s_product;
  fp32_t [2:0] s_pair, s_last, sigma;

  for (genvar e = 0; e < 3; e++) begin : g_sigma
    localparam int unsigned RowA = (e == Syy) ? 1 : 0;
    localparam int unsigned RowB = (e == Sxx) ? 0 : 1;

    for (genvar c = 0; c < 3; c++) begin : g_term
      dgs_fp32_mul u_mul (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (n[RowA][c]),
          .b_i   (n[RowB][c]),
          .y_o   (s_product[e][c])
      );
    end

    dgs_fp32_add u_pair (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (s_product[e][0]),
        .b_i   (s_product[e][1]),
        .y_o   (s_pair[e])
    );

    dgs_delay #(
        .Width(32),
        .Depth(FpAddLat)
    ) u_last_delay (
        .clk_i(clk_i),
        .d_i  (s_product[e][2]),
        .q_o  (s_last[e])
    );

    dgs_fp32_add u_sum (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (s_pair[e]),
        .b_i   (s_last[e]),
        .y_o   (sigma[e])
    );
  end

  // MINORS OF N, columns (0,1), (0,2), (1,2)
  fp32_t [2:0] minor_pos, minor_neg, minor, minor_sq;
  fp32_t minor_last;
  fp32_t minor_pair, minor_sum;

  for (genvar m = 0; m < 3; m++) begin : g_minor
    localparam int unsigned ColA = (m == 2) ? 1 : 0;
    localparam int unsigned ColB = (m == 0) ? 1 : 2;

    dgs_fp32_mul u_pos (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (n[0][ColA]),
        .b_i   (n[1][ColB]),
        .y_o   (minor_pos[m])
    );

    dgs_fp32_mul u_neg (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (n[0][ColB]),
        .b_i   (n[1][ColA]),
        .y_o   (minor_neg[m])
    );

    dgs_fp32_add u_diff (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (minor_pos[m]),
        .b_i   (fp_neg(minor_neg[m])),
        .y_o   (minor[m])
    );

    dgs_fp32_mul u_square (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (minor[m]),
        .b_i   (minor[m]),
        .y_o   (minor_sq[m])
    );
  end

  dgs_fp32_add u_minor_pair (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (minor_sq[0]),
      .b_i   (minor_sq[1]),
      .y_o   (minor_pair)
  );

  dgs_delay #(
      .Width(32),
      .Depth(FpAddLat)
  ) u_minor_last (
      .clk_i(clk_i),
      .d_i  (minor_sq[2]),
      .q_o  (minor_last)
  );

  dgs_fp32_add u_minor_sum (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (minor_pair),
      .b_i   (minor_last),
      .y_o   (minor_sum)
  );

  // DILATED DIAGONAL, TRACE AND HALF DIFFERENCE
  fp32_t diag_xx, diag_yy, trace_raw, diff_raw;

  dgs_fp32_add u_diag_xx (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (sigma[Sxx]),
      .b_i   (dilation_i),
      .y_o   (diag_xx)
  );

  dgs_fp32_add u_diag_yy (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (sigma[Syy]),
      .b_i   (dilation_i),
      .y_o   (diag_yy)
  );

  dgs_fp32_add u_trace_raw (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (sigma[Sxx]),
      .b_i   (sigma[Syy]),
      .y_o   (trace_raw)
  );

  dgs_fp32_add u_diff_raw (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (sigma[Sxx]),
      .b_i   (fp_neg(sigma[Syy])),
      .y_o   (diff_raw)
  );

  // DETERMINANT
  fp32_t dilation_term, minor_aligned, dilation_aligned;

  dgs_fp32_madd u_dilation_term (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (dilation_i),
      .b_i   (trace_raw),
      .c_i   (dilation_sq_i),
      .y_o   (dilation_term)
  );

  dgs_delay #(
      .Width(32),
      .Depth(CovDetInLat - CovMinorSqLat)
  ) u_minor_align (
      .clk_i(clk_i),
      .d_i  (minor_sum),
      .q_o  (minor_aligned)
  );

  dgs_delay #(
      .Width(32),
      .Depth(CovDetInLat - CovDilTermLat)
  ) u_dilation_align (
      .clk_i(clk_i),
      .d_i  (dilation_term),
      .q_o  (dilation_aligned)
  );

  dgs_fp32_add u_det (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (minor_aligned),
      .b_i   (dilation_aligned),
      .y_o   (det_o)
  );

  // CONIC: e = 1/Syy, r = -Sxy*e, a = Syy/D
  fp32_t sxy_at_e, inv_det, syy_at_a, r_product;

  dgs_fp32_rcp u_rcp_yy (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (diag_yy),
      .y_o   (conic_e_o)
  );

  dgs_delay #(
      .Width(32),
      .Depth(CovELat - CovSigmaLat)
  ) u_sxy_to_e (
      .clk_i(clk_i),
      .d_i  (sigma[Sxy]),
      .q_o  (sxy_at_e)
  );

  dgs_fp32_mul u_conic_r (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (sxy_at_e),
      .b_i   (conic_e_o),
      .y_o   (r_product)
  );

  assign conic_r_o = fp_neg(r_product);

  dgs_fp32_rcp u_rcp_det (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (det_o),
      .y_o   (inv_det)
  );

  dgs_delay #(
      .Width(32),
      .Depth(CovDetLat + FpRcpLat - CovDiagLat)
  ) u_syy_to_a (
      .clk_i(clk_i),
      .d_i  (diag_yy),
      .q_o  (syy_at_a)
  );

  dgs_fp32_mul u_conic_a (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (syy_at_a),
      .b_i   (inv_det),
      .y_o   (conic_a_o)
  );

  // EIGENVALUE RADIUS
  // lambda = m + sqrt(max(0.1, h^2 + Sxy^2)) with m the mean and h the half difference of
  // the diagonal, which equals m^2 - D without its cancellation.
  fp32_t trace, half_diff, sxy_at_diff, half_diff_sq, sxy_sq, disc, root, mean_at_root;
  fp32_t lambda, root_lambda, radius_real;
  fp32_t disc_q, disc_floor_q;
  logic disc_low_q;
  logic disc_lt, disc_unordered, disc_eq;
  logic unused_disc_flags;

  dgs_fp32_add u_trace (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (diag_xx),
      .b_i   (diag_yy),
      .y_o   (trace)
  );

  assign half_diff = fp_scale(diff_raw, -1);

  dgs_delay #(
      .Width(32),
      .Depth(FpAddLat)
  ) u_sxy_to_diff (
      .clk_i(clk_i),
      .d_i  (sigma[Sxy]),
      .q_o  (sxy_at_diff)
  );

  dgs_fp32_mul u_half_diff_sq (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (half_diff),
      .b_i   (half_diff),
      .y_o   (half_diff_sq)
  );

  dgs_fp32_mul u_sxy_sq (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (sxy_at_diff),
      .b_i   (sxy_at_diff),
      .y_o   (sxy_sq)
  );

  dgs_fp32_add u_disc (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (half_diff_sq),
      .b_i   (sxy_sq),
      .y_o   (disc)
  );

  dgs_fp32_cmp u_disc_cmp (
      .a_i        (disc),
      .b_i        (FpTenth),
      .lt_o       (disc_lt),
      .eq_o       (disc_eq),
      .unordered_o(disc_unordered)
  );

  assign unused_disc_flags = disc_eq ^ disc_unordered;

  // Compare, floor and root each start from a register, because the root's seed table and
  // first product take most of a clock.
  always_ff @(posedge clk_i) begin
    disc_q       <= disc;
    disc_low_q   <= disc_lt;
    disc_floor_q <= disc_low_q ? FpTenth : disc_q;
  end

  dgs_fp32_sqrt u_root (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (disc_floor_q),
      .y_o   (root)
  );

  dgs_delay #(
      .Width(32),
      .Depth(CovLambdaLat - FpAddLat - CovTraceLat)
  ) u_mean_align (
      .clk_i(clk_i),
      .d_i  (fp_scale(trace, -1)),
      .q_o  (mean_at_root)
  );

  fp32_t root_aligned;

  dgs_delay #(
      .Width(32),
      .Depth(CovLambdaLat - FpAddLat - CovRootLat)
  ) u_root_align (
      .clk_i(clk_i),
      .d_i  (root),
      .q_o  (root_aligned)
  );

  dgs_fp32_add u_lambda (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (mean_at_root),
      .b_i   (root_aligned),
      .y_o   (lambda)
  );

  dgs_fp32_sqrt u_root_lambda (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (lambda),
      .y_o   (root_lambda)
  );

  dgs_fp32_mul u_radius_real (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (k_sigma_i),
      .b_i   (root_lambda),
      .y_o   (radius_real)
  );

  // CEILING, SATURATED
  localparam int unsigned RadiusMax = (1 << RadiusW) - 1;
  localparam int unsigned ExpBias = 127;
  logic [RadiusW-1:0] radius_d, radius_q;
  logic [23:0] significand;
  logic [23:0] int_part, frac_mask;
  int unsigned shift;

  always_comb begin
    significand = {1'b1, radius_real[22:0]};
    shift = 0;
    int_part = '0;
    frac_mask = '0;
    radius_d = RadiusW'(RadiusMax);
    if (radius_real[31] || (radius_real[30:23] == 8'd0)) begin
      radius_d = '0;
    end else if (radius_real[30:23] < 8'(ExpBias)) begin
      radius_d = RadiusW'(1);
    end else if (radius_real[30:23] < 8'(ExpBias + RadiusW)) begin
      shift = 23 - (int'(radius_real[30:23]) - ExpBias);
      int_part = significand >> shift;
      frac_mask = ~(24'hFF_FFFF << shift);
      if ((significand & frac_mask) != '0) begin
        int_part = int_part + 24'd1;
      end
      if (int_part < 24'(RadiusMax)) begin
        radius_d = RadiusW'(int_part);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    radius_q <= radius_d;
  end

  assign radius_o = radius_q;

  // ASSERTIONS
  // Values of one sign order as integers, and the floor passes only NaN and values of at least
  // 0.1.
  `DGS_ASSERT(DiscLowHeld, $isunknown(disc_q) || (disc_low_q == (!fp_is_nan(disc_q[30:0]
              ) && (disc_q[31] || (disc_q[30:0] < FpTenth[30:0])))), clk_i, rst_ni)
  `DGS_ASSERT(DiscFloored, $isunknown(disc_floor_q) || fp_is_nan(disc_floor_q[30:0]
              ) || (!disc_floor_q[31] && (disc_floor_q[30:0] >= FpTenth[30:0])), clk_i, rst_ni)

endmodule
