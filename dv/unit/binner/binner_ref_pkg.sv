// Float64 reference for the binner testbench: record packing and tile coverage.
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
package binner_ref_pkg;

  localparam int MaxTiles = 90;
  localparam real LevelSlack = 1.0 / 128.0;  // allowed growth of k^2 for extra tiles
  localparam real SlackX = 0.75;  // allowed widening in pixels for extra tiles

  typedef bit tile_map_t[MaxTiles][MaxTiles];

  // ROUNDING FROM THE RECORD FORMAT: keep the top bits, nearest even, carry into the exponent
  function automatic bit [23:0] to_float24(input bit [31:0] f);
    bit [31:0] kept;
    bit [ 7:0] dropped;
    kept = f >> 8;
    dropped = f[7:0];
    if (dropped > 8'h80 || (dropped == 8'h80 && kept[0])) kept = kept + 1;
    return kept[23:0];
  endfunction

  function automatic bit [18:0] to_ufloat19(input bit [31:0] f);
    bit [31:0] kept;
    bit [11:0] dropped;
    kept = f[30:0] >> 12;
    dropped = f[11:0];
    if (dropped > 12'h800 || (dropped == 12'h800 && kept[0])) kept = kept + 1;
    return kept[18:0];
  endfunction

  // BINARY32 through the binary64 pattern, subnormals flush to zero
  function automatic real f32_real(input bit [31:0] f);
    bit [63:0] d;
    if (f[30:23] == 0) return f[31] ? -0.0 : 0.0;
    d[63] = f[31];
    d[62:52] = (f[30:23] == 8'hff) ? 11'h7ff : 11'(f[30:23]) - 11'd127 + 11'd1023;
    d[51:0] = {f[22:0], 29'd0};
    return $bitstoreal(d);
  endfunction

  function automatic bit [31:0] f32_bits(input real x);
    bit [63:0] d;
    bit [31:0] f;
    int e;
    bit [28:0] dropped;
    d = $realtobits(x);
    e = int'(d[62:52]) - 1023 + 127;
    if (d[62:52] == 0 || e <= 0) return {d[63], 31'd0};
    if (d[62:52] == 11'h7ff || e >= 255) return {d[63], 8'hff, 23'd0};
    dropped = d[28:0];
    f = {d[63], 8'(e), d[51:29]};
    if (dropped > 29'h1000_0000 || (dropped == 29'h1000_0000 && f[0])) f = f + 1;
    return f;
  endfunction

  function automatic real f24_real(input bit [23:0] f);
    return f32_real({f, 8'h00});
  endfunction

  function automatic real ceil_r(input real x);
    real t;
    t = real'($rtoi(x));
    if (t < x) t = t + 1.0;
    if (x < 0.0 && t - 1.0 >= x) t = t - 1.0;
    return t;
  endfunction

  function automatic int floor_i(input real x);
    int t;
    t = $rtoi(x);
    if (real'(t) > x) t = t - 1;
    return t;
  endfunction

  function automatic int ceil_i(input real x);
    return -floor_i(-x);
  endfunction

  // BOUNDING TILE RANGE of pixel centres within the radius
  function automatic void bbox(input real c, input int radius, input int tiles, output int lo,
                               output int hi);
    lo = ceil_i((c - radius - 15.5) / 16.0);
    hi = floor_i((c + radius - 0.5) / 16.0);
    if (lo < 0) lo = 0;
    if (hi > tiles - 1) hi = tiles - 1;
  endfunction

  // REQUIRED TILES: every tile of the rectangle holding a pixel centre with q <= k^2
  // Only the bounding tile range of the map is written, and callers read no further.
  function automatic void required(input real u, input real v, input real a, input real r,
                                   input real e, input int radius, input real k, input int tx_n,
                                   input int ty_n, ref tile_map_t map);
    int r0, r1, c0, c1;
    bbox(v, radius, ty_n, r0, r1);
    bbox(u, radius, tx_n, c0, c1);
    for (int y = r0; y <= r1; y++) for (int x = c0; x <= c1; x++) map[y][x] = 0;
    for (int ty = r0; ty <= r1; ty++) begin
      for (int j = 0; j < 16; j++) begin
        real dy, s, xc, w;
        int p0, p1;
        dy = 16.0 * ty + j + 0.5 - v;
        s  = (k * k - e * dy * dy) / a;
        if (s < 0.0) continue;
        w  = $sqrt(s);
        xc = u - r * dy;
        // pixel columns i with i + 0.5 in [xc - w, xc + w]
        p0 = ceil_i(xc - w - 0.5);
        p1 = floor_i(xc + w - 0.5);
        for (int tx = c0; tx <= c1; tx++) begin
          if (p0 <= 16 * tx + 15 && p1 >= 16 * tx) map[ty][tx] = 1;
        end
      end
    end
  endfunction

  function automatic real slice_end(input real u, input real r, input real a, input real e,
                                    input real k2, input real dy, input bit right);
    real s;
    s = (k2 - e * dy * dy) / a;
    if (s < 0.0) s = 0.0;
    return right ? u - r * dy + $sqrt(s) : u - r * dy - $sqrt(s);
  endfunction


  // ALLOWED TILES: the continuous strip with the level and x slack
  function automatic void allowed(input real u, input real v, input real a, input real r,
                                  input real e, input int radius, input real k, input int tx_n,
                                  input int ty_n, ref tile_map_t map);
    int r0, r1, c0, c1;
    real k2, ymax, sxx, xext, dys;
    k2   = k * k * (1.0 + LevelSlack);
    ymax = $sqrt(k2 / e);
    sxx  = r * r / e + 1.0 / a;
    xext = $sqrt(k2 * sxx);
    dys  = -r * k2 / e / xext;  // right extremum; the left one is at -dys
    bbox(v, radius, ty_n, r0, r1);
    bbox(u, radius, tx_n, c0, c1);
    for (int y = r0; y <= r1; y++) for (int x = c0; x <= c1; x++) map[y][x] = 0;
    for (int ty = r0; ty <= r1; ty++) begin
      real y0, y1, xr, xl;
      y0 = 16.0 * ty + 0.5 - v;
      y1 = y0 + 15.0;
      if (y1 < -ymax || y0 > ymax) continue;
      if (y0 < -ymax) y0 = -ymax;
      if (y1 > ymax) y1 = ymax;
      xr = slice_end(u, r, a, e, k2, (dys < y0) ? y0 : (dys > y1) ? y1 : dys, 1);
      xl = slice_end(u, r, a, e, k2, (-dys < y0) ? y0 : (-dys > y1) ? y1 : -dys, 0);
      xr = xr + SlackX;
      xl = xl - SlackX;
      for (int tx = c0; tx <= c1; tx++) begin
        if (xl <= 16.0 * tx + 15.5 && xr >= 16.0 * tx + 0.5) map[ty][tx] = 1;
      end
    end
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
