// Setup and blend array.
`include "dgs_assert.svh"

module dgs_raster
  import dgs_pkg::*;
  import dgs_raster_pkg::*;
#(
    parameter int unsigned Lanes = 256
) (
    input logic clk_i,
    input logic rst_ni,
    input dgs_pkg::job_t job_i,
    input logic job_start_i,
    input logic job_flush_i,
    output logic idle_o,
    input logic [1:0] splat_valid_i,
    output logic [1:0] splat_ready_o,
    input dgs_pkg::splat_tok_t [1:0] splat_tok_i,
    output logic term_valid_o,
    output dgs_pkg::tile_seq_t term_seq_o,
    output logic pix_valid_o,
    input logic pix_ready_i,
    output dgs_pkg::pix_row_t pix_o,
    output logic perf_work_o,
    output logic perf_accept_o,
    output logic perf_pair_o,
    output logic perf_term_o
);

  localparam int unsigned Groups = TilePixels / Lanes;
  localparam int unsigned RowsPerGroup = Lanes / TileDim;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;

  // SEQUENCER
  rec2d_t slot_rec;
  tile_coord_t slot_tx, slot_ty;
  ctl_t slot_ctl;
  logic [Lanes-1:0] lane_done;
  ctl_t ctl_pipe[Stages];
  logic out_space, out_idle, capture;
  tile_t capture_tile;

  dgs_raster_ctrl #(
      .Lanes(Lanes)
  ) u_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_start_i   (job_start_i),
      .job_flush_i   (job_flush_i),
      .idle_o        (idle_o),
      .splat_valid_i (splat_valid_i),
      .splat_ready_o (splat_ready_o),
      .splat_tok_i   (splat_tok_i),
      .rec_o         (slot_rec),
      .tx_o          (slot_tx),
      .ty_o          (slot_ty),
      .ctl_o         (slot_ctl),
      .lane_done_i   (lane_done),
      .ctl_term_i    (ctl_pipe[StTerm]),
      .term_valid_o  (term_valid_o),
      .term_seq_o    (term_seq_o),
      .out_space_i   (out_space),
      .out_idle_i    (out_idle),
      .capture_o     (capture),
      .capture_tile_o(capture_tile),
      .perf_work_o   (perf_work_o),
      .perf_accept_o (perf_accept_o),
      .perf_pair_o   (perf_pair_o),
      .perf_term_o   (perf_term_o)
  );

  // SETUP
  setup_t setup;
  ctl_t   setup_ctl;

  dgs_raster_setup u_setup (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .k_sigma_i(job_i.k_sigma),
      .rec_i    (slot_rec),
      .tx_i     (slot_tx),
      .ty_i     (slot_ty),
      .ctl_i    (slot_ctl),
      .setup_o  (setup),
      .ctl_o    (setup_ctl)
  );

  // ROW GROUP REBASE
  // With fewer than 256 lanes, group g covers rows from g*Lanes/16 on. Shifting
  // the polynomial by whole rows is exact, so every build sees the same q.
  setup_t held_q, splat;
  coef_t [Groups-1:0] group_coef;

  always_ff @(posedge clk_i) begin
    if (setup_ctl.phase == '0) begin
      held_q <= setup;
    end
  end

  assign splat = (setup_ctl.phase == '0) ? setup : held_q;

  for (genvar g = 0; g < Groups; g++) begin : g_rebase
    localparam qword_t Row0 = qword_t'(g * RowsPerGroup);
    localparam qword_t Row0Sq = qword_t'(g * g * RowsPerGroup * RowsPerGroup);
    assign group_coef[g].c00 = splat.coef.c00 + splat.coef.c01 * Row0 + splat.coef.c02 * Row0Sq;
    assign group_coef[g].c10 = splat.coef.c10 + splat.coef.c11 * Row0;
    assign group_coef[g].c01 = splat.coef.c01 + splat.coef.c02 * (Row0 + Row0);
    assign group_coef[g].c20 = splat.coef.c20;
    assign group_coef[g].c11 = splat.coef.c11;
    assign group_coef[g].c02 = splat.coef.c02;
  end

  // BROADCAST REGISTER
  coef_t  coef_q;
  setup_t fields_q;

  always_ff @(posedge clk_i) begin
    coef_q   <= group_coef[(Groups>1)?GroupW'(setup_ctl.phase) : '0];
    fields_q <= splat;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Stages; s++) begin
        ctl_pipe[s] <= '0;
      end
    end else begin
      ctl_pipe[0] <= setup_ctl;
      for (int unsigned s = 1; s < Stages; s++) begin
        ctl_pipe[s] <= ctl_pipe[s-1];
      end
    end
  end

  // SHARED SPLAT FIELDS PER STAGE
  qword_t k2_q;
  logic [ShiftW-1:0] shift_q;
  logic in_range_q;
  logic [UFloat19W-1:0] opacity_m;
  fp32_t [3:0] color_w;

  dgs_delay #(
      .Width(QW + ShiftW + 1),
      .Depth(StQ)
  ) u_d_level (
      .clk_i(clk_i),
      .d_i  ({fields_q.k2, fields_q.shift, fields_q.in_range}),
      .q_o  ({k2_q, shift_q, in_range_q})
  );

  dgs_delay #(
      .Width(UFloat19W),
      .Depth(StM)
  ) u_d_opacity (
      .clk_i(clk_i),
      .d_i  (fields_q.opacity),
      .q_o  (opacity_m)
  );

  dgs_delay #(
      .Width(128),
      .Depth(StW)
  ) u_d_color (
      .clk_i(clk_i),
      .d_i  ({fields_q.depth, fields_q.blue, fields_q.green, fields_q.red}),
      .q_o  (color_w)
  );

  // LANES
  // Lane l owns pixels l, l + Lanes and so on. Its output bank entry g takes
  // the next pixel row's entry from lane l + 16, or from entry g + 1 of lane
  // l + 16 - Lanes, so the banks drain as one chain in pixel order.
  ctl_t [Stages-1:0] ctl_lanes;
  logic shift_trans, shift_sum;
  fp32_t [Lanes-1:0][Groups-1:0] trans_bank, trans_next;
  acc_pair_t [Lanes-1:0][Groups-1:0] sum_bank, sum_next;
  fp32_t [TileDim-1:0] trans_row;
  acc_pair_t [TileDim-1:0] sum_row;

  for (genvar s = 0; s < Stages; s++) begin : g_ctl
    assign ctl_lanes[s] = ctl_pipe[s];
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    localparam int unsigned Source = (l + TileDim) % Lanes;
    localparam int unsigned Step = (l + TileDim >= Lanes) ? 1 : 0;

    for (genvar g = 0; g < Groups; g++) begin : g_chain
      if (g + Step < Groups) begin : g_link
        assign trans_next[l][g] = trans_bank[Source][g+Step];
        assign sum_next[l][g]   = sum_bank[Source][g+Step];
      end else begin : g_end
        assign trans_next[l][g] = '0;
        assign sum_next[l][g]   = '0;
      end
    end

    dgs_raster_lane #(
        .Lanes(Lanes)
    ) u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .col_i        (4'(l % TileDim)),
        .row_i        (4'(l / TileDim)),
        .ctl_i        (ctl_lanes),
        .coef_i       (coef_q),
        .k2_i         (k2_q),
        .shift_i      (shift_q),
        .in_range_i   (in_range_q),
        .opacity_i    (opacity_m),
        .color_i      (color_w),
        .alpha_cap_i  (job_i.alpha_cap),
        .alpha_min_i  (job_i.alpha_min),
        .t_term_i     (job_i.t_term),
        .done_o       (lane_done[l]),
        .shift_trans_i(shift_trans),
        .shift_sum_i  (shift_sum),
        .trans_next_i (trans_next[l]),
        .sum_next_i   (sum_next[l]),
        .trans_bank_o (trans_bank[l]),
        .sum_bank_o   (sum_bank[l])
    );
  end

  for (genvar c = 0; c < TileDim; c++) begin : g_row
    assign trans_row[c] = trans_bank[c][0];
    assign sum_row[c]   = sum_bank[c][0];
  end

  // OUTPUT BUFFER
  dgs_raster_out #(
      .Lanes(Lanes)
  ) u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (job_flush_i || job_start_i),
      .capture_i     (capture),
      .capture_tile_i(capture_tile),
      .ctl_trans_i   (ctl_pipe[StT]),
      .ctl_acc_i     (ctl_pipe[StAcc]),
      .trans_row_i   (trans_row),
      .sum_row_i     (sum_row),
      .shift_trans_o (shift_trans),
      .shift_sum_o   (shift_sum),
      .space_o       (out_space),
      .idle_o        (out_idle),
      .pix_valid_o   (pix_valid_o),
      .pix_ready_i   (pix_ready_i),
      .pix_o         (pix_o)
  );

  logic unused_fields;
  assign unused_fields = ^{job_i, fields_q.coef};

  // ASSERTIONS
  `DGS_ASSERT(LanesDivide, (TilePixels % Lanes == 0) && (Lanes >= TileDim) && (Groups <= 4), clk_i,
              rst_ni)
  `DGS_ASSERT(TermPulse, term_valid_o |=> !term_valid_o, clk_i, rst_ni)
  `DGS_ASSERT(
      SplatHold0,
      (splat_valid_i[0] && !splat_ready_o[0] && !job_flush_i) |=> (job_flush_i || (splat_valid_i[0] && $stable
      (splat_tok_i[0]))), clk_i, rst_ni)
  `DGS_ASSERT(
      SplatHold1,
      (splat_valid_i[1] && !splat_ready_o[1] && !job_flush_i) |=> (job_flush_i || (splat_valid_i[1] && $stable
      (splat_tok_i[1]))), clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(PixValidKnown, pix_valid_o, clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(TermKnown, term_valid_o, clk_i, rst_ni)

endmodule
