// Projection of one Gaussian-view per clock in binary32.
`include "dgs_assert.svh"

module dgs_project
  import dgs_pkg::*;
  import dgs_front_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  dgs_pkg::job_t       job_i,
    input  logic                job_start_i,
    input  logic                job_flush_i,
    output logic                idle_o,
    input  logic                geo_valid_i,
    output logic                geo_ready_o,
    input  dgs_pkg::gauss_geo_t geo_i,
    output logic                proj_valid_o,
    input  logic                proj_ready_i,
    output dgs_pkg::proj_t      proj_o,
    output logic                perf_proj_o,
    output logic                perf_cull_o
);

  // The operator pipelines never stall, so an input is taken only while the output buffer
  // has a free entry for it and for every item already in flight.
  localparam int unsigned BufDepth = 1 << $clog2(ProjLat + 8);
  localparam int unsigned CreditW = $clog2(BufDepth + 1);
  localparam int unsigned SetupCycles = 1 + max2(FpCvtLat + FpAddLat, FpMulLat) + 1;
  localparam int unsigned SetupW = $clog2(SetupCycles + 1);
  localparam int unsigned ViewDimFixW = ViewDimW + 1;
  localparam int unsigned ReachW = ViewDimW + 2;
  localparam int unsigned JwLat = ProjJacobianLat + FpMulSplitLat - FpMulLat;  // split products

  // JOB FIELDS
  // Taken in every clock, since the control unit holds the job from the clock
  // before the start pulse to the end of the job. No job path runs from the
  // control unit straight into an operator's first stage.
  proj_job_t job_q;

  always_ff @(posedge clk_i) begin
    for (int v = 0; v < 2; v++) begin
      job_q.view[v].view_matrix <= job_i.view[v].view_matrix;
      job_q.view[v].fx <= job_i.view[v].fx;
      job_q.view[v].fy <= job_i.view[v].fy;
      job_q.view[v].cx <= job_i.view[v].cx;
      job_q.view[v].cy <= job_i.view[v].cy;
    end
    job_q.plane_en   <= job_i.plane_en;
    job_q.planes     <= job_i.planes;
    job_q.width      <= job_i.width;
    job_q.height     <= job_i.height;
    job_q.dilation   <= job_i.dilation;
    job_q.k_sigma    <= job_i.k_sigma;
    job_q.near_plane <= job_i.near_plane;
    job_q.alpha_min  <= job_i.alpha_min;
    job_q.guard_band <= job_i.guard_band;
  end

  // JOB SETUP
  // Job constants come from operators with static inputs, which settle during this window
  // after the job fields are loaded.
  logic [SetupW-1:0] setup_count_q;
  logic setup_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_count_q <= '0;
    end else if (job_start_i) begin
      setup_count_q <= SetupW'(SetupCycles);
    end else if (setup_count_q != '0) begin
      setup_count_q <= setup_count_q - 1'b1;
    end
  end

  assign setup_busy = setup_count_q != '0;

  fp32_t width_f, height_f, width_guard, height_guard, guard_neg, dilation_sq;

  dgs_fix_to_fp32 #(
      .Width   (ViewDimFixW),
      .FracBits(0)
  ) u_width_f (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .fix_i ({1'b0, job_q.width}),
      .f_o   (width_f)
  );

  dgs_fix_to_fp32 #(
      .Width   (ViewDimFixW),
      .FracBits(0)
  ) u_height_f (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .fix_i ({1'b0, job_q.height}),
      .f_o   (height_f)
  );

  dgs_fp32_add u_width_guard (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (width_f),
      .b_i   (job_q.guard_band),
      .y_o   (width_guard)
  );

  dgs_fp32_add u_height_guard (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (height_f),
      .b_i   (job_q.guard_band),
      .y_o   (height_guard)
  );

  dgs_fp32_mul u_dilation_sq (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (job_q.dilation),
      .b_i   (job_q.dilation),
      .y_o   (dilation_sq)
  );

  assign guard_neg = fp_neg(job_q.guard_band);

  // CREDITS AND INPUT
  typedef struct packed {
    gauss_idx_t idx;
    logic       view;
    logic       last;
    logic       nonfinite;
    fp32_t      opacity;
  } meta_t;

  logic accept, pop;
  logic [CreditW-1:0] credit_q;
  logic in_valid_q;
  meta_t in_q;
  fp32_t [2:0] in_pos_q;
  fp32_t [2:0] world_pos_q, world_scale_q;
  fp32_t [3:0] world_rot_q;

  assign geo_ready_o = job_flush_i || (!setup_busy && (credit_q < CreditW'(BufDepth)));
  assign accept = geo_valid_i && geo_ready_o && !job_flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q   <= '0;
      in_valid_q <= 1'b0;
    end else if (job_flush_i) begin
      credit_q   <= '0;
      in_valid_q <= 1'b0;
    end else begin
      credit_q   <= credit_q + CreditW'(accept) - CreditW'(pop);
      in_valid_q <= accept;
    end
  end

  // The world operands load for view 0 only. A view-1 item then meets the held operands, so
  // the world pipe hands it view 0's result without computing it again.
  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_q.idx       <= geo_i.idx;
      in_q.view      <= geo_i.view;
      in_q.last      <= geo_i.last;
      in_q.nonfinite <= geo_i.nonfinite;
      in_q.opacity   <= geo_i.opacity;
      in_pos_q       <= geo_i.pos;
    end
    if (accept && !geo_i.view) begin
      world_pos_q   <= geo_i.pos;
      world_scale_q <= geo_i.scale;
      world_rot_q   <= geo_i.rot;
    end
  end

  // VALID PIPE
  logic out_push;

  dgs_valid_delay #(
      .Depth(ProjLat)
  ) u_valid_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(job_flush_i),
      .valid_i(in_valid_q),
      .valid_o(out_push)
  );

  // WORLD AND VIEW PARTS
  fp32_t [2:0][2:0] rs, rs_merge;
  fp32_t [1:0][2:0] jw, jw_merge;
  fp32_t depth;
  fp32_t mean_u, mean_v;
  logic plane_cull;

  dgs_project_world u_world (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .plane_en_i  (job_q.plane_en),
      .planes_i    (job_q.planes),
      .pos_i       (world_pos_q),
      .scale_i     (world_scale_q),
      .rot_i       (world_rot_q),
      .rs_o        (rs),
      .plane_cull_o(plane_cull)
  );

  dgs_project_view #(
      .JwLat(JwLat)
  ) u_view (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .view_params_i(job_q.view),
      .view_i(in_q.view),
      .pos_i (in_pos_q),
      .z_o   (depth),
      .u_o   (mean_u),
      .v_o   (mean_v),
      .jw_o  (jw)
  );

  dgs_delay #(
      .Width(9 * 32),
      .Depth(ProjMergeLat - ProjWorldLat)
  ) u_rs_merge (
      .clk_i(clk_i),
      .d_i  (rs),
      .q_o  (rs_merge)
  );

  dgs_delay #(
      .Width(6 * 32),
      .Depth(ProjMergeLat - JwLat)
  ) u_jw_merge (
      .clk_i(clk_i),
      .d_i  (jw),
      .q_o  (jw_merge)
  );

  // COVARIANCE, CONIC AND RADIUS
  fp32_t det, conic_a, conic_r, conic_e;
  logic [RadiusW-1:0] radius;

  dgs_project_cov u_cov (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .jw_i         (jw_merge),
      .rs_i         (rs_merge),
      .dilation_i   (job_q.dilation),
      .dilation_sq_i(dilation_sq),
      .k_sigma_i    (job_q.k_sigma),
      .det_o        (det),
      .conic_a_o    (conic_a),
      .conic_r_o    (conic_r),
      .conic_e_o    (conic_e),
      .radius_o     (radius)
  );

  // NEAR, GUARD, DETERMINANT AND ALPHA TESTS
  logic near_lt, near_eq, near_unordered;
  logic near_q, det_bad_q, alpha_q;
  logic [3:0] guard_lt, guard_eq, guard_unordered;
  logic guard_q;
  logic alpha_lt, alpha_eq, alpha_unordered;
  fp32_t [3:0] guard_a, guard_b;
  logic unused_flags;

  dgs_fp32_cmp u_near (
      .a_i        (depth),
      .b_i        (job_q.near_plane),
      .lt_o       (near_lt),
      .eq_o       (near_eq),
      .unordered_o(near_unordered)
  );

  // u < -g, W + g < u, v < -g, H + g < v
  assign guard_a = {height_guard, mean_v, width_guard, mean_u};
  assign guard_b = {mean_v, guard_neg, mean_u, guard_neg};

  for (genvar i = 0; i < 4; i++) begin : g_guard
    dgs_fp32_cmp u_guard (
        .a_i        (guard_a[i]),
        .b_i        (guard_b[i]),
        .lt_o       (guard_lt[i]),
        .eq_o       (guard_eq[i]),
        .unordered_o(guard_unordered[i])
    );
  end

  dgs_fp32_cmp u_alpha (
      .a_i        (in_q.opacity),
      .b_i        (job_q.alpha_min),
      .lt_o       (alpha_lt),
      .eq_o       (alpha_eq),
      .unordered_o(alpha_unordered)
  );

  assign unused_flags = near_eq ^ near_unordered ^ (|guard_eq) ^ (|guard_unordered) ^ alpha_eq ^
      alpha_unordered ^ (^det[22:0]);

  always_ff @(posedge clk_i) begin
    near_q    <= near_lt;
    guard_q   <= |guard_lt;
    det_bad_q <= !fp_is_positive_finite(det[31:23]);
    alpha_q   <= alpha_lt;
  end

  // OFFSCREEN TEST
  // The reach W + r and H + r and the radius are small integers, so the compares are exact.
  fp32_t radius_f, reach_x_f, reach_y_f;
  logic [ReachW-1:0] radius_q, reach_x_q, reach_y_q;
  fp32_t u_at_reach, v_at_reach;
  logic [3:0] off_lt, off_eq, off_unordered;
  fp32_t [3:0] off_a, off_b;
  logic offscreen_q;
  logic unused_off_flags;

  always_ff @(posedge clk_i) begin
    radius_q  <= ReachW'(radius);
    reach_x_q <= ReachW'(job_q.width) + ReachW'(radius);
    reach_y_q <= ReachW'(job_q.height) + ReachW'(radius);
  end

  dgs_fix_to_fp32 #(
      .Width   (ReachW),
      .FracBits(0)
  ) u_radius_f (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .fix_i (radius_q),
      .f_o   (radius_f)
  );

  dgs_fix_to_fp32 #(
      .Width   (ReachW),
      .FracBits(0)
  ) u_reach_x (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .fix_i (reach_x_q),
      .f_o   (reach_x_f)
  );

  dgs_fix_to_fp32 #(
      .Width   (ReachW),
      .FracBits(0)
  ) u_reach_y (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .fix_i (reach_y_q),
      .f_o   (reach_y_f)
  );

  dgs_delay #(
      .Width(64),
      .Depth(ProjRadiusLat + 1 + FpCvtLat - ProjMeanLat)
  ) u_mean_to_reach (
      .clk_i(clk_i),
      .d_i  ({mean_v, mean_u}),
      .q_o  ({v_at_reach, u_at_reach})
  );

  // u < -r, W + r < u, v < -r, H + r < v
  assign off_a = {reach_y_f, v_at_reach, reach_x_f, u_at_reach};
  assign off_b = {v_at_reach, fp_neg(radius_f), u_at_reach, fp_neg(radius_f)};

  for (genvar i = 0; i < 4; i++) begin : g_offscreen
    dgs_fp32_cmp u_off (
        .a_i        (off_a[i]),
        .b_i        (off_b[i]),
        .lt_o       (off_lt[i]),
        .eq_o       (off_eq[i]),
        .unordered_o(off_unordered[i])
    );
  end

  assign unused_off_flags = (|off_eq) ^ (|off_unordered);

  always_ff @(posedge clk_i) begin
    offscreen_q <= |off_lt;
  end

  // ALIGN TO OUTPUT
  logic near_out, guard_out, det_out, alpha_out, plane_out;
  fp32_t depth_out, u_out, v_out, conic_a_out, conic_r_out, conic_e_out;
  logic [RadiusW-1:0] radius_out;
  meta_t meta_out;

  dgs_delay #(
      .Width(1),
      .Depth(ProjLat - ProjPlaneLat)
  ) u_plane_out (
      .clk_i(clk_i),
      .d_i  (plane_cull),
      .q_o  (plane_out)
  );

  dgs_delay #(
      .Width(1),
      .Depth(ProjLat - ProjXyzLat - 1)
  ) u_near_out (
      .clk_i(clk_i),
      .d_i  (near_q),
      .q_o  (near_out)
  );

  dgs_delay #(
      .Width(1),
      .Depth(ProjLat - ProjMeanLat - 1)
  ) u_guard_out (
      .clk_i(clk_i),
      .d_i  (guard_q),
      .q_o  (guard_out)
  );

  dgs_delay #(
      .Width(1),
      .Depth(ProjLat - ProjMergeLat - CovDetLat - 1)
  ) u_det_out (
      .clk_i(clk_i),
      .d_i  (det_bad_q),
      .q_o  (det_out)
  );

  dgs_delay #(
      .Width(1),
      .Depth(ProjLat - 1)
  ) u_alpha_out (
      .clk_i(clk_i),
      .d_i  (alpha_q),
      .q_o  (alpha_out)
  );

  dgs_delay #(
      .Width(32),
      .Depth(ProjLat - ProjXyzLat)
  ) u_depth_out (
      .clk_i(clk_i),
      .d_i  (depth),
      .q_o  (depth_out)
  );

  dgs_delay #(
      .Width(64),
      .Depth(1)
  ) u_mean_out (
      .clk_i(clk_i),
      .d_i  ({v_at_reach, u_at_reach}),
      .q_o  ({v_out, u_out})
  );

  dgs_delay #(
      .Width(32),
      .Depth(ProjLat - ProjMergeLat - CovALat)
  ) u_conic_a_out (
      .clk_i(clk_i),
      .d_i  (conic_a),
      .q_o  (conic_a_out)
  );

  dgs_delay #(
      .Width(32),
      .Depth(ProjLat - ProjMergeLat - CovRLat)
  ) u_conic_r_out (
      .clk_i(clk_i),
      .d_i  (conic_r),
      .q_o  (conic_r_out)
  );

  dgs_delay #(
      .Width(32),
      .Depth(ProjLat - ProjMergeLat - CovELat)
  ) u_conic_e_out (
      .clk_i(clk_i),
      .d_i  (conic_e),
      .q_o  (conic_e_out)
  );

  dgs_delay #(
      .Width(RadiusW),
      .Depth(ProjLat - ProjRadiusLat)
  ) u_radius_out (
      .clk_i(clk_i),
      .d_i  (radius),
      .q_o  (radius_out)
  );

  dgs_delay #(
      .Width($bits(meta_t)),
      .Depth(ProjLat)
  ) u_meta_out (
      .clk_i(clk_i),
      .d_i  (in_q),
      .q_o  (meta_out)
  );

  // CULL REASON, first that applies
  cull_e cull;

  always_comb begin
    if (meta_out.nonfinite) begin
      cull = CullNonFinite;
    end else if (plane_out) begin
      cull = CullPlane;
    end else if (near_out) begin
      cull = CullNear;
    end else if (guard_out) begin
      cull = CullGuard;
    end else if (det_out) begin
      cull = CullDet;
    end else if (alpha_out) begin
      cull = CullAlpha;
    end else if (offscreen_q) begin
      cull = CullOffscreen;
    end else begin
      cull = CullNone;
    end
  end

  proj_t out_record;

  always_comb begin
    out_record.idx     = meta_out.idx;
    out_record.view    = meta_out.view;
    out_record.last    = meta_out.last;
    out_record.cull    = cull;
    out_record.mean_x  = u_out;
    out_record.mean_y  = v_out;
    out_record.depth   = depth_out;
    out_record.conic_a = conic_a_out;
    out_record.conic_r = conic_r_out;
    out_record.conic_e = conic_e_out;
    out_record.opacity = meta_out.opacity;
    out_record.radius  = radius_out;
  end

  // OUTPUT BUFFER
  logic buf_valid;
  logic [CreditW-1:0] buf_count;

  dgs_front_outbuf #(
      .Width($bits(proj_t)),
      .Depth(BufDepth)
  ) u_outbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (job_flush_i),
      .push_i     (out_push),
      .push_data_i(out_record),
      .out_valid_o(buf_valid),
      .out_ready_i(proj_ready_i),
      .out_data_o (proj_o),
      .count_o    (buf_count)
  );

  assign proj_valid_o = buf_valid && !job_flush_i;
  assign pop = proj_valid_o && proj_ready_i;

  assign perf_proj_o = pop;
  assign perf_cull_o = pop && (proj_o.cull != CullNone);

  assign idle_o = (credit_q == '0) && !setup_busy;

  // Scene and output fields of the job belong to other units
  logic unused_job;
  assign unused_job = ^job_i;

  // ASSERTIONS
  `DGS_ASSERT(CreditInRange, credit_q <= CreditW'(BufDepth), clk_i, rst_ni)
  `DGS_ASSERT(BufferWithinCredit, buf_count <= credit_q, clk_i, rst_ni)
  `DGS_ASSERT(
      ProjHold,
      (proj_valid_o && !proj_ready_i && !job_flush_i) |=> (job_flush_i || (proj_valid_o && $stable
      (proj_o))), clk_i, rst_ni)
  `DGS_ASSERT(
      GeoHold,
      (geo_valid_i && !geo_ready_o && !job_flush_i) |=> (job_flush_i || (geo_valid_i && $stable
      (geo_i))), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(AcceptDuringSetup, accept && setup_busy, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(StartWhileBusy, job_start_i && (credit_q != '0), clk_i, rst_ni)
  `DGS_ASSERT(JobHeld, !idle_o |-> $stable(job_q), clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(ProjKnown,
                    proj_valid_o ? {proj_o.idx, proj_o.view, proj_o.last, proj_o.cull} : '0, clk_i,
                    rst_ni)

  if (JwLat > ProjMergeLat) begin : g_merge_check
    $error("dgs_project: J times W arrives after the merge");
  end

endmodule
