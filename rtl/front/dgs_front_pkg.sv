// Constants and exact sign and power-of-two helpers of the front end.
package dgs_front_pkg;

  import dgs_pkg::*;

  function automatic int unsigned max2(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // PROJECTION SCHEDULE, clocks after the input register
  localparam int unsigned ProjXyzLat = FpMulLat + 3 * FpAddLat;
  localparam int unsigned ProjIzLat = ProjXyzLat + FpRcpLat;
  localparam int unsigned ProjMeanLat = ProjIzLat + FpMulLat + FpMaddLat;
  localparam int unsigned ProjJacobianLat = ProjIzLat + 3 * FpMulLat + FpAddLat;
  localparam int unsigned ProjWorldLat = 1 + 4 * FpMulLat + 4 * FpAddLat + FpRsqrtLat;
  localparam int unsigned ProjPlaneLat = FpMulLat + 3 * FpAddLat + 1;
  localparam int unsigned ProjMergeLat = max2(ProjJacobianLat, ProjWorldLat);

  // COVARIANCE SCHEDULE, clocks after the merge
  localparam int unsigned CovNLat = FpMulLat + 2 * FpAddLat;
  localparam int unsigned CovSigmaLat = CovNLat + FpMulLat + 2 * FpAddLat;
  localparam int unsigned CovMinorLat = CovNLat + FpMulLat + FpAddLat;
  localparam int unsigned CovMinorSqLat = CovMinorLat + FpMulLat + 2 * FpAddLat;
  localparam int unsigned CovDiagLat = CovSigmaLat + FpAddLat;
  localparam int unsigned CovDilTermLat = CovDiagLat + FpMaddLat;
  localparam int unsigned CovDetInLat = max2(CovDilTermLat, CovMinorSqLat);
  localparam int unsigned CovDetLat = CovDetInLat + FpAddLat;
  localparam int unsigned CovELat = CovDiagLat + FpRcpLat;
  localparam int unsigned CovRLat = CovELat + FpMulLat;
  localparam int unsigned CovALat = CovDetLat + FpRcpLat + FpMulLat;
  localparam int unsigned CovTraceLat = CovDiagLat + FpAddLat;
  localparam int unsigned CovDiscLat = CovDiagLat + FpMulLat + FpAddLat;
  localparam int unsigned CovRootLat = CovDiscLat + 2 + FpSqrtLat;
  localparam int unsigned CovLambdaLat = max2(CovRootLat, CovTraceLat) + FpAddLat;
  localparam int unsigned CovRadiusLat = CovLambdaLat + FpSqrtLat + FpMulLat + 1;

  // Offscreen flags follow the radius by a sum register, a conversion and a compare register
  localparam int unsigned ProjRadiusLat = ProjMergeLat + CovRadiusLat;
  localparam int unsigned ProjLat = ProjRadiusLat + 1 + FpCvtLat + 1;

  // SH SCHEDULE, clocks after the input register
  localparam int unsigned ShDirLat = 3 * FpAddLat + 2 * FpMulLat + FpRsqrtLat;
  localparam int unsigned ShBasis1Lat = FpMulLat;
  localparam int unsigned ShBasis2Lat = 2 * FpMulLat + 2 * FpAddLat;
  localparam int unsigned ShBasis3Lat = max2(ShBasis2Lat, 2 * FpMulLat + FpAddLat + FpMaddLat);

  // JOB FIELDS HELD BY PROJECTION
  typedef struct packed {
    fp32_t [11:0] view_matrix;
    fp32_t        fx;
    fp32_t        fy;
    fp32_t        cx;
    fp32_t        cy;
  } proj_view_t;

  typedef struct packed {
    proj_view_t [1:0]            view;
    logic [CullPlanes-1:0]       plane_en;
    fp32_t [CullPlanes-1:0][3:0] planes;
    logic [ViewDimW-1:0]         width;
    logic [ViewDimW-1:0]         height;
    fp32_t                       dilation;
    fp32_t                       k_sigma;
    fp32_t                       near_plane;
    fp32_t                       alpha_min;
    fp32_t                       guard_band;
  } proj_job_t;

  // BINARY32 CONSTANTS
  localparam fp32_t FpZero = 32'h0000_0000;
  localparam fp32_t FpOne = 32'h3F80_0000;
  localparam fp32_t FpHalf = 32'h3F00_0000;
  localparam fp32_t FpTenth = 32'h3DCC_CCCD;
  localparam fp32_t FpThree = 32'h4040_0000;
  localparam fp32_t FpMinusThree = 32'hC040_0000;

  // SH BASIS CONSTANTS, rounded to nearest
  localparam fp32_t ShC0 = 32'h3E90_6EBB;
  localparam fp32_t ShC1 = 32'h3EFA_2A1C;
  localparam fp32_t ShC2[5] = '{
      32'h3F8B_D8A1,
      32'hBF8B_D8A1,
      32'h3EA1_7B01,
      32'hBF8B_D8A1,
      32'h3F0B_D8A1
  };
  localparam fp32_t ShC3[7] = '{
      32'hBF17_0D19,
      32'h4038_FFC7,
      32'hBEEA_01E8,
      32'h3EBF_10F8,
      32'hBEEA_01E8,
      32'h3FB8_FFC7,
      32'hBF17_0D19
  };

  function automatic fp32_t fp_neg(fp32_t a);
    return {~a[31], a[30:0]};
  endfunction

  // Exact scaling by 2^k with the operators' flush and overflow rules
  function automatic fp32_t fp_scale(fp32_t a, int k);
    int exponent;
    exponent = int'(a[30:23]);
    if (exponent == 0) begin
      return {a[31], 31'd0};
    end
    if (exponent == 255) begin
      return a;
    end
    exponent = exponent + k;
    if (exponent >= 255) begin
      return {a[31], 8'hFF, 23'd0};
    end
    if (exponent <= 0) begin
      return {a[31], 31'd0};
    end
    return {a[31], 8'(exponent), a[22:0]};
  endfunction

  function automatic logic fp_is_nan(logic [30:0] magnitude);
    return (magnitude[30:23] == 8'hFF) && (magnitude[22:0] != '0);
  endfunction

  // Strictly below zero, so -0 and NaN are not
  function automatic logic fp_is_negative(fp32_t a);
    return a[31] && (a[30:23] != 8'd0) && !fp_is_nan(a[30:0]);
  endfunction

  // Strictly above zero and finite, from the sign and exponent
  function automatic logic fp_is_positive_finite(logic [8:0] sign_exponent);
    return !sign_exponent[8] && (sign_exponent[7:0] != 8'd0) && (sign_exponent[7:0] != 8'hFF);
  endfunction

endpackage
