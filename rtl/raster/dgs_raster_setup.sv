// Per splat and tile setup: the quadratic rebased to the tile origin in fixed point.
`include "dgs_assert.svh"

module dgs_raster_setup
  import dgs_pkg::*;
  import dgs_raster_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  fp32_t       [5:0] k_sigma_i,  // equal copies, three per operand
    input  rec2d_t            rec_i,
    input  tile_coord_t       tx_i,
    input  tile_coord_t       ty_i,
    input  ctl_t              ctl_i,
    output setup_t            setup_o,
    output ctl_t              ctl_o,
    output ctl_t              ctl_copy_o  // for the shell's own control pipeline
);

  localparam int unsigned A = FpAddLat;
  localparam int unsigned M = FpMulLat;
  localparam int unsigned MS = FpMulSplitLat;

  // Operation start and ready times, in clocks after the unpack register
  localparam int unsigned T1 = 1;
  localparam int unsigned TB = T1 + 1;
  localparam int unsigned TX = TB + A;
  localparam int unsigned TL = T1 + M;
  localparam int unsigned TRY = TX + M;
  localparam int unsigned TP1 = TL + MS;
  // The products behind y0 and w start a clock after their adder, so that they
  // take a register copy of its output rather than its own output register.
  localparam int unsigned TH0 = (TL > TX + 1) ? TL : TX + 1;
  localparam int unsigned TH = TH0 + M;
  localparam int unsigned TW = TRY + A;
  localparam int unsigned TP1R = TP1 + MS;
  localparam int unsigned THY = TH + MS;
  localparam int unsigned TC02 = TP1R + A;
  localparam int unsigned TG = TW + M;
  localparam int unsigned TP1W0 = (TW + 1 > TP1) ? TW + 1 : TP1;
  localparam int unsigned TP1W = TP1W0 + M;
  localparam int unsigned TC010 = (TP1W > TH) ? TP1W : TH;
  localparam int unsigned TC01 = TC010 + A;
  localparam int unsigned TGW = TG + MS;
  localparam int unsigned TC000 = (TGW > THY) ? TGW : THY;
  localparam int unsigned TC00 = TC000 + A;
  localparam int unsigned TEnd = TC00;
  localparam int unsigned RebaseLat = 4;
  localparam int unsigned Latency = TEnd + ScaleLat + RebaseLat;

  // Each copy of a pixel offset drives the partial products of one slice of a word.
  localparam int unsigned SliceW = 11;
  localparam int unsigned Slices = 4;
  // Each copy of the flush clears the six slot flags of two control stages.
  localparam int unsigned StagesPerClear = 2;
  localparam int unsigned ClearCopies = (Latency + StagesPerClear) / StagesPerClear;

  typedef pixel_pos_t [Slices-1:0] offset_copies_t;

  // A multiplier operand from a register takes one copy per partial product and
  // one for the exponent and special cases.
  localparam int unsigned Copies = 3;
  // An operator output that feeds a multiplier and other loads has one more copy for the others.
  localparam int unsigned OutCopies = Copies + 1;

  typedef fp32_t [Copies-1:0] fp32_copies_t;
  typedef logic [Copies-1:0][Float24W-1:0] float24_copies_t;

  function automatic fp32_t float24_to_fp32(input logic [Float24W-1:0] f);
    return {f, 8'b0};
  endfunction

  function automatic fp32_copies_t float24_copies_to_fp32(input float24_copies_t f);
    fp32_copies_t copies;
    for (int unsigned c = 0; c < Copies; c++) begin
      copies[c] = float24_to_fp32(f[c]);
    end
    return copies;
  endfunction

  function automatic fp32_t ufloat19_to_fp32(input logic [UFloat19W-1:0] f);
    return {1'b0, f, 12'b0};
  endfunction

  // Pivot pixel center, 16*t + p + 0.5, exact in binary32
  function automatic fp32_t center_to_fp32(input tile_coord_t t, input pixel_pos_t p);
    logic [TileCoordW+4:0] m;
    logic [7:0] e;
    logic [22:0] frac;
    m = {t, p, 1'b1};
    e = 8'd0;
    frac = '0;
    for (int unsigned b = 0; b <= TileCoordW + 4; b++) begin
      if (m[b]) begin
        e = 8'(126 + b);
        frac = 23'(m << (23 - b));
      end
    end
    return {1'b0, e, frac};
  endfunction

  // Word times a pixel offset, as the sum of the four partial products
  function automatic qword_t times_offset(input qword_t word, input offset_copies_t offset);
    qword_t product;
    qword_t partial;
    product = '0;
    for (int unsigned b = 0; b < $bits(pixel_pos_t); b++) begin
      for (int unsigned k = 0; k < QW; k++) begin
        partial[k] = word[k] && offset[k/SliceW][b];
      end
      product = product + (partial <<< b);
    end
    return product;
  endfunction

  function automatic ctl_t without_flags(input ctl_t ctl);
    ctl_t cleared;
    cleared         = ctl;
    cleared.item    = 1'b0;
    cleared.first   = 1'b0;
    cleared.second  = 1'b0;
    cleared.marker  = 1'b0;
    cleared.capture = 1'b0;
    cleared.live    = 1'b0;
    return cleared;
  endfunction

  // Pixel of the tile nearest to a mean coordinate, floor(mean) - 16*t clamped to the tile
  function automatic pixel_pos_t pivot_of(input fp32_t mean, input tile_coord_t t);
    localparam int unsigned IntW = TileCoordW + 4;
    logic [IntW-1:0] whole;
    logic beyond;
    whole  = '0;
    beyond = 1'b0;
    if (mean[31]) begin
      whole = '0;
    end else if (mean[30:23] >= 8'(127 + IntW)) begin
      beyond = 1'b1;
    end else if (mean[30:23] >= 8'd127) begin
      whole = IntW'({1'b1, mean[22:0]} >> (8'd150 - mean[30:23]));
    end
    if (beyond || (whole[IntW-1:4] > t)) begin
      return pixel_pos_t'(TileDim - 1);
    end else if (whole[IntW-1:4] < t) begin
      return '0;
    end
    return whole[3:0];
  endfunction

  // UNPACK
  // The conic terms are held in their record format, so that their constant low
  // bits leave no registers.
  fp32_t u_q, v_q;
  logic [Float24W-1:0] a_q, r_q;
  float24_copies_t e_q;
  tile_coord_t tx_q, ty_q;
  pixel_pos_t pivot_x_q, pivot_y_q;
  logic [UFloat19W-1:0] opacity_q;
  fp32_t red_q, green_q, blue_q, depth_q;
  logic valid_q;

  always_ff @(posedge clk_i) begin
    tx_q      <= tx_i;
    ty_q      <= ty_i;
    pivot_x_q <= pivot_of(rec_i.mean_x, tx_i);
    pivot_y_q <= pivot_of(rec_i.mean_y, ty_i);
    u_q       <= rec_i.mean_x;
    v_q       <= rec_i.mean_y;
    a_q       <= rec_i.conic_a;
    r_q       <= rec_i.conic_r;
    e_q       <= {Copies{rec_i.conic_e}};
    opacity_q <= rec_i.opacity;
    red_q     <= ufloat19_to_fp32(rec_i.red);
    green_q   <= ufloat19_to_fp32(rec_i.green);
    blue_q    <= ufloat19_to_fp32(rec_i.blue);
    depth_q   <= rec_i.depth;
  end

  // The record is taken in phase 0 only. Item stays high through the later phases of a
  // multi-clock slot, while the stream head is then the next token or an undefined payload.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= rec_i.valid && ctl_i.item && (ctl_i.phase == '0);
    end
  end

  // SUPPORT LEVEL
  // k^2 * log2(e)/2 is a job constant, settled a few clocks after job start.
  fp32_t k_sq, k_level;

  dgs_fp32_mul #(
      .Copies(Copies)
  ) u_k_sq (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (k_sigma_i[Copies-1:0]),
      .b_i   (k_sigma_i[2*Copies-1:Copies]),
      .y_o   (k_sq)
  );

  dgs_fp32_mul u_k_level (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (k_sq),
      .b_i   (FpHalfLog2e),
      .y_o   (k_level)
  );

  // OFFSETS FROM THE PIVOT
  // The quadratic is expanded around the pixel nearest to the mean, so that a
  // needle's large conic terms vanish along its own row or column instead of
  // cancelling between large binary32 coefficients.
  fp32_t bx_q, by_q, ub_q, vb_q;
  fp32_t x0, e_l;
  fp32_t [OutCopies-1:0] y0, a_l;

  always_ff @(posedge clk_i) begin
    bx_q <= center_to_fp32(tx_q, pivot_x_q);
    by_q <= center_to_fp32(ty_q, pivot_y_q);
    ub_q <= u_q;
    vb_q <= v_q;
  end

  dgs_fp32_add u_x0 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (bx_q),
      .b_i   ({~ub_q[31], ub_q[30:0]}),
      .y_o   (x0)
  );

  dgs_fp32_add #(
      .OutCopies(OutCopies)
  ) u_y0 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (by_q),
      .b_i   ({~vb_q[31], vb_q[30:0]}),
      .y_o   (y0)
  );

  // OFFSETS AND SCALED CONIC
  dgs_fp32_mul #(
      .OutCopies(OutCopies)
  ) u_a_l (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (float24_to_fp32(a_q)),
      .b_i   (FpHalfLog2e),
      .y_o   (a_l)
  );

  dgs_fp32_mul #(
      .Copies(Copies)
  ) u_e_l (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (float24_copies_to_fp32(e_q)),
      .b_i   ({Copies{FpHalfLog2e}}),
      .y_o   (e_l)
  );

  // OPERAND ALIGNMENT
  fp32_t ry, p1r, hy, c02, p1w, c01h, gw, c00;
  fp32_t [OutCopies-1:0] p1, h, w, g;
  float24_copies_t r_ry, r_p1, r_p1r;
  fp32_t x0_w, el_c02, h_c01, hy_c00;
  fp32_copies_t y0_ry, y0_hy, al_p1, al_g, p1_p1r, p1_p1w;
  // One copy beyond the multiplier's own feeds the next delay line
  fp32_t [OutCopies-1:0] y0_h, el_h;

  dgs_delay #(
      .Width (Float24W),
      .Depth (TX - T1),
      .Copies(Copies)
  ) u_d_r_ry (
      .clk_i(clk_i),
      .d_i  (r_q),
      .q_o  (r_ry)
  );
  dgs_delay #(
      .Width (Float24W),
      .Depth (TL - T1),
      .Copies(Copies)
  ) u_d_r_p1 (
      .clk_i(clk_i),
      .d_i  (r_q),
      .q_o  (r_p1)
  );
  dgs_delay #(
      .Width (Float24W),
      .Depth (TP1 - TL),
      .Copies(Copies)
  ) u_d_r_p1r (
      .clk_i(clk_i),
      .d_i  (r_p1[Copies-1]),
      .q_o  (r_p1r)
  );
  dgs_delay #(
      .Width(32),
      .Depth(TRY - TX)
  ) u_d_x0_w (
      .clk_i(clk_i),
      .d_i  (x0),
      .q_o  (x0_w)
  );
  dgs_delay #(
      .Width (32),
      .Depth (TH0 - TX),
      .Copies(OutCopies)
  ) u_d_y0_h (
      .clk_i(clk_i),
      .d_i  (y0[Copies]),
      .q_o  (y0_h)
  );
  dgs_delay #(
      .Width (32),
      .Depth (TH - TH0),
      .Copies(Copies)
  ) u_d_y0_hy (
      .clk_i(clk_i),
      .d_i  (y0_h[Copies]),
      .q_o  (y0_hy)
  );
  dgs_delay #(
      .Width (32),
      .Depth (TH0 - TL),
      .Copies(OutCopies)
  ) u_d_el_h (
      .clk_i(clk_i),
      .d_i  (e_l),
      .q_o  (el_h)
  );
  dgs_delay #(
      .Width(32),
      .Depth(TP1R - TH0)
  ) u_d_el_c02 (
      .clk_i(clk_i),
      .d_i  (el_h[Copies]),
      .q_o  (el_c02)
  );
  dgs_delay #(
      .Width (32),
      .Depth (TW - TL),
      .Copies(Copies)
  ) u_d_al_g (
      .clk_i(clk_i),
      .d_i  (a_l[Copies]),
      .q_o  (al_g)
  );
  dgs_delay #(
      .Width (32),
      .Depth (TP1W0 - TP1),
      .Copies(Copies)
  ) u_d_p1_w (
      .clk_i(clk_i),
      .d_i  (p1[Copies]),
      .q_o  (p1_p1w)
  );
  dgs_delay #(
      .Width(32),
      .Depth(TC010 - TH)
  ) u_d_h_c01 (
      .clk_i(clk_i),
      .d_i  (h[Copies]),
      .q_o  (h_c01)
  );
  dgs_delay #(
      .Width(32),
      .Depth(TC000 - THY)
  ) u_d_hy (
      .clk_i(clk_i),
      .d_i  (hy),
      .q_o  (hy_c00)
  );

  assign y0_ry  = y0[Copies-1:0];
  assign al_p1  = a_l[Copies-1:0];
  assign p1_p1r = p1[Copies-1:0];

  // PRODUCTS AND SUMS
  // A multiplier that reads another multiplier's result register straight in
  // takes the split first stage. The path from u_p1's result into the partial
  // products of u_p1r missed the clock in synthesis, and u_p1, u_hy and u_gw
  // read their operand the same way.
  fp32_t [OutCopies-1:0] w_p1w;
  fp32_t p1w_c01, gw_c00;

  dgs_fp32_mul #(
      .Copies(Copies)
  ) u_ry (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(float24_copies_to_fp32(r_ry)),
      .b_i(y0_ry),
      .y_o(ry)
  );
  dgs_fp32_mul #(
      .SplitStage(1'b1),
      .Copies(Copies),
      .OutCopies(OutCopies)
  ) u_p1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(al_p1),
      .b_i(float24_copies_to_fp32(r_p1)),
      .y_o(p1)
  );
  dgs_fp32_mul #(
      .Copies(Copies),
      .OutCopies(OutCopies)
  ) u_h (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(el_h[Copies-1:0]),
      .b_i(y0_h[Copies-1:0]),
      .y_o(h)
  );
  dgs_fp32_add #(
      .OutCopies(OutCopies)
  ) u_w (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(x0_w),
      .b_i(ry),
      .y_o(w)
  );
  dgs_fp32_mul #(
      .SplitStage(1'b1),
      .Copies(Copies)
  ) u_p1r (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(p1_p1r),
      .b_i(float24_copies_to_fp32(r_p1r)),
      .y_o(p1r)
  );
  dgs_fp32_mul #(
      .SplitStage(1'b1),
      .Copies(Copies)
  ) u_hy (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(h[Copies-1:0]),
      .b_i(y0_hy),
      .y_o(hy)
  );
  dgs_fp32_add u_c02 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(p1r),
      .b_i(el_c02),
      .y_o(c02)
  );
  dgs_fp32_mul #(
      .Copies(Copies),
      .OutCopies(OutCopies)
  ) u_g (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(al_g),
      .b_i(w[Copies-1:0]),
      .y_o(g)
  );

  dgs_delay #(
      .Width (32),
      .Depth (TP1W0 - TW),
      .Copies(OutCopies)
  ) u_d_w_p1w (
      .clk_i(clk_i),
      .d_i  (w[Copies]),
      .q_o  (w_p1w)
  );

  dgs_fp32_mul #(
      .Copies(Copies)
  ) u_p1w (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(p1_p1w),
      .b_i(w_p1w[Copies-1:0]),
      .y_o(p1w)
  );

  dgs_delay #(
      .Width(32),
      .Depth(TC010 - TP1W)
  ) u_d_p1w (
      .clk_i(clk_i),
      .d_i  (p1w),
      .q_o  (p1w_c01)
  );

  dgs_fp32_add u_c01h (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(p1w_c01),
      .b_i(h_c01),
      .y_o(c01h)
  );

  fp32_copies_t w_gw;

  dgs_delay #(
      .Width (32),
      .Depth (TG - TP1W0),
      .Copies(Copies)
  ) u_d_w_gw (
      .clk_i(clk_i),
      .d_i  (w_p1w[Copies]),
      .q_o  (w_gw)
  );

  dgs_fp32_mul #(
      .SplitStage(1'b1),
      .Copies(Copies)
  ) u_gw (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(g[Copies-1:0]),
      .b_i(w_gw),
      .y_o(gw)
  );

  dgs_delay #(
      .Width(32),
      .Depth(TC000 - TGW)
  ) u_d_gw (
      .clk_i(clk_i),
      .d_i  (gw),
      .q_o  (gw_c00)
  );

  dgs_fp32_add u_c00 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(gw_c00),
      .b_i(hy_c00),
      .y_o(c00)
  );

  // ALIGN RESULTS TO THE END
  fp32_t g_end, p1_end, al_end, c02_end, c01h_end;
  fp32_t red_end, green_end, blue_end, depth_end;
  logic [UFloat19W-1:0] opa_end;
  logic valid_end;

  dgs_delay #(
      .Width(32),
      .Depth(TEnd - TG)
  ) u_d_g (
      .clk_i(clk_i),
      .d_i  (g[Copies]),
      .q_o  (g_end)
  );
  dgs_delay #(
      .Width(32),
      .Depth(TEnd - TP1)
  ) u_d_p1 (
      .clk_i(clk_i),
      .d_i  (p1[Copies]),
      .q_o  (p1_end)
  );
  dgs_delay #(
      .Width(32),
      .Depth(TEnd - TL)
  ) u_d_al (
      .clk_i(clk_i),
      .d_i  (a_l[Copies]),
      .q_o  (al_end)
  );
  dgs_delay #(
      .Width(32),
      .Depth(TEnd - TC02)
  ) u_d_c02 (
      .clk_i(clk_i),
      .d_i  (c02),
      .q_o  (c02_end)
  );
  dgs_delay #(
      .Width(32),
      .Depth(TEnd - TC01)
  ) u_d_c01 (
      .clk_i(clk_i),
      .d_i  (c01h),
      .q_o  (c01h_end)
  );
  dgs_delay #(
      .Width(UFloat19W),
      .Depth(TEnd - T1)
  ) u_d_opa (
      .clk_i(clk_i),
      .d_i  (opacity_q),
      .q_o  (opa_end)
  );
  dgs_delay #(
      .Width(128),
      .Depth(TEnd - T1)
  ) u_d_color (
      .clk_i(clk_i),
      .d_i  ({red_q, green_q, blue_q, depth_q}),
      .q_o  ({red_end, green_end, blue_end, depth_end})
  );

  dgs_valid_delay #(
      .Depth(TEnd - T1)
  ) u_d_valid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .valid_i(valid_q),
      .valid_o(valid_end)
  );

  // SCALE AND FIXED POINT
  setup_t scaled;

  dgs_raster_scale u_scale (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .c00_i    (c00),
      .c10_i    (g_end),
      .c01_i    (c01h_end),
      .c20_i    (al_end),
      .c11_i    (p1_end),
      .c02_i    (c02_end),
      .level_i  (k_level),
      .valid_i  (valid_end),
      .opacity_i(opa_end),
      .color_i  ({depth_end, blue_end, green_end, red_end}),
      .setup_o  (scaled)
  );

  // REBASE FROM THE PIVOT TO THE TILE ORIGIN
  // Exact integer shift of the polynomial by (-i0, -j0), with products by 4-bit offsets only.
  // Every word stays within 2^41 for a splat that passes the far test, and the two's
  // complement sums wrap back for one that does not.
  pixel_pos_t pivot_x_end, pivot_y_end;
  offset_copies_t i_c20_off_q, i_c11_off_q, j_c02_off_q, j_c11_off_q, i2_q, j2_q;
  pixel_pos_t i0_q, j0_q, i1_q, j1_q;
  setup_t rebase1_q, rebase2_q, rebase3_q, rebase4_q;
  qword_t i_c20_q, j_c02_q, i_c11_q, j_c11_q;
  qword_t inner10_q, inner01_q, half10_q, half01_q;

  dgs_delay #(
      .Width(2 * $bits(pixel_pos_t)),
      .Depth(TEnd + ScaleLat - T1 - 1)
  ) u_d_pivot (
      .clk_i(clk_i),
      .d_i  ({pivot_x_q, pivot_y_q}),
      .q_o  ({pivot_x_end, pivot_y_end})
  );

  // Offset copies, the last clock of the pivot delay
  always_ff @(posedge clk_i) begin
    i_c20_off_q <= {Slices{pivot_x_end}};
    i_c11_off_q <= {Slices{pivot_x_end}};
    j_c02_off_q <= {Slices{pivot_y_end}};
    j_c11_off_q <= {Slices{pivot_y_end}};
    i0_q        <= pivot_x_end;
    j0_q        <= pivot_y_end;
  end

  // Pivot products
  always_ff @(posedge clk_i) begin
    rebase1_q <= scaled;
    i_c20_q   <= times_offset(scaled.coef.c20, i_c20_off_q);
    j_c02_q   <= times_offset(scaled.coef.c02, j_c02_off_q);
    i_c11_q   <= times_offset(scaled.coef.c11, i_c11_off_q);
    j_c11_q   <= times_offset(scaled.coef.c11, j_c11_off_q);
    i1_q      <= i0_q;
    j1_q      <= j0_q;
  end

  // Linear terms and the inner sums of the constant term
  always_ff @(posedge clk_i) begin
    rebase2_q          <= rebase1_q;
    rebase2_q.coef.c10 <= rebase1_q.coef.c10 - (i_c20_q <<< 1) - j_c11_q;
    rebase2_q.coef.c01 <= rebase1_q.coef.c01 - (j_c02_q <<< 1) - i_c11_q;
    inner10_q          <= rebase1_q.coef.c10 - i_c20_q - j_c11_q;
    inner01_q          <= rebase1_q.coef.c01 - j_c02_q;
    i2_q               <= {Slices{i1_q}};
    j2_q               <= {Slices{j1_q}};
  end

  // The inner sums take a register of their own ahead of their product, because
  // the subtract and the product of one clock were the array layout's worst path.
  always_ff @(posedge clk_i) begin
    rebase3_q <= rebase2_q;
    half10_q  <= times_offset(inner10_q, i2_q);
    half01_q  <= times_offset(inner01_q, j2_q);
  end

  always_ff @(posedge clk_i) begin
    rebase4_q          <= rebase3_q;
    rebase4_q.coef.c00 <= rebase3_q.coef.c00 - half10_q - half01_q;
  end

  assign setup_o = rebase4_q;

  logic unused_radius;
  assign unused_radius = ^rec_i.radius;

  // CONTROL ALONGSIDE
  // A flush empties the slots in flight, so that none of them reaches the lanes
  // afterwards. It clears the slot flags alone, through a copy of the flush
  // register per two stages, and the rest of the word moves on.
  logic [ClearCopies-1:0] clear_q;
  ctl_t ctl_q[Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      clear_q <= {ClearCopies{flush_i}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Latency; i++) begin
        ctl_q[i] <= '0;
      end
    end else begin
      ctl_q[0] <= clear_q[0] ? without_flags(ctl_i) : ctl_i;
      for (int unsigned i = 1; i < Latency; i++) begin
        ctl_q[i] <= clear_q[i/StagesPerClear] ? without_flags(ctl_q[i-1]) : ctl_q[i-1];
      end
    end
  end

  assign ctl_o = ctl_q[Latency-1];

  // The last stage is doubled, so that the 16 broadcast copies take one
  // register and the shell's own pipeline the other.
  ctl_t ctl_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_copy_q <= '0;
    end else if (clear_q[Latency/StagesPerClear]) begin
      ctl_copy_q <= without_flags(ctl_q[Latency-2]);
    end else begin
      ctl_copy_q <= ctl_q[Latency-2];
    end
  end

  assign ctl_copy_o = ctl_copy_q;

  // ASSERTIONS
  `DGS_ASSERT(LatencyAsStated, Latency == SetupLat, clk_i, rst_ni)
  `DGS_ASSERT(CopiesInSchedule, (TH0 > TX) && (TP1W0 > TW) && (TP1W0 <= TG), clk_i, rst_ni)
`ifndef SYNTHESIS
  logic [Latency:0] stage_busy;

  always_comb begin
    for (int unsigned i = 0; i < Latency; i++) begin
      stage_busy[i] = ctl_q[i] != without_flags(ctl_q[i]);
    end
    stage_busy[Latency] = ctl_copy_q != without_flags(ctl_copy_q);
  end

  // Empty two clocks after the shell's flush register, FlushLat + 1 after the port
  `DGS_ASSERT(FlushEmpties, flush_i |=> ##1 (stage_busy == '0), clk_i, rst_ni)
  `DGS_ASSERT(ClearCovers, ClearCopies * StagesPerClear > Latency, clk_i, rst_ni)
`endif
  `DGS_ASSERT(CopyEqual, ctl_copy_o == ctl_o, clk_i, rst_ni)

endmodule
