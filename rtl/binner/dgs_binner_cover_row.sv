// One tile row of the coverage datapath: x-interval of the ellipse over the row's strip.
`include "dgs_assert.svh"

module dgs_binner_cover_row
  import dgs_pkg::*;
  import dgs_binner_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        en_i,
    input  logic        valid_i,
    input  tile_coord_t ty_i,
    input  tile_coord_t col_lo_i,
    input  tile_coord_t col_hi_i,
    input  fix_t        u_i,
    input  fix_t        v_i,
    input  cf_t         r_i,
    input  cf_t         e_i,
    input  cf_t         inv_a_i,
    input  cf_t         level_i,   // k^2 with the margin factor
    input  cf_t         extent_i,  // x half-extent of the ellipse
    input  cf_t         shear_i,   // r times the y half-extent squared
    output logic        valid_o,
    output tile_coord_t tx_lo_o,
    output tile_coord_t tx_hi_o
);

  localparam int unsigned SqrtLat = MantW;
  localparam fix_t One = fix_t'(1) <<< FixFrac;
  localparam fix_t Half = One >>> 1;
  localparam fix_t MarginX = One >>> 1;  // half a pixel
  localparam int unsigned TileShift = FixFrac + 4;

  // CARRIED FIELDS
  typedef struct packed {
    logic        valid;
    tile_coord_t col_lo;
    tile_coord_t col_hi;
    fix_t        u;
    cf_t         r;
    cf_t         e;
    cf_t         inv_a;
    cf_t         level;
    cf_t         extent;
    cf_t         shear;
  } carry_t;

  // Every stage carries the whole set, and synthesis drops fields past their last use
  /* verilator lint_off UNUSEDSIGNAL */
  carry_t c1_q, c2_q, c3_q, c4_q, c5_q, c6_q, c7_q, c8_q, c9_q, c10_q, c11_q, c12_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // STRIP EDGES AND EXTREMUM PRODUCTS
  fix_t dy0_q, dy1_q, dy0_2q, dy1_2q;
  logic side_valid_unused;
  cf_t dy0_cf_q, dy1_cf_q;
  cf_prod_t m0_part_q, m1_part_q;
  cf_t extent_m1_2q;  // copy of c2_q.extent for the second product
  cf_t m0_q, m1_q;
  fix_t edge_r_q, edge_l_q;
  logic inner_r_q, inner_l_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      dy0_q <= (fix_t'(ty_i) <<< TileShift) + Half - v_i;
      dy1_q <= (fix_t'(ty_i) <<< TileShift) + Half + (fix_t'(15) <<< FixFrac) - v_i;
      c1_q <= '{valid_i, col_lo_i, col_hi_i, u_i, r_i, e_i, inv_a_i, level_i, extent_i, shear_i};

      dy0_cf_q <= cf_from_fix(dy0_q);
      dy1_cf_q <= cf_from_fix(dy1_q);
      dy0_2q <= dy0_q;
      dy1_2q <= dy1_q;
      c2_q <= c1_q;
      extent_m1_2q <= c1_q.extent;
    end
  end

  fix_t dy0_3q, dy1_3q, dy0_4q, dy1_4q;
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      m0_part_q <= cf_mul_part(dy0_cf_q, c2_q.extent);
      m1_part_q <= cf_mul_part(dy1_cf_q, extent_m1_2q);
      dy0_3q <= dy0_2q;
      dy1_3q <= dy1_2q;
      c3_q <= c2_q;

      m0_q <= cf_mul_norm(m0_part_q);
      m1_q <= cf_mul_norm(m1_part_q);
      dy0_4q <= dy0_3q;
      dy1_4q <= dy1_3q;
      c4_q <= c3_q;
    end
  end

  // EDGE CHOICE, the right extremum sits at dy*X = -shear and the left one at +shear
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (cf_lt(cf_neg(c4_q.shear), m0_q)) begin
        edge_r_q  <= dy0_4q;
        inner_r_q <= 1'b0;
      end else if (cf_lt(m1_q, cf_neg(c4_q.shear))) begin
        edge_r_q  <= dy1_4q;
        inner_r_q <= 1'b0;
      end else begin
        edge_r_q  <= dy0_4q;
        inner_r_q <= 1'b1;
      end
      if (cf_lt(c4_q.shear, m0_q)) begin
        edge_l_q  <= dy0_4q;
        inner_l_q <= 1'b0;
      end else if (cf_lt(m1_q, c4_q.shear)) begin
        edge_l_q  <= dy1_4q;
        inner_l_q <= 1'b0;
      end else begin
        edge_l_q  <= dy0_4q;
        inner_l_q <= 1'b1;
      end
      c5_q <= c4_q;
    end
  end

  // SLICE HALF-WIDTH SQUARED, (k^2 - e dy^2) / a at each chosen edge
  cf_t ed_r_q, ed_l_q;
  cf_t ed_r_sq_q, ed_l_sq_q, ed_r_rd_q, ed_l_rd_q;  // copies, one per product operand
  logic inner_r_6q, inner_l_6q, inner_r_7q, inner_l_7q;
  cf_prod_t sq_r_part_q, sq_l_part_q, rd_r_part_q, rd_l_part_q;
  cf_t sq_r_q, sq_l_q, rd_r_q, rd_l_q;
  cf_prod_t t_r_part_q, t_l_part_q;
  cf_t t_r_q, t_l_q;
  cf_sum_t d_r_sum_q, d_l_sum_q;
  cf_t d_r_q, d_l_q;
  cf_prod_t s_r_part_q, s_l_part_q;
  cf_t s_r_q, s_l_q;
  logic [6:0] inner_r_pipe_q, inner_l_pipe_q;
  cf_t rd_r_pipe_q[6], rd_l_pipe_q[6];
  cf_t r_l_6q;  // copy of c6_q.r for the left product
  cf_t e_l_8q;  // copy of c8_q.e for the left product
  cf_t inv_a_l_12q;  // copy of c12_q.inv_a for the left product

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      ed_r_q <= cf_from_fix(edge_r_q);
      ed_l_q <= cf_from_fix(edge_l_q);
      ed_r_sq_q <= cf_from_fix(edge_r_q);
      ed_l_sq_q <= cf_from_fix(edge_l_q);
      ed_r_rd_q <= cf_from_fix(edge_r_q);
      ed_l_rd_q <= cf_from_fix(edge_l_q);
      inner_r_6q <= inner_r_q;
      inner_l_6q <= inner_l_q;
      c6_q <= c5_q;
      r_l_6q <= c5_q.r;

      sq_r_part_q <= cf_mul_part(ed_r_q, ed_r_sq_q);
      sq_l_part_q <= cf_mul_part(ed_l_q, ed_l_sq_q);
      rd_r_part_q <= cf_mul_part(c6_q.r, ed_r_rd_q);
      rd_l_part_q <= cf_mul_part(r_l_6q, ed_l_rd_q);
      inner_r_7q <= inner_r_6q;
      inner_l_7q <= inner_l_6q;
      c7_q <= c6_q;

      sq_r_q <= cf_mul_norm(sq_r_part_q);
      sq_l_q <= cf_mul_norm(sq_l_part_q);
      rd_r_q <= cf_mul_norm(rd_r_part_q);
      rd_l_q <= cf_mul_norm(rd_l_part_q);
      inner_r_pipe_q[0] <= inner_r_7q;
      inner_l_pipe_q[0] <= inner_l_7q;
      c8_q <= c7_q;
      e_l_8q <= c7_q.e;

      t_r_part_q <= cf_mul_part(sq_r_q, c8_q.e);
      t_l_part_q <= cf_mul_part(sq_l_q, e_l_8q);
      c9_q <= c8_q;

      t_r_q <= cf_mul_norm(t_r_part_q);
      t_l_q <= cf_mul_norm(t_l_part_q);
      c10_q <= c9_q;

      d_r_sum_q <= cf_add_align(c10_q.level, cf_neg(t_r_q));
      d_l_sum_q <= cf_add_align(c10_q.level, cf_neg(t_l_q));
      c11_q <= c10_q;

      d_r_q <= cf_add_norm(d_r_sum_q);
      d_l_q <= cf_add_norm(d_l_sum_q);
      c12_q <= c11_q;
      inv_a_l_12q <= c11_q.inv_a;

      s_r_part_q <= cf_mul_part(d_r_q, c12_q.inv_a);
      s_l_part_q <= cf_mul_part(d_l_q, inv_a_l_12q);

      s_r_q <= cf_mul_norm(s_r_part_q);
      s_l_q <= cf_mul_norm(s_l_part_q);

      inner_r_pipe_q[6:1] <= inner_r_pipe_q[5:0];
      inner_l_pipe_q[6:1] <= inner_l_pipe_q[5:0];
      rd_r_pipe_q[0] <= rd_r_q;
      rd_l_pipe_q[0] <= rd_l_q;
      for (int i = 1; i < 6; i++) begin
        rd_r_pipe_q[i] <= rd_r_pipe_q[i-1];
        rd_l_pipe_q[i] <= rd_l_pipe_q[i-1];
      end
    end
  end

  // Fields still needed once s is formed
  typedef struct packed {
    logic        valid;
    tile_coord_t col_lo;
    tile_coord_t col_hi;
    fix_t        u;
    cf_t         extent;
  } late_t;

  late_t c13_q, c14_q;
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      c13_q <= '{
          valid: c12_q.valid,
          col_lo: c12_q.col_lo,
          col_hi: c12_q.col_hi,
          u: c12_q.u,
          extent: c12_q.extent
      };
      c14_q <= c13_q;
    end
  end

  // SQUARE ROOTS
  cf_t w_r, w_l;

  dgs_binner_sqrt u_sqrt_r (
      .clk_i(clk_i),
      .en_i (en_i),
      .a_i  (s_r_q),
      .y_o  (w_r)
  );

  dgs_binner_sqrt u_sqrt_l (
      .clk_i(clk_i),
      .en_i (en_i),
      .a_i  (s_l_q),
      .y_o  (w_l)
  );

  typedef struct packed {
    logic        valid;
    tile_coord_t col_lo;
    tile_coord_t col_hi;
    fix_t        u;
    cf_t         extent;
    logic        inner_r;
    logic        inner_l;
    logic        neg_r;
    logic        neg_l;
    cf_t         rd_r;
    cf_t         rd_l;
  } side_t;

  side_t side_in, side_out;

  assign side_in = '{
          valid: c14_q.valid,
          col_lo: c14_q.col_lo,
          col_hi: c14_q.col_hi,
          u: c14_q.u,
          extent: c14_q.extent,
          inner_r: inner_r_pipe_q[6],
          inner_l: inner_l_pipe_q[6],
          neg_r: s_r_q.sign && !s_r_q.zero,
          neg_l: s_l_q.sign && !s_l_q.zero,
          rd_r: rd_r_pipe_q[5],
          rd_l: rd_l_pipe_q[5]
      };

  dgs_binner_delay #(
      .Width($bits(side_t)),
      .Depth(SqrtLat)
  ) u_side_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .valid_i(c14_q.valid),
      .d_i    (side_in),
      .valid_o(side_valid_unused),
      .q_o    (side_out)
  );

  // FIXED POINT ENDS
  fix_t w_r_fix_q, w_l_fix_q, rd_r_fix_q, rd_l_fix_q, ext_fix_q;
  /* verilator lint_off UNUSEDSIGNAL */
  late_t side_c_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic side_inner_r_q, side_inner_l_q, side_neg_r_q, side_neg_l_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      w_r_fix_q <= cf_to_fix(w_r, 1'b1);
      w_l_fix_q <= cf_to_fix(w_l, 1'b1);
      rd_r_fix_q <= cf_to_fix(side_out.rd_r, 1'b0);
      rd_l_fix_q <= cf_to_fix(side_out.rd_l, 1'b1);
      ext_fix_q <= cf_to_fix(side_out.extent, 1'b1);
      side_c_q <= '{
          valid: side_out.valid,
          col_lo: side_out.col_lo,
          col_hi: side_out.col_hi,
          u: side_out.u,
          extent: side_out.extent
      };
      side_inner_r_q <= side_out.inner_r;
      side_inner_l_q <= side_out.inner_l;
      side_neg_r_q <= side_out.neg_r;
      side_neg_l_q <= side_out.neg_l;
    end
  end

  // ENDS, the two adds of each end in separate stages
  fix_t xa_r_q, xb_r_q, xa_l_q, xb_l_q;
  logic empty_a_q;
  tile_coord_t col_lo_a_q, col_hi_a_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      xa_r_q <= side_inner_r_q ? side_c_q.u + ext_fix_q : side_c_q.u - rd_r_fix_q;
      xb_r_q <= (side_inner_r_q || side_neg_r_q) ? fix_t'(0) : w_r_fix_q;
      xa_l_q <= side_inner_l_q ? side_c_q.u - ext_fix_q : side_c_q.u - rd_l_fix_q;
      xb_l_q <= (side_inner_l_q || side_neg_l_q) ? fix_t'(0) : w_l_fix_q;
      empty_a_q <= !side_c_q.valid ||
          (side_neg_r_q && side_neg_l_q && !side_inner_r_q && !side_inner_l_q);
      col_lo_a_q <= side_c_q.col_lo;
      col_hi_a_q <= side_c_q.col_hi;
    end
  end

  fix_t x_r_q, x_l_q;
  logic row_empty_q;
  tile_coord_t col_lo_q, col_hi_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      x_r_q <= xa_r_q + xb_r_q;
      x_l_q <= xa_l_q - xb_l_q;
      row_empty_q <= empty_a_q;
      col_lo_q <= col_lo_a_q;
      col_hi_q <= col_hi_a_q;
    end
  end

  // TILE COLUMNS whose pixel centres meet the widened interval
  fix_t hi_arg, lo_arg, hi_tile_q, lo_tile_q;
  logic tile_empty_q;
  tile_coord_t tile_col_lo_q, tile_col_hi_q;
  assign hi_arg = x_r_q + MarginX - Half;
  assign lo_arg = x_l_q - MarginX - Half - (fix_t'(15) <<< FixFrac) + ((fix_t'(16) <<< FixFrac) - 1);

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      hi_tile_q <= hi_arg >>> TileShift;
      lo_tile_q <= lo_arg >>> TileShift;
      tile_empty_q <= row_empty_q;
      tile_col_lo_q <= col_lo_q;
      tile_col_hi_q <= col_hi_q;
    end
  end

  logic out_valid_q;
  tile_coord_t tx_lo_q, tx_hi_q;
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      tx_lo_q <= (lo_tile_q < fix_t'(tile_col_lo_q)) ? tile_col_lo_q : tile_coord_t'(lo_tile_q);
      tx_hi_q <= (hi_tile_q > fix_t'(tile_col_hi_q)) ? tile_col_hi_q : tile_coord_t'(hi_tile_q);
      out_valid_q <= !tile_empty_q && (hi_tile_q >= fix_t'(tile_col_lo_q)) &&
          (lo_tile_q <= fix_t'(tile_col_hi_q)) && (lo_tile_q <= hi_tile_q);
    end
  end

  assign valid_o = out_valid_q;
  assign tx_lo_o = tx_lo_q;
  assign tx_hi_o = tx_hi_q;

  `DGS_ASSERT(EdgeCopiesEqual, $past(en_i) |-> ((ed_r_sq_q === ed_r_q) && (ed_r_rd_q === ed_r_q) &&
              (ed_l_sq_q === ed_l_q) && (ed_l_rd_q === ed_l_q)), clk_i, rst_ni)
  `DGS_ASSERT(FieldCopiesEqual, $past(en_i) |-> ((extent_m1_2q === c2_q.extent) &&
              (e_l_8q === c8_q.e) && (inv_a_l_12q === c12_q.inv_a)), clk_i, rst_ni)

endmodule
