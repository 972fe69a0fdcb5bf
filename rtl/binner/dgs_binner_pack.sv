// Packs a projected splat and its color into the 32-byte 2D record.
`include "dgs_assert.svh"

module dgs_binner_pack
  import dgs_pkg::*;
(
    // The stream tags are checked at the join, so they are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  proj_t  proj_i,
    input  color_t color_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rec2d_t rec_o
);

  // Top 24 bits of a binary32 pattern, nearest even; a carry runs into the exponent
  function automatic logic [Float24W-1:0] round24(input fp32_t f);
    logic half, sticky, up;
    half = f[7];
    sticky = |f[6:0];
    up = half && (sticky || f[8]);
    return f[31:8] + Float24W'(up);
  endfunction

  // Bits 30:12 of a non-negative binary32 pattern, nearest even
  function automatic logic [UFloat19W-1:0] round19(input logic [30:0] f);
    logic half, sticky, up;
    half = f[11];
    sticky = |f[10:0];
    up = half && (sticky || f[12]);
    return f[30:12] + UFloat19W'(up);
  endfunction

  always_comb begin
    rec_o.mean_x  = proj_i.mean_x;
    rec_o.mean_y  = proj_i.mean_y;
    rec_o.depth   = proj_i.depth;
    rec_o.conic_a = round24(proj_i.conic_a);
    rec_o.conic_r = round24(proj_i.conic_r);
    rec_o.conic_e = round24(proj_i.conic_e);
    rec_o.opacity = round19(proj_i.opacity[30:0]);
    rec_o.red     = round19(color_i.rgb[0][30:0]);
    rec_o.green   = round19(color_i.rgb[1][30:0]);
    rec_o.blue    = round19(color_i.rgb[2][30:0]);
    rec_o.radius  = proj_i.radius;
    rec_o.valid   = (proj_i.cull == CullNone);
  end

endmodule
