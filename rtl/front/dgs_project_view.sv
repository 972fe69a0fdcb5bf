// View-space position, mean and Jacobian-times-view rows of one Gaussian-view.
`include "dgs_assert.svh"

module dgs_project_view
  import dgs_pkg::*;
  import dgs_front_pkg::*;
#(
    parameter int unsigned JwLat = 0  // clocks from pos_i to jw_o, checked below
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  proj_view_t [1:0]      view_params_i,
    input  logic                  view_i,
    input  fp32_t      [2:0]      pos_i,
    output fp32_t                 z_o,            // at ProjXyzLat
    output fp32_t                 u_o,            // at ProjMeanLat
    output fp32_t                 v_o,
    output fp32_t      [1:0][2:0] jw_o            // J times W, at JwLat
);

  localparam int unsigned IzToMean = FpMulLat;
  localparam int unsigned IzToRows = 2 * FpMulLat;

  // VIEW SELECT PER STEP
  logic view_offset, view_iz, view_mean, view_rows;

  dgs_delay #(
      .Width(1),
      .Depth(FpMulLat + 2 * FpAddLat)
  ) u_view_offset (
      .clk_i(clk_i),
      .d_i  (view_i),
      .q_o  (view_offset)
  );

  dgs_delay #(
      .Width(1),
      .Depth(ProjIzLat - FpMulLat - 2 * FpAddLat)
  ) u_view_iz (
      .clk_i(clk_i),
      .d_i  (view_offset),
      .q_o  (view_iz)
  );

  dgs_delay #(
      .Width(1),
      .Depth(IzToMean)
  ) u_view_mean (
      .clk_i(clk_i),
      .d_i  (view_iz),
      .q_o  (view_mean)
  );

  dgs_delay #(
      .Width(1),
      .Depth(IzToRows - IzToMean)
  ) u_view_rows (
      .clk_i(clk_i),
      .d_i  (view_mean),
      .q_o  (view_rows)
  );

  // VIEW-SPACE POSITION
  // Each row is ((m0*px + m1*py) + m2*pz) + m3 in this exact order, because z is the key.
  fp32_t [2:0][2:0] row_product;
  fp32_t [2:0] pair_sum, last_product, triple_sum, xyz;

  for (genvar r = 0; r < 3; r++) begin : g_row
    for (genvar c = 0; c < 3; c++) begin : g_col
      dgs_fp32_mul u_mul (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (view_params_i[view_i].view_matrix[4*r+c]),
          .b_i   (pos_i[c]),
          .y_o   (row_product[r][c])
      );
    end

    dgs_fp32_add u_pair (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (row_product[r][0]),
        .b_i   (row_product[r][1]),
        .y_o   (pair_sum[r])
    );

    dgs_delay #(
        .Width(32),
        .Depth(FpAddLat)
    ) u_last_delay (
        .clk_i(clk_i),
        .d_i  (row_product[r][2]),
        .q_o  (last_product[r])
    );

    dgs_fp32_add u_triple (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (pair_sum[r]),
        .b_i   (last_product[r]),
        .y_o   (triple_sum[r])
    );

    dgs_fp32_add u_offset (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (triple_sum[r]),
        .b_i   (view_params_i[view_offset].view_matrix[4*r+3]),
        .y_o   (xyz[r])
    );
  end

  assign z_o = xyz[2];

  // INVERSE DEPTH
  fp32_t inv_z;

  dgs_fp32_rcp u_rcp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (xyz[2]),
      .y_o   (inv_z)
  );

  fp32_t [1:0] xy_iz, xy_mean;

  for (genvar a = 0; a < 2; a++) begin : g_xy_delay
    dgs_delay #(
        .Width(32),
        .Depth(FpRcpLat)
    ) u_to_iz (
        .clk_i(clk_i),
        .d_i  (xyz[a]),
        .q_o  (xy_iz[a])
    );

    dgs_delay #(
        .Width(32),
        .Depth(IzToMean)
    ) u_to_mean (
        .clk_i(clk_i),
        .d_i  (xy_iz[a]),
        .q_o  (xy_mean[a])
    );
  end

  // JACOBIAN
  // j_diag = f/z and j_cross = f*x/z^2, the last column being -j_cross.
  fp32_t [1:0] focal, j_diag, scaled_xy, j_cross, j_diag_rows;

  assign focal[0] = view_params_i[view_iz].fx;
  assign focal[1] = view_params_i[view_iz].fy;

  for (genvar a = 0; a < 2; a++) begin : g_jacobian
    dgs_fp32_mul u_diag (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (focal[a]),
        .b_i   (inv_z),
        .y_o   (j_diag[a])
    );

    dgs_fp32_mul u_scaled (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (xy_iz[a]),
        .b_i   (inv_z),
        .y_o   (scaled_xy[a])
    );

    dgs_fp32_mul u_cross (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (j_diag[a]),
        .b_i   (scaled_xy[a]),
        .y_o   (j_cross[a])
    );

    dgs_delay #(
        .Width(32),
        .Depth(IzToRows - IzToMean)
    ) u_diag_delay (
        .clk_i(clk_i),
        .d_i  (j_diag[a]),
        .q_o  (j_diag_rows[a])
    );
  end

  // MEAN
  dgs_fp32_madd u_mean_u (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (j_diag[0]),
      .b_i   (xy_mean[0]),
      .c_i   (view_params_i[view_mean].cx),
      .y_o   (u_o)
  );

  dgs_fp32_madd u_mean_v (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (j_diag[1]),
      .b_i   (xy_mean[1]),
      .c_i   (view_params_i[view_mean].cy),
      .y_o   (v_o)
  );

  // J TIMES W
  // Row a of J*W is j_diag[a]*W[a][c] - j_cross[a]*W[2][c]. The twelve products take split
  // stages, because one view select register drives the operand selects of all of them, so the
  // rows leave a clock after ProjJacobianLat.
  fp32_t [1:0][2:0] diag_term, cross_term;

  for (genvar a = 0; a < 2; a++) begin : g_jw_row
    for (genvar c = 0; c < 3; c++) begin : g_jw_col
      dgs_fp32_mul #(
          .SplitStage(1'b1)
      ) u_diag_term (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (j_diag_rows[a]),
          .b_i   (view_params_i[view_rows].view_matrix[4*a+c]),
          .y_o   (diag_term[a][c])
      );

      dgs_fp32_mul #(
          .SplitStage(1'b1)
      ) u_cross_term (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (j_cross[a]),
          .b_i   (view_params_i[view_rows].view_matrix[8+c]),
          .y_o   (cross_term[a][c])
      );

      dgs_fp32_add u_jw (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (diag_term[a][c]),
          .b_i   (fp_neg(cross_term[a][c])),
          .y_o   (jw_o[a][c])
      );
    end
  end

  if (JwLat != ProjJacobianLat + FpMulSplitLat - FpMulLat) begin : g_latency_check
    $error("dgs_project_view: JwLat differs from the latency of J times W");
  end

endmodule
