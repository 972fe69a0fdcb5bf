// Tile coverage of packed 2D records, shared by the count and scatter passes.
`include "dgs_assert.svh"

module dgs_binner_cover
  import dgs_pkg::*;
  import dgs_binner_pkg::*;
#(
    parameter int unsigned RowLanes = 4,
    parameter int unsigned UserW = 8,
    localparam int unsigned RowLat = 43
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  fp32_t                      k_sigma_i,
    input  tile_coord_t                tiles_x_i,
    input  tile_coord_t                tiles_y_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    // Colors, opacity and depth pass by in the user field
    /* verilator lint_off UNUSEDSIGNAL */
    input  rec2d_t                     in_rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [   UserW-1:0] in_user_i,
    // Pass two takes a second record with every take and splits the lanes in halves
    input  logic                       in_pair_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rec2d_t                     in_rec_b_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [   UserW-1:0] in_user_b_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic        [   UserW-1:0] out_user_o,
    output logic        [   UserW-1:0] out_user_b_o,      // record of the upper lanes
    output logic                       out_last_o,        // final row group of the record
    output logic        [RowLanes-1:0] out_span_valid_o,
    output tile_coord_t [RowLanes-1:0] out_ty_o,
    output tile_coord_t [RowLanes-1:0] out_tx_lo_o,
    output tile_coord_t [RowLanes-1:0] out_tx_hi_o
);

  localparam int unsigned Records = 2;
  localparam int unsigned HalfLanes = RowLanes / 2;
  localparam int unsigned RecipLat = MantW + 1;
  localparam int unsigned SqrtLat = MantW;
  localparam int unsigned TileShift = FixFrac + 4;
  localparam fix_t One = fix_t'(1) <<< FixFrac;
  localparam fix_t Half = One >>> 1;

  logic en;
  logic setup_en;

  // LEVEL, k^2 (1 + 2^-8), from the job
  cf_t k_q, level_q;
  cf_prod_t k2_part_q;
  cf_t k2;
  logic [MantW:0] level_sum;
  assign k2 = cf_mul_norm(k2_part_q);
  assign level_sum = {1'b0, k2.mant} + (MantW + 1)'(k2.mant >> 8);
  always_ff @(posedge clk_i) begin
    k_q <= cf_from_fp32(k_sigma_i);
    k2_part_q <= cf_mul_part(k_q, k_q);
    level_q.zero <= k2.zero;
    level_q.sign <= k2.sign;
    level_q.exp <= level_sum[MantW] ? k2.exp + 1'b1 : k2.exp;
    level_q.mant <= level_sum[MantW] ? level_sum[MantW:1] : level_sum[MantW-1:0];
  end

  // DECODE
  typedef struct packed {
    logic [UserW:0] user;    // pair flag over the caller's field
    fix_t           u;
    fix_t           v;
    cf_t            r;
    cf_t            e;
    tile_coord_t    row_lo;
    tile_coord_t    row_hi;
    tile_coord_t    col_lo;
    tile_coord_t    col_hi;
    logic           empty;
  } setup_t;

  // PER-RECORD SET-UP, the second one serves pass two only
  typedef struct packed {
    setup_t s;
    cf_t    inv_a;
    cf_t    shear;
  } issue_t;

  rec2d_t [Records-1:0] in_rec;
  logic [Records-1:0][UserW-1:0] in_user;
  issue_t [Records-1:0] issue_in;
  cf_t [Records-1:0] extent_out;
  logic [Records-1:0] issue_in_valid;
  assign in_rec  = {in_rec_b_i, in_rec_i};
  assign in_user = {in_user_b_i, in_user_i};

  for (genvar p = 0; p < Records; p++) begin : g_setup
    // INPUT REGISTER, fields used by the coverage only
    typedef struct packed {
      fp32_t               mean_x;
      fp32_t               mean_y;
      logic [Float24W-1:0] conic_a;
      logic [Float24W-1:0] conic_r;
      logic [Float24W-1:0] conic_e;
      logic [RadiusW-1:0]  radius;
      logic                valid;
    } in_fields_t;

    logic s0_valid_q;
    in_fields_t in_q;
    logic [UserW:0] s0_user_q;

    always_ff @(posedge clk_i) begin
      if (setup_en) begin
        in_q <= '{
            mean_x: in_rec[p].mean_x,
            mean_y: in_rec[p].mean_y,
            conic_a: in_rec[p].conic_a,
            conic_r: in_rec[p].conic_r,
            conic_e: in_rec[p].conic_e,
            radius: in_rec[p].radius,
            valid: in_rec[p].valid
        };
        s0_user_q <= {in_pair_i, in_user[p]};
      end
    end

    logic s1_valid_q;
    logic [UserW:0] s1_user_q;
    cf_t s1_a_q, s1_r_q, s1_e_q;
    fix_t s1_u_q, s1_v_q, s1_rad_q;
    logic s1_rec_valid_q;

    always_ff @(posedge clk_i) begin
      if (setup_en) begin
        s1_user_q <= s0_user_q;
        s1_a_q <= cf_from_f24(in_q.conic_a);
        s1_r_q <= cf_from_f24(in_q.conic_r);
        s1_e_q <= cf_from_f24(in_q.conic_e);
        s1_u_q <= fp32_to_fix(in_q.mean_x);
        s1_v_q <= fp32_to_fix(in_q.mean_y);
        s1_rad_q <= fix_t'(in_q.radius) <<< FixFrac;
        s1_rec_valid_q <= in_q.valid;
      end
    end

    // BOUNDING RECTANGLE, tiles whose pixel centres lie within the radius
    function automatic fix_t lo_tile(input fix_t centre, input fix_t rad);
      return (centre - rad - Half - (fix_t'(15) <<< FixFrac) + ((fix_t'(16) <<< FixFrac) - 1))
          >>> TileShift;
    endfunction

    function automatic fix_t hi_tile(input fix_t centre, input fix_t rad);
      return (centre + rad - Half) >>> TileShift;
    endfunction

    fix_t row_lo, row_hi, col_lo, col_hi;
    assign row_lo = lo_tile(s1_v_q, s1_rad_q);
    assign row_hi = hi_tile(s1_v_q, s1_rad_q);
    assign col_lo = lo_tile(s1_u_q, s1_rad_q);
    assign col_hi = hi_tile(s1_u_q, s1_rad_q);

    setup_t s2;
    always_comb begin
      s2.user = s1_user_q;
      s2.u = s1_u_q;
      s2.v = s1_v_q;
      s2.r = s1_r_q;
      s2.e = s1_e_q;
      s2.row_lo = (row_lo < 0) ? '0 : tile_coord_t'(row_lo);
      s2.row_hi = (row_hi >= fix_t'(tiles_y_i)) ? tiles_y_i - 1'b1 : tile_coord_t'(row_hi);
      s2.col_lo = (col_lo < 0) ? '0 : tile_coord_t'(col_lo);
      s2.col_hi = (col_hi >= fix_t'(tiles_x_i)) ? tiles_x_i - 1'b1 : tile_coord_t'(col_hi);
      s2.empty  = !s1_rec_valid_q || (row_hi < 0) || (col_hi < 0) ||
          (row_lo >= fix_t'(tiles_y_i)) || (col_lo >= fix_t'(tiles_x_i)) ||
          (row_lo > row_hi) || (col_lo > col_hi);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s0_valid_q <= 1'b0;
        s1_valid_q <= 1'b0;
      end else if (setup_en) begin
        s0_valid_q <= in_valid_i && (p == 0 || in_pair_i);
        s1_valid_q <= s0_valid_q;
      end
    end

    // RECIPROCALS OF a AND e
    cf_t inv_a, inv_e;

    dgs_binner_recip u_recip_a (
        .clk_i(clk_i),
        .en_i (setup_en),
        .a_i  (s1_a_q),
        .y_o  (inv_a)
    );

    dgs_binner_recip u_recip_e (
        .clk_i(clk_i),
        .en_i (setup_en),
        .a_i  (s1_e_q),
        .y_o  (inv_e)
    );

    setup_t s26;
    logic   s26_valid;

    dgs_binner_delay #(
        .Width($bits(setup_t)),
        .Depth(RecipLat)
    ) u_recip_delay (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (setup_en),
        .valid_i(s1_valid_q),
        .d_i    (s2),
        .valid_o(s26_valid),
        .q_o    (s26)
    );

    // EXTENT AND SHEAR
    // X^2 = level (r^2 / e + 1 / a) and shear = r level / e
    cf_prod_t r2_part_q, kie_part_q, t1_part_q, shear_part_q, x2_part_q;
    cf_t r2_q, kie_q, t1_q, shear_q, sxx_q, x2_q, inv_a_27q, inv_a_28q, inv_a_29q, inv_a_30q;
    cf_t inv_e_27q, inv_e_28q;
    cf_sum_t sxx_sum_q;
    setup_t s27_q, s28_q, s29_q, s30_q, s31_q, s32_q, s33_q, s34_q;
    logic [7:0] sv_q;
    cf_t shear_31q, shear_32q, shear_33q, shear_34q;

    always_ff @(posedge clk_i) begin
      if (setup_en) begin
        r2_part_q <= cf_mul_part(s26.r, s26.r);
        kie_part_q <= cf_mul_part(level_q, inv_e);
        inv_a_27q <= inv_a;
        inv_e_27q <= inv_e;
        s27_q <= s26;

        r2_q <= cf_mul_norm(r2_part_q);
        kie_q <= cf_mul_norm(kie_part_q);
        inv_a_28q <= inv_a_27q;
        inv_e_28q <= inv_e_27q;
        s28_q <= s27_q;

        t1_part_q <= cf_mul_part(r2_q, inv_e_28q);
        shear_part_q <= cf_mul_part(s28_q.r, kie_q);
        inv_a_29q <= inv_a_28q;
        s29_q <= s28_q;

        t1_q <= cf_mul_norm(t1_part_q);
        shear_q <= cf_mul_norm(shear_part_q);
        inv_a_30q <= inv_a_29q;
        s30_q <= s29_q;

        sxx_sum_q <= cf_add_align(t1_q, inv_a_30q);
        shear_31q <= shear_q;
        s31_q <= s30_q;

        sxx_q <= cf_add_norm(sxx_sum_q);
        shear_32q <= shear_31q;
        s32_q <= s31_q;

        x2_part_q <= cf_mul_part(level_q, sxx_q);
        shear_33q <= shear_32q;
        s33_q <= s32_q;

        x2_q <= cf_mul_norm(x2_part_q);
        shear_34q <= shear_33q;
        s34_q <= s33_q;
      end
    end

    // inv_a rides along with the setup fields from here on
    cf_t inv_a_31q, inv_a_32q, inv_a_33q, inv_a_34q;
    always_ff @(posedge clk_i) begin
      if (setup_en) begin
        inv_a_31q <= inv_a_30q;
        inv_a_32q <= inv_a_31q;
        inv_a_33q <= inv_a_32q;
        inv_a_34q <= inv_a_33q;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sv_q <= '0;
      end else if (setup_en) begin
        sv_q <= {sv_q[6:0], s26_valid};
      end
    end

    // X
    cf_t extent;

    dgs_binner_sqrt u_sqrt_x (
        .clk_i(clk_i),
        .en_i (setup_en),
        .a_i  (x2_q),
        .y_o  (extent)
    );

    issue_t issue_out, issue_d;
    assign issue_d = '{s: s34_q, inv_a: inv_a_34q, shear: shear_34q};

    dgs_binner_delay #(
        .Width($bits(issue_t)),
        .Depth(SqrtLat)
    ) u_sqrt_delay (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (setup_en),
        .valid_i(sv_q[7]),
        .d_i    (issue_d),
        .valid_o(issue_in_valid[p]),
        .q_o    (issue_out)
    );
    assign issue_in[p]   = issue_out;
    assign extent_out[p] = extent;
  end

  // ROW GROUP ISSUE
  // Lanes come in two halves. A single record fills both halves with
  // consecutive rows, and a pair gives each record its own half.
  logic issue_valid_q, issue_pair_q, issue_last;
  issue_t [1:0] issue_q;
  cf_t [1:0] issue_extent_q;
  tile_coord_t [1:0] row_next_q;
  logic [1:0] half_done;
  tile_coord_t step;
  logic take_pair;

  assign take_pair = issue_in[0].s.user[UserW];
  assign step = issue_pair_q ? tile_coord_t'(HalfLanes) : tile_coord_t'(RowLanes);
  for (genvar h = 0; h < 2; h++) begin : g_half
    assign half_done[h] = issue_q[h].s.empty ||
        ({1'b0, row_next_q[h]} + {1'b0, step} > {1'b0, issue_q[h].s.row_hi});
  end
  assign issue_last = &half_done;
  assign setup_en   = en && (!issue_valid_q || issue_last);
  assign in_ready_o = setup_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else if (setup_en) begin
      issue_valid_q <= issue_in_valid[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup_en) begin
      issue_pair_q <= take_pair;
      issue_q[0] <= issue_in[0];
      issue_extent_q[0] <= extent_out[0];
      row_next_q[0] <= issue_in[0].s.row_lo;
      if (take_pair) begin
        issue_q[1] <= issue_in[1];
        issue_extent_q[1] <= extent_out[1];
        row_next_q[1] <= issue_in[1].s.row_lo;
      end else begin
        issue_q[1] <= issue_in[0];
        issue_extent_q[1] <= extent_out[0];
        row_next_q[1] <= issue_in[0].s.row_lo + tile_coord_t'(HalfLanes);
      end
    end else if (en) begin
      row_next_q[0] <= row_next_q[0] + step;
      row_next_q[1] <= row_next_q[1] + step;
    end
  end

  // ROW LANES
  logic [RowLanes-1:0] lane_valid;
  tile_coord_t [RowLanes-1:0] lane_ty;

  for (genvar l = 0; l < RowLanes; l++) begin : g_lane
    localparam int unsigned H = l / HalfLanes;
    localparam int unsigned J = l % HalfLanes;
    assign lane_ty[l] = row_next_q[H] + tile_coord_t'(J);
    assign lane_valid[l] = issue_valid_q && !issue_q[H].s.empty &&
        ({1'b0, row_next_q[H]} + (TileCoordW + 1)'(J) <= {1'b0, issue_q[H].s.row_hi});

    dgs_binner_cover_row u_row (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en),
        .valid_i (lane_valid[l]),
        .ty_i    (lane_ty[l]),
        .col_lo_i(issue_q[H].s.col_lo),
        .col_hi_i(issue_q[H].s.col_hi),
        .u_i     (issue_q[H].s.u),
        .v_i     (issue_q[H].s.v),
        .r_i     (issue_q[H].s.r),
        .e_i     (issue_q[H].s.e),
        .inv_a_i (issue_q[H].inv_a),
        .level_i (level_q),
        .extent_i(issue_extent_q[H]),
        .shear_i (issue_q[H].shear),
        .valid_o (out_span_valid_o[l]),
        .tx_lo_o (out_tx_lo_o[l]),
        .tx_hi_o (out_tx_hi_o[l])
    );
  end

  // GROUP FIELDS alongside the lanes
  typedef struct packed {
    logic [UserW-1:0]           user;
    logic [UserW-1:0]           user_b;
    logic                       last;
    tile_coord_t [RowLanes-1:0] ty;
  } group_t;

  group_t group_out, group_d;
  assign group_d = '{
          user: issue_q[0].s.user[UserW-1:0],
          user_b: issue_q[1].s.user[UserW-1:0],
          last: issue_last,
          ty: lane_ty
      };

  dgs_binner_delay #(
      .Width($bits(group_t)),
      .Depth(RowLat)
  ) u_group_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en),
      .valid_i(issue_valid_q),
      .d_i    (group_d),
      .valid_o(out_valid_o),
      .q_o    (group_out)
  );

  assign out_user_o = group_out.user;
  assign out_user_b_o = group_out.user_b;
  assign out_last_o = group_out.last;
  assign out_ty_o = group_out.ty;

  // The whole datapath advances together and stalls on the consumer
  assign en = !out_valid_o || out_ready_i;

  `DGS_ASSERT_HANDSHAKE(out_hs, out_valid_o, out_ready_i, {out_user_o, out_user_b_o, out_last_o,
                                                           out_span_valid_o, out_tx_lo_o,
                                                           out_tx_hi_o}, clk_i, rst_ni)

  // Both set-ups advance together, and the second one holds a record only beside a pair
  `DGS_ASSERT_NEVER(pair_alone, issue_in_valid[1] && !(issue_in_valid[0] && take_pair), clk_i,
                    rst_ni)
  `DGS_ASSERT(pair_issue,
              (setup_en && issue_in_valid[0] && take_pair) |=> (issue_pair_q && issue_valid_q),
              clk_i, rst_ni)
  for (genvar l = 0; l < RowLanes; l++) begin : g_lane_check
    `DGS_ASSERT(lane_rows,
                lane_valid[l] |-> ((lane_ty[l] >= issue_q[l/HalfLanes].s.row_lo) &&
                                   (lane_ty[l] <= issue_q[l/HalfLanes].s.row_hi)),
                clk_i, rst_ni)
  end
  `DGS_ASSERT(
      single_halves,
      (issue_valid_q && !issue_pair_q) |-> ((row_next_q[1] == row_next_q[0] + tile_coord_t'(HalfLanes)) && (issue_q[1] == issue_q[0])),
      clk_i, rst_ni)
  for (genvar l = 0; l < RowLanes; l++) begin : g_check
    `DGS_ASSERT(span_order,
                (out_valid_o && out_span_valid_o[l]) |-> (out_tx_lo_o[l] <= out_tx_hi_o[l]), clk_i,
                rst_ni)
  end

endmodule
