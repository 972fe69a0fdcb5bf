// Binary32 and binary16 helpers and the float64 reference of the front end.
package tb_front_pkg;

  import dgs_pkg::*;

  // BINARY32 AND BINARY16 FROM AND TO REAL

  function automatic real f32_to_real(logic [31:0] bits);
    logic [63:0] d;
    int exponent;
    exponent = int'(bits[30:23]);
    if (exponent == 0) begin
      return bits[31] ? -0.0 : 0.0;
    end
    if (exponent == 255) begin
      d = {bits[31], 11'h7FF, (bits[22:0] != 0) ? 52'h8_0000_0000_0000 : 52'd0};
      return $bitstoreal(d);
    end
    d = {bits[31], 11'(exponent - 127 + 1023), bits[22:0], 29'd0};
    return $bitstoreal(d);
  endfunction

  // Round to nearest even, flush results below 2^-126 to zero, overflow to infinity
  function automatic logic [31:0] real_to_f32(real value);
    logic [63:0] d;
    logic sign;
    int exponent;
    logic [52:0] significand;
    logic [23:0] kept;
    logic guard, sticky;
    d = $realtobits(value);
    sign = d[63];
    if (d[62:52] == 11'h7FF) begin
      return (d[51:0] != 0) ? 32'h7FC0_0000 : {sign, 8'hFF, 23'd0};
    end
    if (d[62:52] == 11'd0) begin
      return {sign, 31'd0};
    end
    exponent = int'(d[62:52]) - 1023;
    significand = {1'b1, d[51:0]};
    kept = significand[52:29];
    guard = significand[28];
    sticky = significand[27:0] != 0;
    if (guard && (sticky || kept[0])) begin
      {guard, kept} = {1'b0, kept} + 25'd1;
      if (guard) begin
        kept = 24'h80_0000;
        exponent++;
      end
    end
    if (exponent > 127) begin
      return {sign, 8'hFF, 23'd0};
    end
    if (exponent < -126) begin
      return {sign, 31'd0};
    end
    return {sign, 8'(exponent + 127), kept[22:0]};
  endfunction

  function automatic logic [31:0] f32_add(logic [31:0] a, logic [31:0] b);
    return real_to_f32(f32_to_real(a) + f32_to_real(b));
  endfunction

  function automatic logic [31:0] f32_mul(logic [31:0] a, logic [31:0] b);
    return real_to_f32(f32_to_real(a) * f32_to_real(b));
  endfunction

  function automatic real f16_to_real(logic [15:0] bits);
    int  exponent;
    real magnitude;
    exponent = int'(bits[14:10]);
    if (exponent == 31) begin
      return f32_to_real({bits[15], 8'hFF, (bits[9:0] != 0) ? 23'h40_0000 : 23'd0});
    end
    if (exponent == 0) begin
      magnitude = real'(bits[9:0]) * (2.0 ** -24);
    end else begin
      magnitude = (1.0 + real'(bits[9:0]) / 1024.0) * (2.0 ** (exponent - 15));
    end
    return bits[15] ? -magnitude : magnitude;
  endfunction

  // Binary16 of a value through the nearest binary32, rounded to nearest even
  function automatic logic [15:0] real_to_f16(real value);
    real magnitude, scaled, frac;
    int exponent;
    int unsigned mant;
    logic sign;
    sign = value < 0.0;
    magnitude = sign ? -value : value;
    if (magnitude == 0.0) begin
      return {sign, 15'd0};
    end
    if (magnitude >= 65520.0) begin
      return {sign, 5'h1F, 10'd0};
    end
    exponent = $floor($ln(magnitude) / $ln(2.0));
    if ((2.0 ** exponent) > magnitude) exponent--;
    if ((2.0 ** (exponent + 1)) <= magnitude) exponent++;
    if (exponent < -14) begin
      scaled = magnitude * (2.0 ** 24);
      mant   = int'($floor(scaled));
      frac   = scaled - real'(mant);
      if ((frac > 0.5) || ((frac == 0.5) && mant[0])) mant++;
      return {sign, 5'(mant >> 10), 10'(mant)};
    end
    scaled = magnitude * (2.0 ** (10 - exponent));
    mant   = int'($floor(scaled));
    frac   = scaled - real'(mant);
    if ((frac > 0.5) || ((frac == 0.5) && mant[0])) mant++;
    if (mant == 2048) begin
      mant = 1024;
      exponent++;
    end
    if (exponent > 15) begin
      return {sign, 5'h1F, 10'd0};
    end
    return {sign, 5'(exponent + 15), 10'(mant - 1024)};
  endfunction

  function automatic bit is_finite(real value);
    return (value == value) && (value - value == 0.0);
  endfunction

  // REFERENCE GAUSSIAN, values as the record holds them
  typedef struct {
    real pos[3];
    real scale[3];
    real rot[4];
    real opacity;
    real sh[48];
    bit  nonfinite;
  } gauss_s;

  typedef struct {
    cull_e cull;
    logic [31:0] depth;
    real u, v, conic_a, conic_r, conic_e;
    int radius;
    real opacity;
    // distance of each cull test from its threshold, relative to the quantities compared
    real margin_plane, margin_near, margin_guard, margin_det, margin_offscreen;
  } proj_s;

  function automatic real m_at(job_t job, int view, int row, int col);
    return f32_to_real(job.view[view].view_matrix[4*row+col]);
  endfunction

  function automatic real min_abs(real a, real b);
    real x = (a < 0) ? -a : a;
    real y = (b < 0) ? -b : b;
    return (x < y) ? x : y;
  endfunction

  function automatic real abs_r(real a);
    return (a < 0.0) ? -a : a;
  endfunction

  function automatic proj_s project_ref(job_t job, gauss_s g, int view);
    proj_s out;
    real x, y, z, fx, fy, cx, cy, width, height, guard, len, w, qx, qy, qz;
    real rot[3][3], sigma[3][3], wmat[3][3], sv[3][3], jac[2][3], s2[2][2];
    real sxx, syy, sxy, det, m, lambda, rad, plane_value, plane_scale, kr;
    logic [31:0] zb;
    out = '{
        cull: CullNone,
        depth: 0,
        u: 0.0,
        v: 0.0,
        conic_a: 0.0,
        conic_r: 0.0,
        conic_e: 0.0,
        radius: 0,
        opacity: g.opacity,
        margin_plane: 1.0,
        margin_near: 1.0,
        margin_guard: 1.0,
        margin_det: 1.0,
        margin_offscreen: 1.0e9
    };

    // exact binary32 depth
    zb = f32_add(
        f32_add(
            f32_add(
                f32_mul(
                    job.view[view].view_matrix[8], real_to_f32(g.pos[0])
                ),
                f32_mul(
                    job.view[view].view_matrix[9], real_to_f32(g.pos[1]))
            ),
            f32_mul(
                job.view[view].view_matrix[10], real_to_f32(g.pos[2]))
        ),
        job.view[view].view_matrix[11]
    );
    out.depth = zb;

    x = m_at(job, view, 0, 0) * g.pos[0] + m_at(job, view, 0, 1) * g.pos[1] +
        m_at(job, view, 0, 2) * g.pos[2] + m_at(job, view, 0, 3);
    y = m_at(job, view, 1, 0) * g.pos[0] + m_at(job, view, 1, 1) * g.pos[1] +
        m_at(job, view, 1, 2) * g.pos[2] + m_at(job, view, 1, 3);
    z = m_at(job, view, 2, 0) * g.pos[0] + m_at(job, view, 2, 1) * g.pos[1] +
        m_at(job, view, 2, 2) * g.pos[2] + m_at(job, view, 2, 3);
    fx = f32_to_real(job.view[view].fx);
    fy = f32_to_real(job.view[view].fy);
    cx = f32_to_real(job.view[view].cx);
    cy = f32_to_real(job.view[view].cy);
    width = real'(job.width);
    height = real'(job.height);
    guard = f32_to_real(job.guard_band);

    out.u = fx * x / z + cx;
    out.v = fy * y / z + cy;

    // covariance
    len = $sqrt(
        g.rot[0] * g.rot[0] + g.rot[1] * g.rot[1] + g.rot[2] * g.rot[2] + g.rot[3] * g.rot[3]);
    w = g.rot[0] / len;
    qx = g.rot[1] / len;
    qy = g.rot[2] / len;
    qz = g.rot[3] / len;
    rot[0][0] = 1 - 2 * (qy * qy + qz * qz);
    rot[0][1] = 2 * (qx * qy - w * qz);
    rot[0][2] = 2 * (qx * qz + w * qy);
    rot[1][0] = 2 * (qx * qy + w * qz);
    rot[1][1] = 1 - 2 * (qx * qx + qz * qz);
    rot[1][2] = 2 * (qy * qz - w * qx);
    rot[2][0] = 2 * (qx * qz - w * qy);
    rot[2][1] = 2 * (qy * qz + w * qx);
    rot[2][2] = 1 - 2 * (qx * qx + qy * qy);
    for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) begin
      sigma[i][j] = 0.0;
      for (int k = 0; k < 3; k++) sigma[i][j] += rot[i][k] * g.scale[k] * g.scale[k] * rot[j][k];
      wmat[i][j] = m_at(job, view, i, j);
    end
    for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) begin
      sv[i][j] = 0.0;
      for (int a = 0; a < 3; a++)
      for (int b = 0; b < 3; b++) sv[i][j] += wmat[i][a] * sigma[a][b] * wmat[j][b];
    end
    jac[0][0] = fx / z;
    jac[0][1] = 0.0;
    jac[0][2] = -fx * x / (z * z);
    jac[1][0] = 0.0;
    jac[1][1] = fy / z;
    jac[1][2] = -fy * y / (z * z);
    for (int i = 0; i < 2; i++)
    for (int j = 0; j < 2; j++) begin
      s2[i][j] = 0.0;
      for (int a = 0; a < 3; a++)
      for (int b = 0; b < 3; b++) s2[i][j] += jac[i][a] * sv[a][b] * jac[j][b];
    end
    sxx = s2[0][0] + f32_to_real(job.dilation);
    syy = s2[1][1] + f32_to_real(job.dilation);
    sxy = s2[0][1];
    det = sxx * syy - sxy * sxy;
    out.conic_a = syy / det;
    out.conic_r = -sxy / syy;
    out.conic_e = 1.0 / syy;
    m = (sxx + syy) / 2.0;
    lambda = m + $sqrt((m * m - det > 0.1) ? (m * m - det) : 0.1);
    kr = f32_to_real(job.k_sigma) * $sqrt(lambda);
    rad = $ceil(kr);
    out.radius = (rad > 2047.0) ? 2047 : int'(rad);

    // margins
    out.margin_near = abs_r(z - f32_to_real(job.near_plane)) / (abs_r(z) + 1.0e-30);
    out.margin_guard = 1.0e9;
    out.margin_guard = min_abs(out.margin_guard, (out.u + guard) / (abs_r(out.u) + guard + width));
    out.margin_guard =
        min_abs(out.margin_guard, (out.u - width - guard) / (abs_r(out.u) + guard + width));
    out.margin_guard = min_abs(out.margin_guard, (out.v + guard) / (abs_r(out.v) + guard + height));
    out.margin_guard =
        min_abs(out.margin_guard, (out.v - height - guard) / (abs_r(out.v) + guard + height));
    out.margin_det = det / (abs_r(sxx * syy) + sxy * sxy + 1.0e-300);
    // the radius may be off by one, so the offscreen test may flip within a pixel of an edge
    out.margin_offscreen = 1.0e9;
    out.margin_offscreen = min_abs(out.margin_offscreen, out.u + rad);
    out.margin_offscreen = min_abs(out.margin_offscreen, out.u - rad - width);
    out.margin_offscreen = min_abs(out.margin_offscreen, out.v + rad);
    out.margin_offscreen = min_abs(out.margin_offscreen, out.v - rad - height);
    out.margin_plane = 1.0e9;
    for (int p = 0; p < CullPlanes; p++) begin
      if (job.plane_en[p]) begin
        plane_value = f32_to_real(job.planes[p][3]);
        plane_scale = abs_r(plane_value);
        for (int c = 0; c < 3; c++) begin
          plane_value += f32_to_real(job.planes[p][c]) * g.pos[c];
          plane_scale += abs_r(f32_to_real(job.planes[p][c]) * g.pos[c]);
        end
        out.margin_plane = min_abs(out.margin_plane, plane_value / (plane_scale + 1.0e-30));
      end
    end

    // reasons in order
    if (g.nonfinite) begin
      out.cull = CullNonFinite;
      return out;
    end
    for (int p = 0; p < CullPlanes; p++) begin
      if (job.plane_en[p]) begin
        plane_value = f32_to_real(job.planes[p][3]);
        for (int c = 0; c < 3; c++) plane_value += f32_to_real(job.planes[p][c]) * g.pos[c];
        if (plane_value < 0.0) begin
          out.cull = CullPlane;
          return out;
        end
      end
    end
    if (z < f32_to_real(job.near_plane)) begin
      out.cull = CullNear;
      return out;
    end
    if ((out.u < -guard) || (out.u > width + guard) || (out.v < -guard) ||
        (out.v > height + guard)) begin
      out.cull = CullGuard;
      return out;
    end
    if (!(det > 0.0) || !is_finite(det)) begin
      out.cull = CullDet;
      return out;
    end
    if (g.opacity < f32_to_real(job.alpha_min)) begin
      out.cull = CullAlpha;
      return out;
    end
    if ((out.u + rad < 0.0) || (out.u - rad > width) || (out.v + rad < 0.0) ||
        (out.v - rad > height)) begin
      out.cull = CullOffscreen;
    end
    return out;
  endfunction

  // SH COLOR
  localparam real C0 = 0.28209479177387814;
  localparam real C1 = 0.4886025119029199;
  localparam real C2[5] = '{
      1.0925484305920792,
      -1.0925484305920792,
      0.31539156525252005,
      -1.0925484305920792,
      0.5462742152960396
  };
  localparam real C3[7] = '{
      -0.5900435899266435,
      2.890611442640554,
      -0.4570457994644658,
      0.3731763325901154,
      -0.4570457994644658,
      1.445305721320277,
      -0.5900435899266435
  };

  function automatic void color_ref(job_t job, gauss_s g, int view, output real rgb[3]);
    real centre[3], d[3], len, x, y, z, xx, yy, zz, s;
    real basis [16];
    int  count;
    for (int j = 0; j < 3; j++) begin
      centre[j] = 0.0;
      for (int i = 0; i < 3; i++) centre[j] -= m_at(job, view, i, j) * m_at(job, view, i, 3);
      d[j] = g.pos[j] - centre[j];
    end
    len = $sqrt(d[0] * d[0] + d[1] * d[1] + d[2] * d[2]);
    x = d[0] / len;
    y = d[1] / len;
    z = d[2] / len;
    xx = x * x;
    yy = y * y;
    zz = z * z;
    basis[0] = C0;
    basis[1] = -C1 * y;
    basis[2] = C1 * z;
    basis[3] = -C1 * x;
    basis[4] = C2[0] * x * y;
    basis[5] = C2[1] * y * z;
    basis[6] = C2[2] * (2 * zz - xx - yy);
    basis[7] = C2[3] * x * z;
    basis[8] = C2[4] * (xx - yy);
    basis[9] = C3[0] * y * (3 * xx - yy);
    basis[10] = C3[1] * x * y * z;
    basis[11] = C3[2] * y * (4 * zz - xx - yy);
    basis[12] = C3[3] * z * (2 * zz - 3 * xx - 3 * yy);
    basis[13] = C3[4] * x * (4 * zz - xx - yy);
    basis[14] = C3[5] * z * (xx - yy);
    basis[15] = C3[6] * x * (xx - 3 * yy);
    count = (int'(job.sh_degree) + 1) * (int'(job.sh_degree) + 1);
    for (int c = 0; c < 3; c++) begin
      s = 0.0;
      for (int k = 0; k < count; k++) s += basis[k] * g.sh[3*k+c];
      s = s + 0.5;
      rgb[c] = (s < 0.0) ? 0.0 : (s > 1.0) ? 1.0 : s;
    end
  endfunction

endpackage
