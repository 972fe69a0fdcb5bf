// World-space part of projection: rotation times scale and the cull-plane tests.
`include "dgs_assert.svh"

module dgs_project_world
  import dgs_pkg::*;
  import dgs_front_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic  [CullPlanes-1:0]      plane_en_i,
    input  fp32_t [CullPlanes-1:0][3:0] planes_i,
    input  fp32_t [           2:0]      pos_i,
    input  fp32_t [           2:0]      scale_i,
    input  fp32_t [           3:0]      rot_i,        // w, x, y, z
    output fp32_t [           2:0][2:0] rs_o,         // R times diag(scale), at ProjWorldLat
    output logic                        plane_cull_o  // at ProjPlaneLat
);

  localparam int unsigned NormLat = 1 + 2 * FpMulLat + 2 * FpAddLat + FpRsqrtLat;
  localparam int unsigned RotLat = NormLat + FpMulLat + 2 * FpAddLat;

  // QUATERNION PRESCALE
  // The quaternion is scaled by a power of two that brings its largest component to [1, 2),
  // so that no square underflows or overflows. Normalization does not see the scale.
  fp32_t [3:0] rot_q;
  logic  [7:0] exp_max;

  always_comb begin
    exp_max = rot_i[0][30:23];
    for (int i = 1; i < 4; i++) begin
      if (rot_i[i][30:23] > exp_max) begin
        exp_max = rot_i[i][30:23];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 4; i++) begin
      rot_q[i] <= fp_scale(rot_i[i], 127 - int'(exp_max));
    end
  end

  // QUATERNION LENGTH
  fp32_t [3:0] square;
  fp32_t [1:0] pair;
  fp32_t length_sq, inv_length;

  for (genvar i = 0; i < 4; i++) begin : g_square
    dgs_fp32_mul u_square (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (rot_q[i]),
        .b_i   (rot_q[i]),
        .y_o   (square[i])
    );
  end

  for (genvar i = 0; i < 2; i++) begin : g_pair
    dgs_fp32_add u_pair (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (square[2*i]),
        .b_i   (square[2*i+1]),
        .y_o   (pair[i])
    );
  end

  dgs_fp32_add u_length (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (pair[0]),
      .b_i   (pair[1]),
      .y_o   (length_sq)
  );

  dgs_fp32_rsqrt u_rsqrt (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (length_sq),
      .y_o   (inv_length)
  );

  // NORMALIZE
  fp32_t [3:0] rot_delayed, unit;

  dgs_delay #(
      .Width(128),
      .Depth(FpMulLat + 2 * FpAddLat + FpRsqrtLat)
  ) u_rot_delay (
      .clk_i(clk_i),
      .d_i  (rot_q),
      .q_o  (rot_delayed)
  );

  for (genvar i = 0; i < 4; i++) begin : g_unit
    dgs_fp32_mul u_unit (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (rot_delayed[i]),
        .b_i   (inv_length),
        .y_o   (unit[i])
    );
  end

  // ROTATION PRODUCTS
  // Products take one operand doubled, which is exact, so they are 2xx, 2xy and so on.
  localparam int unsigned W = 0;
  localparam int unsigned X = 1;
  localparam int unsigned Y = 2;
  localparam int unsigned Z = 3;
  localparam int unsigned NumProducts = 9;
  localparam int unsigned Xx = 0;
  localparam int unsigned Yy = 1;
  localparam int unsigned Zz = 2;
  localparam int unsigned Xy = 3;
  localparam int unsigned Xz = 4;
  localparam int unsigned Yz = 5;
  localparam int unsigned Wx = 6;
  localparam int unsigned Wy = 7;
  localparam int unsigned Wz = 8;

  fp32_t [NumProducts-1:0] product_a, product_b, product;

  always_comb begin
    product_a[Xx] = fp_scale(unit[X], 1);
    product_b[Xx] = unit[X];
    product_a[Yy] = fp_scale(unit[Y], 1);
    product_b[Yy] = unit[Y];
    product_a[Zz] = fp_scale(unit[Z], 1);
    product_b[Zz] = unit[Z];
    product_a[Xy] = fp_scale(unit[X], 1);
    product_b[Xy] = unit[Y];
    product_a[Xz] = fp_scale(unit[X], 1);
    product_b[Xz] = unit[Z];
    product_a[Yz] = fp_scale(unit[Y], 1);
    product_b[Yz] = unit[Z];
    product_a[Wx] = fp_scale(unit[W], 1);
    product_b[Wx] = unit[X];
    product_a[Wy] = fp_scale(unit[W], 1);
    product_b[Wy] = unit[Y];
    product_a[Wz] = fp_scale(unit[W], 1);
    product_b[Wz] = unit[Z];
  end

  for (genvar i = 0; i < NumProducts; i++) begin : g_product
    dgs_fp32_mul u_product (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (product_a[i]),
        .b_i   (product_b[i]),
        .y_o   (product[i])
    );
  end

  // ROTATION MATRIX
  // Diagonal entries are 1 - (sum), off-diagonal ones a sum or difference of two products.
  fp32_t [2:0][2:0] sum_a, sum_b, sum, rot;

  always_comb begin
    sum_a[0][0] = product[Yy];
    sum_b[0][0] = product[Zz];
    sum_a[1][1] = product[Xx];
    sum_b[1][1] = product[Zz];
    sum_a[2][2] = product[Xx];
    sum_b[2][2] = product[Yy];
    sum_a[0][1] = product[Xy];
    sum_b[0][1] = fp_neg(product[Wz]);
    sum_a[0][2] = product[Xz];
    sum_b[0][2] = product[Wy];
    sum_a[1][0] = product[Xy];
    sum_b[1][0] = product[Wz];
    sum_a[1][2] = product[Yz];
    sum_b[1][2] = fp_neg(product[Wx]);
    sum_a[2][0] = product[Xz];
    sum_b[2][0] = fp_neg(product[Wy]);
    sum_a[2][1] = product[Yz];
    sum_b[2][1] = product[Wx];
  end

  for (genvar r = 0; r < 3; r++) begin : g_rot_row
    for (genvar c = 0; c < 3; c++) begin : g_rot_col
      dgs_fp32_add u_sum (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (sum_a[r][c]),
          .b_i   (sum_b[r][c]),
          .y_o   (sum[r][c])
      );

      if (r == c) begin : g_diag
        dgs_fp32_add u_one_minus (
            .clk_i (clk_i),
            .rst_ni(rst_ni),
            .a_i   (FpOne),
            .b_i   (fp_neg(sum[r][c])),
            .y_o   (rot[r][c])
        );
      end else begin : g_off
        dgs_delay #(
            .Width(32),
            .Depth(FpAddLat)
        ) u_off_delay (
            .clk_i(clk_i),
            .d_i  (sum[r][c]),
            .q_o  (rot[r][c])
        );
      end
    end
  end

  // SCALE COLUMNS
  fp32_t [2:0] scale_delayed;

  dgs_delay #(
      .Width(96),
      .Depth(RotLat)
  ) u_scale_delay (
      .clk_i(clk_i),
      .d_i  (scale_i),
      .q_o  (scale_delayed)
  );

  for (genvar r = 0; r < 3; r++) begin : g_rs_row
    for (genvar c = 0; c < 3; c++) begin : g_rs_col
      dgs_fp32_mul u_rs (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (rot[r][c]),
          .b_i   (scale_delayed[c]),
          .y_o   (rs_o[r][c])
      );
    end
  end

  // CULL PLANES
  // Each plane is ((nx*px + ny*py) + nz*pz) + d, culling when strictly negative.
  fp32_t [CullPlanes-1:0][2:0] plane_product;
  fp32_t [CullPlanes-1:0] plane_pair, plane_last, plane_triple, plane_value;
  logic [CullPlanes-1:0] plane_enable;
  logic plane_cull_q;

  for (genvar p = 0; p < CullPlanes; p++) begin : g_plane
    for (genvar c = 0; c < 3; c++) begin : g_coef
      dgs_fp32_mul u_mul (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (planes_i[p][c]),
          .b_i   (pos_i[c]),
          .y_o   (plane_product[p][c])
      );
    end

    dgs_fp32_add u_pair (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (plane_product[p][0]),
        .b_i   (plane_product[p][1]),
        .y_o   (plane_pair[p])
    );

    dgs_delay #(
        .Width(32),
        .Depth(FpAddLat)
    ) u_last_delay (
        .clk_i(clk_i),
        .d_i  (plane_product[p][2]),
        .q_o  (plane_last[p])
    );

    dgs_fp32_add u_triple (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (plane_pair[p]),
        .b_i   (plane_last[p]),
        .y_o   (plane_triple[p])
    );

    dgs_fp32_add u_offset (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (plane_triple[p]),
        .b_i   (planes_i[p][3]),
        .y_o   (plane_value[p])
    );

    assign plane_enable[p] = plane_en_i[p] && fp_is_negative(plane_value[p]);
  end

  always_ff @(posedge clk_i) begin
    plane_cull_q <= |plane_enable;
  end

  assign plane_cull_o = plane_cull_q;

endmodule
