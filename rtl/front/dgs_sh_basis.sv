// View direction and real SH basis functions of degree 1 to ShDegreeMax.
`include "dgs_assert.svh"

module dgs_sh_basis
  import dgs_pkg::*;
  import dgs_front_pkg::*;
#(
    parameter int unsigned ShDegreeMax = 3,
    parameter int unsigned OutLat = 0,  // clocks from pos_i to basis_o, checked below
    localparam int unsigned NumBasis = (ShDegreeMax + 1) * (ShDegreeMax + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  fp32_t [         2:0] pos_i,
    input  fp32_t [         2:0] offset_i,  // W^T t of the item's view, so p - c = p + offset
    output fp32_t [NumBasis-1:1] basis_o    // at ShDirLat plus the basis latency
);

  // Every multiplier on the direction has a split stage, because at degree 3 each direction
  // register drives the first stages of six multipliers. This adds one clock to the package
  // schedule of every degree.
  localparam int unsigned DirMulLat = FpMulSplitLat;
  localparam int unsigned BasisLat = (DirMulLat - FpMulLat) + ((ShDegreeMax == 1) ? ShBasis1Lat :
      (ShDegreeMax == 2) ? ShBasis2Lat : ShBasis3Lat);

  // DIRECTION
  fp32_t [2:0] delta, delta_sq, delta_at_norm, dir;
  fp32_t pair_sq, last_sq, length_sq, inv_length;

  for (genvar i = 0; i < 3; i++) begin : g_delta
    dgs_fp32_add u_delta (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (pos_i[i]),
        .b_i   (offset_i[i]),
        .y_o   (delta[i])
    );

    dgs_fp32_mul u_square (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (delta[i]),
        .b_i   (delta[i]),
        .y_o   (delta_sq[i])
    );

    dgs_delay #(
        .Width(32),
        .Depth(FpMulLat + 2 * FpAddLat + FpRsqrtLat)
    ) u_delta_delay (
        .clk_i(clk_i),
        .d_i  (delta[i]),
        .q_o  (delta_at_norm[i])
    );

    dgs_fp32_mul u_dir (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (delta_at_norm[i]),
        .b_i   (inv_length),
        .y_o   (dir[i])
    );
  end

  dgs_fp32_add u_pair_sq (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (delta_sq[0]),
      .b_i   (delta_sq[1]),
      .y_o   (pair_sq)
  );

  dgs_delay #(
      .Width(32),
      .Depth(FpAddLat)
  ) u_last_sq (
      .clk_i(clk_i),
      .d_i  (delta_sq[2]),
      .q_o  (last_sq)
  );

  dgs_fp32_add u_length_sq (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (pair_sq),
      .b_i   (last_sq),
      .y_o   (length_sq)
  );

  dgs_fp32_rsqrt u_rsqrt (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (length_sq),
      .y_o   (inv_length)
  );

  localparam int unsigned X = 0;
  localparam int unsigned Y = 1;
  localparam int unsigned Z = 2;

  // DEGREE 1: -C1 y, C1 z, -C1 x
  fp32_t [3:1] first;

  dgs_fp32_mul #(
      .SplitStage(1'b1)
  ) u_basis1 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (fp_neg(ShC1)),
      .b_i   (dir[Y]),
      .y_o   (first[1])
  );

  dgs_fp32_mul #(
      .SplitStage(1'b1)
  ) u_basis2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (ShC1),
      .b_i   (dir[Z]),
      .y_o   (first[2])
  );

  dgs_fp32_mul #(
      .SplitStage(1'b1)
  ) u_basis3 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (fp_neg(ShC1)),
      .b_i   (dir[X]),
      .y_o   (first[3])
  );

  for (genvar k = 1; k < 4; k++) begin : g_first_align
    dgs_delay #(
        .Width(32),
        .Depth(BasisLat - DirMulLat)
    ) u_align (
        .clk_i(clk_i),
        .d_i  (first[k]),
        .q_o  (basis_o[k])
    );
  end

  if (ShDegreeMax >= 2) begin : g_degree2
    // SQUARES AND PRODUCTS
    fp32_t xx, yy, zz, xy, yz, xz;
    fp32_t diff_xy, sum_xy, zz2_at_sum;
    fp32_t u6;
    fp32_t [8:4] second;

    dgs_fp32_mul #(
        .SplitStage(1'b1)
    ) u_xx (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (dir[X]),
        .b_i   (dir[X]),
        .y_o   (xx)
    );

    dgs_fp32_mul #(
        .SplitStage(1'b1)
    ) u_yy (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (dir[Y]),
        .b_i   (dir[Y]),
        .y_o   (yy)
    );

    dgs_fp32_mul #(
        .SplitStage(1'b1)
    ) u_zz (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (dir[Z]),
        .b_i   (dir[Z]),
        .y_o   (zz)
    );

    dgs_fp32_mul #(
        .SplitStage(1'b1)
    ) u_xy (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (dir[X]),
        .b_i   (dir[Y]),
        .y_o   (xy)
    );

    dgs_fp32_mul #(
        .SplitStage(1'b1)
    ) u_yz (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (dir[Y]),
        .b_i   (dir[Z]),
        .y_o   (yz)
    );

    dgs_fp32_mul #(
        .SplitStage(1'b1)
    ) u_xz (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (dir[X]),
        .b_i   (dir[Z]),
        .y_o   (xz)
    );

    // xx - yy and xx + yy
    dgs_fp32_add u_diff_xy (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (xx),
        .b_i   (fp_neg(yy)),
        .y_o   (diff_xy)
    );

    dgs_fp32_add u_sum_xy (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (xx),
        .b_i   (yy),
        .y_o   (sum_xy)
    );

    dgs_delay #(
        .Width(32),
        .Depth(FpAddLat)
    ) u_zz2_delay (
        .clk_i(clk_i),
        .d_i  (fp_scale(zz, 1)),
        .q_o  (zz2_at_sum)
    );

    // 2zz - xx - yy
    dgs_fp32_add u_u6 (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (zz2_at_sum),
        .b_i   (fp_neg(sum_xy)),
        .y_o   (u6)
    );

    dgs_fp32_mul u_basis4 (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (ShC2[0]),
        .b_i   (xy),
        .y_o   (second[4])
    );

    dgs_fp32_mul u_basis5 (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (ShC2[1]),
        .b_i   (yz),
        .y_o   (second[5])
    );

    dgs_fp32_mul u_basis6 (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (ShC2[2]),
        .b_i   (u6),
        .y_o   (second[6])
    );

    dgs_fp32_mul u_basis7 (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (ShC2[3]),
        .b_i   (xz),
        .y_o   (second[7])
    );

    dgs_fp32_mul u_basis8 (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (ShC2[4]),
        .b_i   (diff_xy),
        .y_o   (second[8])
    );

    dgs_delay #(
        .Width(3 * 32),
        .Depth(BasisLat - DirMulLat - FpMulLat)
    ) u_align_457 (
        .clk_i(clk_i),
        .d_i  ({second[7], second[5], second[4]}),
        .q_o  ({basis_o[7], basis_o[5], basis_o[4]})
    );

    dgs_delay #(
        .Width(32),
        .Depth(BasisLat - DirMulLat - FpMulLat - 2 * FpAddLat)
    ) u_align_6 (
        .clk_i(clk_i),
        .d_i  (second[6]),
        .q_o  (basis_o[6])
    );

    dgs_delay #(
        .Width(32),
        .Depth(BasisLat - DirMulLat - FpMulLat - FpAddLat)
    ) u_align_8 (
        .clk_i(clk_i),
        .d_i  (second[8]),
        .q_o  (basis_o[8])
    );

    if (ShDegreeMax >= 3) begin : g_degree3
      // FACTORS: C3[i] times x, y or z
      fp32_t c9, c11, c12, c13, c14, c15, cxy, z_at_cxy;
      fp32_t u9, u11, u12, u15, zz4_at_sum;
      fp32_t c9_at_u, c11_at_u, c12_at_u, c13_at_u, c14_at_u, c15_at_u;
      fp32_t [15:9] third;

      dgs_fp32_mul #(
          .SplitStage(1'b1)
      ) u_c9 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (ShC3[0]),
          .b_i   (dir[Y]),
          .y_o   (c9)
      );

      dgs_fp32_mul #(
          .SplitStage(1'b1)
      ) u_c11 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (ShC3[2]),
          .b_i   (dir[Y]),
          .y_o   (c11)
      );

      dgs_fp32_mul #(
          .SplitStage(1'b1)
      ) u_c12 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (ShC3[3]),
          .b_i   (dir[Z]),
          .y_o   (c12)
      );

      dgs_fp32_mul #(
          .SplitStage(1'b1)
      ) u_c13 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (ShC3[4]),
          .b_i   (dir[X]),
          .y_o   (c13)
      );

      dgs_fp32_mul #(
          .SplitStage(1'b1)
      ) u_c14 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (ShC3[5]),
          .b_i   (dir[Z]),
          .y_o   (c14)
      );

      dgs_fp32_mul #(
          .SplitStage(1'b1)
      ) u_c15 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (ShC3[6]),
          .b_i   (dir[X]),
          .y_o   (c15)
      );

      dgs_fp32_mul u_cxy (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (ShC3[1]),
          .b_i   (xy),
          .y_o   (cxy)
      );

      dgs_delay #(
          .Width(32),
          .Depth(DirMulLat + FpMulLat)
      ) u_z_delay (
          .clk_i(clk_i),
          .d_i  (dir[Z]),
          .q_o  (z_at_cxy)
      );

      // 3xx - yy, 4zz - xx - yy, 2zz - 3(xx + yy), xx - 3yy
      dgs_fp32_madd u_u9 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (FpThree),
          .b_i   (xx),
          .c_i   (fp_neg(yy)),
          .y_o   (u9)
      );

      dgs_delay #(
          .Width(32),
          .Depth(FpAddLat)
      ) u_zz4_delay (
          .clk_i(clk_i),
          .d_i  (fp_scale(zz, 2)),
          .q_o  (zz4_at_sum)
      );

      dgs_fp32_add u_u11 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (zz4_at_sum),
          .b_i   (fp_neg(sum_xy)),
          .y_o   (u11)
      );

      dgs_fp32_madd u_u12 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (FpMinusThree),
          .b_i   (sum_xy),
          .c_i   (zz2_at_sum),
          .y_o   (u12)
      );

      dgs_fp32_madd u_u15 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (FpMinusThree),
          .b_i   (yy),
          .c_i   (xx),
          .y_o   (u15)
      );

      // FACTOR ALIGNMENT
      dgs_delay #(
          .Width(2 * 32),
          .Depth(FpMaddLat)
      ) u_c9_c15_align (
          .clk_i(clk_i),
          .d_i  ({c15, c9}),
          .q_o  ({c15_at_u, c9_at_u})
      );

      dgs_delay #(
          .Width(2 * 32),
          .Depth(2 * FpAddLat)
      ) u_c11_c13_align (
          .clk_i(clk_i),
          .d_i  ({c13, c11}),
          .q_o  ({c13_at_u, c11_at_u})
      );

      dgs_delay #(
          .Width(32),
          .Depth(FpAddLat + FpMaddLat)
      ) u_c12_align (
          .clk_i(clk_i),
          .d_i  (c12),
          .q_o  (c12_at_u)
      );

      dgs_delay #(
          .Width(32),
          .Depth(FpAddLat)
      ) u_c14_align (
          .clk_i(clk_i),
          .d_i  (c14),
          .q_o  (c14_at_u)
      );

      // BASIS 9 TO 15
      dgs_fp32_mul u_basis9 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (c9_at_u),
          .b_i   (u9),
          .y_o   (third[9])
      );

      dgs_fp32_mul u_basis10 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (cxy),
          .b_i   (z_at_cxy),
          .y_o   (third[10])
      );

      dgs_fp32_mul u_basis11 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (c11_at_u),
          .b_i   (u11),
          .y_o   (third[11])
      );

      dgs_fp32_mul u_basis12 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (c12_at_u),
          .b_i   (u12),
          .y_o   (third[12])
      );

      dgs_fp32_mul u_basis13 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (c13_at_u),
          .b_i   (u11),
          .y_o   (third[13])
      );

      dgs_fp32_mul u_basis14 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (c14_at_u),
          .b_i   (diff_xy),
          .y_o   (third[14])
      );

      dgs_fp32_mul u_basis15 (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (c15_at_u),
          .b_i   (u15),
          .y_o   (third[15])
      );

      dgs_delay #(
          .Width(2 * 32),
          .Depth(BasisLat - DirMulLat - FpMulLat - FpMaddLat)
      ) u_align_9_15 (
          .clk_i(clk_i),
          .d_i  ({third[15], third[9]}),
          .q_o  ({basis_o[15], basis_o[9]})
      );

      dgs_delay #(
          .Width(32),
          .Depth(BasisLat - DirMulLat - 2 * FpMulLat)
      ) u_align_10 (
          .clk_i(clk_i),
          .d_i  (third[10]),
          .q_o  (basis_o[10])
      );

      dgs_delay #(
          .Width(2 * 32),
          .Depth(BasisLat - DirMulLat - FpMulLat - 2 * FpAddLat)
      ) u_align_11_13 (
          .clk_i(clk_i),
          .d_i  ({third[13], third[11]}),
          .q_o  ({basis_o[13], basis_o[11]})
      );

      dgs_delay #(
          .Width(32),
          .Depth(BasisLat - DirMulLat - FpMulLat - FpAddLat - FpMaddLat)
      ) u_align_12 (
          .clk_i(clk_i),
          .d_i  (third[12]),
          .q_o  (basis_o[12])
      );

      dgs_delay #(
          .Width(32),
          .Depth(BasisLat - DirMulLat - FpMulLat - FpAddLat)
      ) u_align_14 (
          .clk_i(clk_i),
          .d_i  (third[14]),
          .q_o  (basis_o[14])
      );
    end
  end

  if (OutLat != ShDirLat + BasisLat) begin : g_latency_check
    $error("dgs_sh_basis: OutLat differs from the latency of the basis");
  end

endmodule
