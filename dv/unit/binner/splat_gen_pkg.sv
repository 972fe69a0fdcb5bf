// Random projected splats for the binner testbench.
// Testbench arithmetic mixes int, longint and field widths, and the models update
// their queues with blocking assignments at the clock edge.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off VARHIDDEN */
package splat_gen_pkg;
  import dgs_pkg::*;

  typedef struct {
    real u, v, depth, opacity;
    real red, green, blue;
    real sxx, sxy, syy;
    cull_e cull;
  } splat_t;

  function automatic real urand(input real lo, input real hi);
    return lo + (hi - lo) * (real'($urandom) / 4294967296.0);
  endfunction

  // Covariance from eigenvalues and the angle of the major axis
  function automatic void set_cov(ref splat_t s, input real l1, input real l2, input real theta);
    real c, d;
    c = $cos(theta);
    d = $sin(theta);
    s.sxx = l1 * c * c + l2 * d * d;
    s.syy = l1 * d * d + l2 * c * c;
    s.sxy = (l1 - l2) * c * d;
  endfunction

  // Projected splat fields in binary32 as projection would hand them over
  function automatic proj_t to_proj(input splat_t s, input int idx, input bit view, input bit last,
                                    input real k);
    proj_t p;
    real det, m, lambda, rad;
    p = '0;
    p.idx = gauss_idx_t'(idx);
    p.view = view;
    p.last = last;
    p.cull = s.cull;
    p.mean_x = binner_ref_pkg::f32_bits(s.u);
    p.mean_y = binner_ref_pkg::f32_bits(s.v);
    p.depth = binner_ref_pkg::f32_bits(s.depth);
    det = s.sxx * s.syy - s.sxy * s.sxy;
    p.conic_a = binner_ref_pkg::f32_bits(s.syy / det);
    p.conic_r = binner_ref_pkg::f32_bits(-s.sxy / s.syy);
    p.conic_e = binner_ref_pkg::f32_bits(1.0 / s.syy);
    p.opacity = binner_ref_pkg::f32_bits(s.opacity);
    m = (s.sxx + s.syy) / 2.0;
    lambda = m + $sqrt((m * m - det > 0.1) ? m * m - det : 0.1);
    rad = k * $sqrt(lambda);
    p.radius = (rad >= 2047.0) ? 11'd2047 : 11'($rtoi(rad) + ((real'($rtoi(rad)) < rad) ? 1 : 0));
    return p;
  endfunction

  function automatic color_t to_color(input splat_t s, input int idx, input bit view,
                                      input bit last);
    color_t c;
    c.idx = gauss_idx_t'(idx);
    c.view = view;
    c.last = last;
    c.rgb[0] = binner_ref_pkg::f32_bits(s.red);
    c.rgb[1] = binner_ref_pkg::f32_bits(s.green);
    c.rgb[2] = binner_ref_pkg::f32_bits(s.blue);
    return c;
  endfunction

  // Scene like the measured one: radii 3 to 30 px, aspect 1 to 3, uniform means
  function automatic splat_t scene_splat(input int width, input int height, input real k);
    splat_t s;
    real rad, l1, aspect;
    s.u = urand(0.0, width);
    s.v = urand(0.0, height);
    s.depth = urand(2.0, 10.0);
    s.opacity = urand(0.3, 1.0);
    s.red = urand(0.0, 1.0);
    s.green = urand(0.0, 1.0);
    s.blue = urand(0.0, 1.0);
    rad = urand(3.0, 30.0);
    aspect = urand(1.0, 3.0);
    l1 = (rad / k) * (rad / k);
    set_cov(s, l1, l1 / (aspect * aspect), urand(0.0, 3.14159265358979));
    s.cull = CullNone;
    return s;
  endfunction

  // Wide mix: tiny to huge, needles, off-viewport means, culled ones
  function automatic splat_t wild_splat(input int width, input int height);
    splat_t s;
    real l1, l2;
    int kind;
    s = scene_splat(width, height, 3.0);
    kind = $urandom_range(0, 9);
    l1 = $pow(10.0, urand(-1.0, 4.5));
    l2 = l1 / $pow(10.0, urand(0.0, (kind < 3) ? 5.0 : 1.0));
    if (l2 < 0.05) l2 = 0.05;
    set_cov(s, l1, l2, urand(0.0, 3.14159265358979));
    s.u = urand(-300.0, width + 300.0);
    s.v = urand(-300.0, height + 300.0);
    if (kind == 9) s.cull = cull_e'($urandom_range(1, 7));
    return s;
  endfunction

endpackage
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on MULTIDRIVEN */
/* verilator lint_on MULTIDRIVENPROC */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on VARHIDDEN */
