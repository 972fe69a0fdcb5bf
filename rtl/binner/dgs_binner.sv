// Tile binner: record packing, coverage counts, band planning and key scatter.
`include "dgs_assert.svh"

module dgs_binner #(
    parameter int unsigned WcbSets = 16  // write-combining sets per bank
) (
    input logic clk_i,
    input logic rst_ni,
    input dgs_pkg::job_t job_i,
    input logic job_start_i,
    input logic job_flush_i,
    output logic idle_o,
    input logic proj_valid_i,
    output logic proj_ready_o,
    input dgs_pkg::proj_t proj_i,
    input logic color_valid_i,
    output logic color_ready_o,
    input dgs_pkg::color_t color_i,
    // memory port client, reads
    output logic mem_rd_req_valid_o,
    input logic mem_rd_req_ready_i,
    output dgs_pkg::rd_req_t mem_rd_req_o,
    input logic mem_rd_valid_i,
    output logic mem_rd_ready_o,
    input dgs_pkg::rd_beat_t mem_rd_beat_i,
    // memory port client, writes
    output logic mem_wr_req_valid_o,
    input logic mem_wr_req_ready_i,
    output dgs_pkg::wr_req_t mem_wr_req_o,
    output logic mem_wr_valid_o,
    input logic mem_wr_ready_i,
    output dgs_pkg::wr_beat_t mem_wr_beat_o,
    input logic mem_wr_resp_valid_i,
    input logic mem_wr_resp_err_i,
    input logic [dgs_pkg::WrOutstandingW-1:0] mem_wr_outstanding_i,
    // band hand-off
    output logic band_valid_o,
    input logic band_ready_i,
    output dgs_pkg::band_t band_o,
    input logic release_valid_i,
    input logic release_half_i,
    // errors and counters
    input logic mem_err_seen_i,
    output logic err_keybuf_o,
    output logic err_internal_o,
    output logic perf_pass1_o,
    output logic [3:0] perf_keys_o,
    output logic perf_band_o
);

  import dgs_pkg::*;

  localparam int unsigned RowLanes = 8;
  localparam int unsigned CountW = 20;
  localparam int unsigned KeyIdxW = 29;
  localparam int unsigned UserW = 1 + 32 + GaussIdxW;
  localparam int unsigned Sources = 3;

  typedef enum logic [3:0] {
    StIdle,
    StSweep,
    StPass1,
    StPlan,
    StBandWait,
    StBandTable,
    StBandScan,
    StBandFlush,
    StBandFence,
    StBandHand,
    StHalt,
    StDrain
  } state_e;

  state_e state_q, state_d;
  logic stopping;
  logic first_q;  // first clock in the current state

  // JOB FIELDS
  // Taken in every clock, since the control unit holds the job from the clock
  // before the start pulse to the end of the job
  job_t job_q;

  always_ff @(posedge clk_i) begin
    job_q <= job_i;
  end

  tile_coord_t tiles_x, tiles_y;
  logic [31:0] half_bytes;
  assign tiles_x = tile_coord_t'((job_q.width + ViewDimW'(15)) >> 4);
  assign tiles_y = tile_coord_t'((job_q.height + ViewDimW'(15)) >> 4);
  assign half_bytes = job_q.keybuf_size >> 1;

  logic clear;
  assign clear = job_start_i;

  // A flushed job keeps its sources quiet until the next job start clears them
  logic flushing;
  assign flushing = job_flush_i;
  assign stopping = flushing || (state_q == StDrain);

  // Write sources see a flush one clock late, from the drain state, to keep
  // the flush input off the request multiplexer. The port's valid drops at once.
  logic source_stop;
  assign source_stop = (state_q == StDrain);

  // Only the binner's own job fields are read, and write errors reach ctrl through the port
  logic unused_inputs;
  assign unused_inputs = ^{job_q, mem_wr_resp_err_i};

  // The second record's view travels for symmetry and matches the first record's
  logic unused_view_b;

  // JOIN AND PACK
  logic join_valid, join_ready, join_proj_ready, join_color_ready;
  proj_t  join_proj;
  color_t join_color;
  rec2d_t packed_rec;
  logic   accepting;

  assign accepting = (state_q == StPass1) || flushing;
  assign proj_ready_o = join_proj_ready && accepting;
  assign color_ready_o = join_color_ready && accepting;

  dgs_binner_join u_join (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .proj_valid_i (proj_valid_i && accepting),
      .proj_ready_o (join_proj_ready),
      .proj_i       (proj_i),
      .color_valid_i(color_valid_i && accepting),
      .color_ready_o(join_color_ready),
      .color_i      (color_i),
      .out_valid_o  (join_valid),
      .out_ready_i  (join_ready),
      .out_proj_o   (join_proj),
      .out_color_o  (join_color)
  );

  dgs_binner_pack u_pack (
      .proj_i (join_proj),
      .color_i(join_color),
      .rec_o  (packed_rec)
  );

  // Pass one sends every record both to the writer and to the counters
  logic recwr_ready, cover_in_ready, p1_take;
  logic last_taken_q;
  assign p1_take = join_valid && recwr_ready && cover_in_ready && (state_q == StPass1) && !flushing;
  assign join_ready = p1_take || flushing;

  // RECORD WRITES
  logic [Sources-1:0] src_req_valid, src_req_ready, src_beat_valid, src_beat_ready;
  wr_req_t [Sources-1:0] src_req;
  wr_beat_t [Sources-1:0] src_beat;
  logic recwr_busy;

  dgs_binner_recwr u_recwr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .stop_i       (source_stop),
      .gauss_count_i(job_q.gauss_count),
      .rec2d_base_i ({job_q.view[1].rec2d_base, job_q.view[0].rec2d_base}),
      .in_valid_i   (join_valid && cover_in_ready && (state_q == StPass1) && !flushing),
      .in_ready_o   (recwr_ready),
      .in_rec_i     (packed_rec),
      .in_idx_i     (join_proj.idx),
      .in_view_i    (join_proj.view),
      .req_valid_o  (src_req_valid[0]),
      .req_ready_i  (src_req_ready[0]),
      .req_o        (src_req[0]),
      .beat_valid_o (src_beat_valid[0]),
      .beat_ready_i (src_beat_ready[0]),
      .beat_o       (src_beat[0]),
      .busy_o       (recwr_busy)
  );

  // COVERAGE, shared by both passes
  logic pass2;
  logic rb_valid, rb_ready;
  rec2d_t [1:0] rb_rec;
  gauss_idx_t rb_idx;
  logic band_view_q;
  logic cover_in_valid;
  rec2d_t cover_in_rec, cover_in_rec_b;
  logic [UserW-1:0] cover_in_user, cover_in_user_b;
  logic cover_out_valid, cover_out_ready, cover_out_last;
  logic [UserW-1:0] cover_out_user, cover_out_user_b;
  logic [RowLanes-1:0] span_valid;
  tile_coord_t [RowLanes-1:0] span_ty, span_lo, span_hi;

  assign pass2 = (state_q == StBandScan);
  // Pass two hands both records of a read beat to the coverage block at once
  always_comb begin
    cover_in_rec_b  = rb_rec[1];
    cover_in_user_b = {band_view_q, rb_rec[1].depth, rb_idx | gauss_idx_t'(1)};
    if (pass2) begin
      cover_in_valid = rb_valid;
      cover_in_rec   = rb_rec[0];
      cover_in_user  = {band_view_q, rb_rec[0].depth, rb_idx};
    end else begin
      cover_in_valid = join_valid && recwr_ready && (state_q == StPass1) && !flushing;
      cover_in_rec   = packed_rec;
      cover_in_user  = {join_proj.view, join_proj.depth, join_proj.idx};
    end
  end
  assign rb_ready = pass2 && cover_in_ready;

  dgs_binner_cover #(
      .RowLanes(RowLanes),
      .UserW   (UserW)
  ) u_cover (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .k_sigma_i       (job_q.k_sigma),
      .tiles_x_i       (tiles_x),
      .tiles_y_i       (tiles_y),
      .in_valid_i      (cover_in_valid),
      .in_ready_o      (cover_in_ready),
      .in_rec_i        (cover_in_rec),
      .in_user_i       (cover_in_user),
      .in_pair_i       (pass2),
      .in_rec_b_i      (cover_in_rec_b),
      .in_user_b_i     (cover_in_user_b),
      .out_valid_o     (cover_out_valid),
      .out_ready_i     (cover_out_ready),
      .out_user_o      (cover_out_user),
      .out_user_b_o    (cover_out_user_b),
      .out_last_o      (cover_out_last),
      .out_span_valid_o(span_valid),
      .out_ty_o        (span_ty),
      .out_tx_lo_o     (span_lo),
      .out_tx_hi_o     (span_hi)
  );

  // Records inside the coverage pipeline
  logic [7:0] cover_load_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_load_q <= '0;
    end else begin
      cover_load_q <= cover_load_q + 8'(cover_in_valid && cover_in_ready) -
          8'(cover_out_valid && cover_out_ready && cover_out_last);
    end
  end

  // COUNTERS
  logic sweep_done, upd_busy;
  logic scan_valid, scan_convert, scan_first, scan_view;
  tile_coord_t scan_ty, scan_tx;
  logic scan_out_valid, scan_out_convert;
  logic [CountW-1:0] scan_count;
  logic plan_scan_valid, plan_scan_first, plan_scan_view;
  tile_coord_t plan_scan_ty, plan_scan_tx;
  logic table_scan_valid, table_scan_view;
  tile_coord_t table_scan_ty, table_scan_tx;

  always_comb begin
    if (state_q == StPlan) begin
      scan_valid = plan_scan_valid;
      scan_convert = 1'b1;
      scan_first = plan_scan_first;
      scan_view = plan_scan_view;
      scan_ty = plan_scan_ty;
      scan_tx = plan_scan_tx;
    end else begin
      scan_valid = table_scan_valid;
      scan_convert = 1'b0;
      scan_first = 1'b0;
      scan_view = table_scan_view;
      scan_ty = table_scan_ty;
      scan_tx = table_scan_tx;
    end
  end

  // Planner reads convert and table reads do not, so the flag that each answer
  // carries sends it back to the reader that asked
  dgs_binner_count #(
      .RowLanes(RowLanes),
      .CountW  (CountW)
  ) u_count (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sweep_start_i   (job_start_i),
      .sweep_done_o    (sweep_done),
      .tiles_x_i       (tiles_x),
      .tiles_y_i       (tiles_y),
      .upd_valid_i     (cover_out_valid && !pass2),
      .upd_view_i      (cover_out_user[UserW-1]),
      .upd_span_valid_i(span_valid),
      .upd_ty_i        (span_ty),
      .upd_tx_lo_i     (span_lo),
      .upd_tx_hi_i     (span_hi),
      .upd_busy_o      (upd_busy),
      .scan_valid_i    (scan_valid),
      .scan_convert_i  (scan_convert),
      .scan_first_i    (scan_first),
      .scan_view_i     (scan_view),
      .scan_ty_i       (scan_ty),
      .scan_tx_i       (scan_tx),
      .scan_valid_o    (scan_out_valid),
      .scan_convert_o  (scan_out_convert),
      .scan_count_o    (scan_count)
  );

  // PLANNING
  logic plan_start, plan_done, plan_keybuf;
  logic [7:0] band_count, band_idx_q;
  band_t band_plan, band_cur;
  logic [13:0] band_plan_tiles, band_tiles;

  assign plan_start = (state_q == StPlan) && first_q;

  // Planning starts long after the job start, so its job fields go through a
  // register to keep the job port off the band table's path
  logic plan_two_views_q;
  tile_coord_t plan_tiles_x_q, plan_tiles_y_q;
  logic [ 7:0] plan_band_cap_q;
  logic [31:0] plan_half_bytes_q;

  always_ff @(posedge clk_i) begin
    plan_two_views_q  <= (job_q.view_count == 2'd2);
    plan_tiles_x_q    <= tiles_x;
    plan_tiles_y_q    <= tiles_y;
    plan_band_cap_q   <= job_q.band_cap;
    plan_half_bytes_q <= half_bytes;
  end

  dgs_binner_plan #(
      .CountW(CountW)
  ) u_plan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .start_i     (plan_start),
      .two_views_i (plan_two_views_q),
      .tiles_x_i   (plan_tiles_x_q),
      .tiles_y_i   (plan_tiles_y_q),
      .band_cap_i  (plan_band_cap_q),
      .half_bytes_i(plan_half_bytes_q),
      .scan_valid_o(plan_scan_valid),
      .scan_first_o(plan_scan_first),
      .scan_view_o (plan_scan_view),
      .scan_ty_o   (plan_scan_ty),
      .scan_tx_o   (plan_scan_tx),
      .scan_valid_i(scan_out_valid && scan_out_convert),
      .scan_count_i(scan_count),
      .done_o      (plan_done),
      .err_keybuf_o(plan_keybuf),
      .band_count_o(band_count),
      .band_index_i(band_idx_q),
      .band_o      (band_plan),
      .band_tiles_o(band_plan_tiles)
  );

  // The band in work is held in registers, away from the band table's read mux,
  // and so are the addresses that it takes from the job fields
  addr_t half_base, rb_base;
  always_ff @(posedge clk_i) begin
    if (state_q == StBandWait) begin
      band_cur   <= band_plan;
      band_tiles <= band_plan_tiles;
      half_base  <= job_q.keybuf_base + (band_plan.half ? addr_t'(half_bytes) : '0);
      rb_base    <= job_q.view[band_plan.view].rec2d_base;
    end
  end

  // TILE TABLE
  logic table_start, table_done;
  logic init_valid;
  tile_coord_t init_ty, init_tx;
  logic [KeyIdxW-1:0] init_base;
  logic [ CountW-1:0] init_count;

  assign table_start = (state_q == StBandTable) && first_q;

  dgs_binner_table #(
      .CountW (CountW),
      .KeyIdxW(KeyIdxW)
  ) u_table (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .stop_i      (source_stop),
      .start_i     (table_start),
      .view_i      (band_cur.view),
      .first_row_i (band_cur.first_row),
      .tiles_i     (band_tiles),
      .tiles_x_i   (tiles_x),
      .half_base_i (half_base),
      .scan_valid_o(table_scan_valid),
      .scan_view_o (table_scan_view),
      .scan_ty_o   (table_scan_ty),
      .scan_tx_o   (table_scan_tx),
      .scan_valid_i(scan_out_valid && !scan_out_convert),
      .scan_count_i(scan_count),
      .init_valid_o(init_valid),
      .init_ty_o   (init_ty),
      .init_tx_o   (init_tx),
      .init_base_o (init_base),
      .init_count_o(init_count),
      .done_o      (table_done),
      .req_valid_o (src_req_valid[1]),
      .req_ready_i (src_req_ready[1]),
      .req_o       (src_req[1]),
      .beat_valid_o(src_beat_valid[1]),
      .beat_ready_i(src_beat_ready[1]),
      .beat_o      (src_beat[1])
  );

  // RECORD READ-BACK
  logic rb_start, rb_done, rb_idle;
  assign rb_start = (state_q == StBandScan) && first_q;

  dgs_binner_readback u_readback (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .stop_i        (stopping || (state_q != StBandScan)),
      .start_i       (rb_start),
      .base_i        (rb_base),
      .gauss_count_i (job_q.gauss_count),
      .done_o        (rb_done),
      .idle_o        (rb_idle),
      .rd_req_valid_o(mem_rd_req_valid_o),
      .rd_req_ready_i(mem_rd_req_ready_i),
      .rd_req_o      (mem_rd_req_o),
      .rd_valid_i    (mem_rd_valid_i),
      .rd_ready_o    (mem_rd_ready_o),
      .rd_beat_i     (mem_rd_beat_i),
      .out_valid_o   (rb_valid),
      .out_ready_i   (rb_ready),
      .out_rec_o     (rb_rec),
      .out_idx_o     (rb_idx)
  );

  // SCATTER
  logic scatter_ready, flush_all, flush_done, check_start, check_done, check_bad, err_over;
  logic scatter_idle;
  logic [3:0] keys;
  logic [1:0][KeyW-1:0] scatter_key;

  assign scatter_key[0] = {
    cover_out_user[GaussIdxW+:32], {(32 - GaussIdxW) {1'b0}}, cover_out_user[GaussIdxW-1:0]
  };
  assign unused_view_b = cover_out_user_b[UserW-1];
  assign scatter_key[1] = {
    cover_out_user_b[GaussIdxW+:32], {(32 - GaussIdxW) {1'b0}}, cover_out_user_b[GaussIdxW-1:0]
  };
  assign cover_out_ready = pass2 ? scatter_ready : 1'b1;
  assign flush_all = (state_q == StBandFlush) && first_q;
  assign check_start = flush_all;

  dgs_binner_scatter #(
      .RowLanes(RowLanes),
      .CountW  (CountW),
      .KeyIdxW (KeyIdxW),
      .WcbSets (WcbSets)
  ) u_scatter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .stop_i         (source_stop),
      .half_base_i    (half_base),
      .first_row_i    (band_cur.first_row),
      .rows_i         (band_cur.rows),
      .tiles_x_i      (tiles_x),
      .init_valid_i   (init_valid),
      .init_ty_i      (init_ty),
      .init_tx_i      (init_tx),
      .init_base_i    (init_base),
      .init_count_i   (init_count),
      .in_valid_i     (cover_out_valid && pass2),
      .in_ready_o     (scatter_ready),
      .in_key_i       (scatter_key),
      .in_span_valid_i(span_valid),
      .in_ty_i        (span_ty),
      .in_tx_lo_i     (span_lo),
      .in_tx_hi_i     (span_hi),
      .flush_all_i    (flush_all),
      .flush_done_o   (flush_done),
      .check_start_i  (check_start),
      .check_done_o   (check_done),
      .check_bad_o    (check_bad),
      .err_over_o     (err_over),
      .idle_o         (scatter_idle),
      .keys_o         (keys),
      .req_valid_o    (src_req_valid[2]),
      .req_ready_i    (src_req_ready[2]),
      .req_o          (src_req[2]),
      .beat_valid_o   (src_beat_valid[2]),
      .beat_ready_i   (src_beat_ready[2]),
      .beat_o         (src_beat[2])
  );

  // WRITE PORT, fixed priority; granted sources queue up for their beats
  logic [1:0] pick, head;
  logic pick_found, owners_ready, head_valid;
  logic [1:0] owners_count;

  // An offered request stays with its source until taken
  logic offer_q, offer_live;
  logic [1:0] offer_pick_q;

  always_comb begin
    unique case (offer_pick_q)
      2'd0: offer_live = src_req_valid[0];
      2'd1: offer_live = src_req_valid[1];
      2'd2: offer_live = src_req_valid[2];
      default: offer_live = 1'b0;
    endcase
  end

  always_comb begin
    pick = '0;
    pick_found = 1'b0;
    for (int s = Sources - 1; s >= 0; s--) begin
      if (src_req_valid[s]) begin
        pick = 2'(s);
        pick_found = 1'b1;
      end
    end
    if (offer_q && offer_live) begin
      pick = offer_pick_q;
      pick_found = 1'b1;
    end
  end

  assign mem_wr_req_valid_o = owners_ready && pick_found && !stopping;
  assign mem_wr_req_o = (pick == 2'd2) ? src_req[2] : (pick == 2'd1) ? src_req[1] : src_req[0];
  for (genvar s = 0; s < Sources; s++) begin : g_src
    assign src_req_ready[s]  = mem_wr_req_valid_o && (pick == 2'(s)) && mem_wr_req_ready_i;
    assign src_beat_ready[s] = head_valid && (head == 2'(s)) && mem_wr_ready_i;
  end
  assign mem_wr_valid_o = head_valid && ((head == 2'd2) ? src_beat_valid[2] :
      (head == 2'd1) ? src_beat_valid[1] : src_beat_valid[0]);
  assign mem_wr_beat_o = (head == 2'd2) ? src_beat[2] : (head == 2'd1) ? src_beat[1] : src_beat[0];

  dgs_fifo #(
      .Width(2),
      .Depth(2)
  ) u_owners (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (mem_wr_req_valid_o && mem_wr_req_ready_i),
      .in_ready_o (owners_ready),
      .in_data_i  (pick),
      .out_valid_o(head_valid),
      .out_ready_i(mem_wr_valid_o && mem_wr_ready_i && mem_wr_beat_o.last),
      .out_data_o (head),
      .count_o    (owners_count)
  );

  logic [WrOutstandingW:0] wr_out_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_out_q <= '0;
      offer_q <= 1'b0;
      offer_pick_q <= '0;
    end else begin
      offer_q <= mem_wr_req_valid_o && !mem_wr_req_ready_i;
      offer_pick_q <= pick;
      wr_out_q <= wr_out_q + (WrOutstandingW + 1)'(mem_wr_req_valid_o && mem_wr_req_ready_i) -
          (WrOutstandingW + 1)'(mem_wr_resp_valid_i);
    end
  end

  logic writes_done;
  assign writes_done = (wr_out_q == '0) && (mem_wr_outstanding_i == '0) && !head_valid &&
      !(mem_wr_req_valid_o && mem_wr_req_ready_i);

  // HALVES in use by the back end
  logic [1:0] half_busy_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_busy_q <= '0;
    end else if (clear) begin
      half_busy_q <= '0;
    end else begin
      if (release_valid_i) begin
        half_busy_q[release_half_i] <= 1'b0;
      end
      if (table_start) begin
        half_busy_q[band_cur.half] <= 1'b1;
      end
    end
  end

  // BAND QUEUE
  logic band_fifo_ready;
  logic [1:0] band_fifo_count;
  logic band_push;
  assign band_push = (state_q == StBandHand) && band_fifo_ready && !flushing;

  dgs_fifo #(
      .Width($bits(band_t)),
      .Depth(2)
  ) u_bands (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear || flushing),
      .in_valid_i (band_push),
      .in_ready_o (band_fifo_ready),
      .in_data_i  (band_cur),
      .out_valid_o(band_valid_o),
      .out_ready_i(band_ready_i),
      .out_data_o (band_o),
      .count_o    (band_fifo_count)
  );

  // JOB SEQUENCE
  logic mem_err_q;
  logic flush_all_d1_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: ;
      StSweep: if (sweep_done) state_d = StPass1;
      StPass1: begin
        if (last_taken_q && (cover_load_q == '0) && !cover_out_valid && !upd_busy && !recwr_busy &&
            writes_done) begin
          state_d = StPlan;
        end
      end
      StPlan: begin
        if (plan_done && !first_q) begin
          state_d = plan_keybuf ? StHalt : (band_count == '0) ? StIdle : StBandWait;
        end
      end
      StBandWait: if (!half_busy_q[band_plan.half] && !first_q) state_d = StBandTable;
      StBandTable: if (table_done && !first_q && writes_done) state_d = StBandScan;
      StBandScan: begin
        if (rb_done && !first_q && (cover_load_q == '0) && !cover_out_valid && scatter_idle) begin
          state_d = StBandFlush;
        end
      end
      StBandFlush: begin
        if (!first_q && !flush_all_d1_q && flush_done && check_done) state_d = StBandFence;
      end
      StBandFence: if (writes_done) state_d = StBandHand;
      StBandHand: begin
        if (band_push) state_d = (band_cur.last) ? StIdle : StBandWait;
      end
      StHalt: ;
      StDrain: ;
      default: state_d = StIdle;
    endcase
    if (flushing && state_q != StIdle) state_d = StDrain;
    if (job_start_i) state_d = StSweep;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      first_q <= 1'b0;
      band_idx_q <= '0;
      last_taken_q <= 1'b0;
      mem_err_q <= 1'b0;
      band_view_q <= 1'b0;
      flush_all_d1_q <= 1'b0;
    end else begin
      state_q <= state_d;
      first_q <= (state_d != state_q);
      flush_all_d1_q <= flush_all;
      if (job_start_i) begin
        band_idx_q <= '0;
        last_taken_q <= 1'b0;
        mem_err_q <= 1'b0;
      end else begin
        if (p1_take && join_proj.last) last_taken_q <= 1'b1;
        if (mem_err_seen_i) mem_err_q <= 1'b1;
        if (band_push) band_idx_q <= band_idx_q + 1'b1;
      end
      if (table_start) band_view_q <= band_cur.view;
    end
  end

  // ERRORS
  logic keybuf_pulse_q, internal_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keybuf_pulse_q <= 1'b0;
      internal_q <= 1'b0;
    end else begin
      keybuf_pulse_q <= (state_q == StPlan) && (state_d == StHalt);
      internal_q <= !mem_err_q && !mem_err_seen_i && !flushing &&
          (err_over || ((state_q == StBandFlush) && (state_d == StBandFence) && check_bad));
    end
  end
  assign err_keybuf_o = keybuf_pulse_q;
  assign err_internal_o = internal_q;

  // STATUS
  assign perf_pass1_o = (state_q == StSweep) || (state_q == StPass1);
  assign perf_keys_o = keys;
  assign perf_band_o = band_valid_o && band_ready_i;
  // The key count is part of idle, so that every key of a stopped job is
  // counted before the job posts its status word
  assign idle_o = ((state_q == StIdle) || (state_q == StHalt) || (state_q == StDrain)) &&
      writes_done && rb_idle && (wr_out_q == '0) && (cover_load_q == '0) &&
      !cover_out_valid && !band_valid_o && (keys == '0);

  `DGS_ASSERT(wr_req_hold,
              (mem_wr_req_valid_o && !mem_wr_req_ready_i) |=> ((mem_wr_req_valid_o && $stable
              (mem_wr_req_o)) || stopping || $past(clear)), clk_i, rst_ni)
  `DGS_ASSERT_HANDSHAKE(wr_beat_hs, mem_wr_valid_o, mem_wr_ready_i, mem_wr_beat_o, clk_i, rst_ni)
  `DGS_ASSERT(band_hold, (band_valid_o && !band_ready_i) |=> ((band_valid_o && $stable(band_o)
                         ) || job_flush_i || $past(clear)), clk_i, rst_ni)
  `DGS_ASSERT(
      count_check,
      !mem_err_q && !mem_err_seen_i && !job_flush_i |-> !(err_over || ((state_q == StBandFlush) && (state_d == StBandFence) && check_bad)),
      clk_i, rst_ni)
  `DGS_ASSERT_NEVER(band_count_range, band_fifo_count > 2'd2, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(owners_range, owners_count > 2'd2, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(resp_underflow, mem_wr_resp_valid_i && (wr_out_q == '0), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(scan_clash, plan_scan_valid && table_scan_valid, clk_i, rst_ni)

endmodule
