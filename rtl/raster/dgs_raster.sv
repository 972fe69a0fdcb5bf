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
  localparam int unsigned Rows = Lanes / RowLanes;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;

  // ROW RESETS
  // The rows are hardened blocks, whose reset pin their timing model times as
  // a data input. In the array the pin of the farthest row lies about 1.5 mm
  // from the reset port, which a net from the port does not cross in the time
  // that the row leaves it. Each row therefore takes its reset from a release
  // register of its own (dgs_rst_stage), which placement puts beside the row's
  // pin: it asserts the row's reset with the port and releases it one clock
  // later. Every other register of the array takes the port itself, so the
  // rows leave reset one clock after the shell, before any job can start.
  logic [Rows-1:0] rst_row_n;

  for (genvar r = 0; r < Rows; r++) begin : g_rst_row
    dgs_rst_stage u_rst (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .rst_no(rst_row_n[r])
    );
  end

  // JOB FIELDS
  // The control unit holds the job from a clock before the start pulse, so
  // the port register has the new job in the pulse's clock and the copies a
  // clock later, long before the first splat. The port register keeps the
  // wire from the port to the setup's operands out of one clock.
  fp32_t k_sigma_port_q, alpha_cap_port_q, alpha_min_port_q, t_term_port_q;
  fp32_t alpha_cap_q, alpha_min_q, t_term_q;
  fp32_t [5:0] k_sigma_q;  // three copies per operand of the setup's square

  always_ff @(posedge clk_i) begin
    k_sigma_port_q   <= job_i.k_sigma;
    alpha_cap_port_q <= job_i.alpha_cap;
    alpha_min_port_q <= job_i.alpha_min;
    t_term_port_q    <= job_i.t_term;
    k_sigma_q        <= {6{k_sigma_port_q}};
    alpha_cap_q      <= alpha_cap_port_q;
    alpha_min_q      <= alpha_min_port_q;
    t_term_q         <= t_term_port_q;
  end

  // FLUSH
  // A job start or flush is registered at the port, once for the feeds, once
  // for the setup and the central slot control, and once for the output
  // buffer. Each of them keeps copies of its own, so every pipeline clears
  // FlushLat clocks after the port through registers of at most 16 loads.
  logic flush, flush_tree_q, flush_setup_q, flush_out_q;
  assign flush = job_flush_i || job_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_tree_q  <= 1'b0;
      flush_setup_q <= 1'b0;
      flush_out_q   <= 1'b0;
    end else begin
      flush_tree_q  <= flush;
      flush_setup_q <= flush;
      flush_out_q   <= flush;
    end
  end

  // TOKEN PORT REGISTERS
  // Both streams pass a register stage before the controller's selects, so the
  // port nets load only these registers and no port reaches the setup in its
  // own clock.
  logic [1:0] head_valid, head_ready, port_allow;
  splat_tok_t [1:0] head_tok;

  for (genvar h = 0; h < 2; h++) begin : g_port
    dgs_raster_port u_port (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush),
        .allow_i(port_allow[h]),
        .valid_i(splat_valid_i[h]),
        .ready_o(splat_ready_o[h]),
        .tok_i  (splat_tok_i[h]),
        .valid_o(head_valid[h]),
        .ready_i(head_ready[h]),
        .tok_o  (head_tok[h])
    );
  end

  // FETCH POSITION AT THE PORT
  // Splat fetch moves to its next tile when the current tile's TokEnd is taken
  // at the port or the tile terminates, and it misses a TokEnd of any later
  // tile. The port stage lets the next tile's stream take only its TokStart
  // until this copy of that position has reached the tile, to avoid taking
  // that tile's TokEnd early.
  tile_seq_t port_seq_q, port_seq_d;
  logic [1:0] next_taken_q, next_taken_d;  // the next tile's stream has taken a token
  logic port_cur, port_advance;
  logic [1:0] end_taken;

  // Each stream's TokEnd is compared on its own, so that the parity bit selects
  // two flags and not the token fields of both streams.
  for (genvar h = 0; h < 2; h++) begin : g_end
    assign end_taken[h] = splat_valid_i[h] && splat_ready_o[h] &&
        (splat_tok_i[h].kind == TokEnd) && (splat_tok_i[h].tile.seq == port_seq_q);
  end

  assign port_cur = port_seq_q[0];
  assign port_advance = end_taken[port_cur] || (term_valid_o && (term_seq_o == port_seq_q));

  always_comb begin
    port_seq_d   = port_seq_q;
    next_taken_d = next_taken_q;
    if (flush) begin
      port_seq_d   = '0;
      next_taken_d = '0;
    end else if (port_advance) begin
      port_seq_d   = port_seq_q + 1'b1;
      next_taken_d = '0;
    end else begin
      next_taken_d[!port_cur] = next_taken_q[!port_cur] ||
          (splat_valid_i[!port_cur] && splat_ready_o[!port_cur]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_seq_q   <= '0;
      next_taken_q <= '0;
    end else begin
      port_seq_q   <= port_seq_d;
      next_taken_q <= next_taken_d;
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_allow
    assign port_allow[h] = (port_seq_d[0] == 1'(h)) || !next_taken_d[h];
  end

  // SEQUENCER
  rec2d_t slot_rec;
  tile_coord_t slot_tx, slot_ty;
  ctl_t slot_ctl;
  logic [Rows-1:0] row_done;
  tile_seq_t [Rows-1:0] row_seq;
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
      .splat_valid_i (head_valid),
      .splat_ready_o (head_ready),
      .splat_tok_i   (head_tok),
      .rec_o         (slot_rec),
      .tx_o          (slot_tx),
      .ty_o          (slot_ty),
      .ctl_o         (slot_ctl),
      .row_done_i    (row_done),
      .row_seq_i     (row_seq),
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
  ctl_t setup_ctl, setup_ctl_copy;

  dgs_raster_setup u_setup (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_setup_q),
      .k_sigma_i (k_sigma_q),
      .rec_i     (slot_rec),
      .tx_i      (slot_tx),
      .ty_i      (slot_ty),
      .ctl_i     (slot_ctl),
      .setup_o   (setup),
      .ctl_o     (setup_ctl),
      .ctl_copy_o(setup_ctl_copy)
  );

  // PIXEL GROUP REBASE
  // With fewer than 256 lanes, group g covers rows from g*Lanes/16 on. Shifting
  // the polynomial by whole rows is exact, so every build sees the same q.
  setup_t splat;
  coef_t [Groups-1:0] group_coef;
  coef_t slot_coef;

  if (Groups > 1) begin : g_hold
    setup_t held_q;

    always_ff @(posedge clk_i) begin
      if (setup_ctl_copy.phase == '0) begin
        held_q <= setup;
      end
    end

    assign splat = (setup_ctl_copy.phase == '0) ? setup : held_q;
  end else begin : g_direct
    assign splat = setup;
  end

  for (genvar g = 0; g < Groups; g++) begin : g_rebase
    localparam qword_t Row0 = qword_t'(g * Rows);
    localparam qword_t Row0Sq = qword_t'(g * g * Rows * Rows);
    assign group_coef[g].c00 = splat.coef.c00 + splat.coef.c01 * Row0 + splat.coef.c02 * Row0Sq;
    assign group_coef[g].c10 = splat.coef.c10 + splat.coef.c11 * Row0;
    assign group_coef[g].c01 = splat.coef.c01 + splat.coef.c02 * (Row0 + Row0);
    assign group_coef[g].c20 = splat.coef.c20;
    assign group_coef[g].c11 = splat.coef.c11;
    assign group_coef[g].c02 = splat.coef.c02;
  end

  assign slot_coef = group_coef[(Groups>1)?GroupW'(setup_ctl_copy.phase) : '0];

  // SPLAT FIELDS PER STAGE
  // Each field is delayed here to a clock ahead of its stage, and the tree adds
  // the same clocks as to the coefficients. The lane's own input register
  // makes up the last clock.
  qword_t k2_q;
  logic [ShiftW-1:0] shift_q;
  logic in_range_q;
  logic [UFloat19W-1:0] opacity_m;
  fp32_t [3:0] color_w;

  dgs_delay #(
      .Width(QW + ShiftW + 1),
      .Depth(StQ - 1)
  ) u_d_level (
      .clk_i(clk_i),
      .d_i  ({splat.k2, splat.shift, splat.in_range}),
      .q_o  ({k2_q, shift_q, in_range_q})
  );

  dgs_delay #(
      .Width(UFloat19W),
      .Depth(StM - 1)
  ) u_d_opacity (
      .clk_i(clk_i),
      .d_i  (splat.opacity),
      .q_o  (opacity_m)
  );

  dgs_delay #(
      .Width(128),
      .Depth(StW - 1)
  ) u_d_color (
      .clk_i(clk_i),
      .d_i  ({splat.depth, splat.blue, splat.green, splat.red}),
      .q_o  (color_w)
  );

  // CENTRAL SLOT CONTROL
  // The rows run TreeLat clocks behind the setup output. Entry s-1 holds the
  // slot that the rows see at stage s TreeLat clocks later. A drain shift
  // passes the lane's input register as well, so the drain starts from entry
  // s-2 to reach the lanes in the clock after their capture at stage s.
  // Only the drains read this pipeline, so a flush clears marker and capture
  // alone, in the same clock as the setup, through a copy per eight stages.
  localparam int unsigned StagesPerClear = 8;
  localparam int unsigned ClearCopies = (StAcc + StagesPerClear - 1) / StagesPerClear;

  logic [ClearCopies-1:0] central_clear_q;
  ctl_t ctl_q[StAcc];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      central_clear_q <= '0;
    end else begin
      central_clear_q <= {ClearCopies{flush_setup_q}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < StAcc; s++) begin
        ctl_q[s] <= '0;
      end
    end else begin
      ctl_q[0] <= setup_ctl_copy;
      for (int unsigned s = 1; s < StAcc; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
      for (int unsigned s = 0; s < StAcc; s++) begin
        if (central_clear_q[s/StagesPerClear]) begin
          ctl_q[s].marker  <= 1'b0;
          ctl_q[s].capture <= 1'b0;
        end
      end
    end
  end

  // ROWS
  // Row r covers the pixel rows r + g*Rows. Entry g of each lane drains into
  // entry g - 1, and entry 0 into the last entry of the row above, so that at
  // most one pixel row crosses between two rows per clock.
  logic shift_trans, shift_sum;
  logic [Rows-1:0] feed_flush, feed_shift_trans, feed_shift_sum;
  ctl_t [Rows-1:0] feed_ctl;
  fp32_t [Rows:0][RowLanes-1:0] trans_chain;
  acc_pair_t [Rows:0][RowLanes-1:0] sum_chain;

  assign trans_chain[Rows] = '0;
  assign sum_chain[Rows]   = '0;

  for (genvar r = 0; r < Rows; r++) begin : g_row
    row_coef_t row_coef;
    qword_t row_k2;
    logic [ShiftW-1:0] row_shift;
    logic row_in_range;
    logic [UFloat19W-1:0] row_opacity;
    fp32_t [3:0] row_color;
    fp32_t row_alpha_cap, row_alpha_min, row_t_term;

    dgs_raster_feed #(
        .Row(r)
    ) u_feed (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .flush_i      (flush_tree_q),
        .coef_i       (slot_coef),
        .k2_i         (k2_q),
        .shift_i      (shift_q),
        .in_range_i   (in_range_q),
        .opacity_i    (opacity_m),
        .color_i      (color_w),
        .ctl_i        (setup_ctl),
        .alpha_cap_i  (alpha_cap_q),
        .alpha_min_i  (alpha_min_q),
        .t_term_i     (t_term_q),
        .shift_trans_i(shift_trans),
        .shift_sum_i  (shift_sum),
        .flush_o      (feed_flush[r]),
        .coef_o       (row_coef),
        .k2_o         (row_k2),
        .shift_o      (row_shift),
        .in_range_o   (row_in_range),
        .opacity_o    (row_opacity),
        .color_o      (row_color),
        .ctl_o        (feed_ctl[r]),
        .alpha_cap_o  (row_alpha_cap),
        .alpha_min_o  (row_alpha_min),
        .t_term_o     (row_t_term),
        .shift_trans_o(feed_shift_trans[r]),
        .shift_sum_o  (feed_shift_sum[r])
    );

    dgs_raster_row #(
        .Lanes(Lanes)
    ) u_row (
        .clk_i        (clk_i),
        .rst_ni       (rst_row_n[r]),
        .flush_i      (feed_flush[r]),
        .coef_i       (row_coef),
        .k2_i         (row_k2),
        .shift_i      (row_shift),
        .in_range_i   (row_in_range),
        .opacity_i    (row_opacity),
        .color_i      (row_color),
        .ctl_i        (feed_ctl[r]),
        .alpha_cap_i  (row_alpha_cap),
        .alpha_min_i  (row_alpha_min),
        .t_term_i     (row_t_term),
        .shift_trans_i(feed_shift_trans[r]),
        .shift_sum_i  (feed_shift_sum[r]),
        .trans_chain_i(trans_chain[r+1]),
        .sum_chain_i  (sum_chain[r+1]),
        .trans_chain_o(trans_chain[r]),
        .sum_chain_o  (sum_chain[r]),
        .done_o       (row_done[r]),
        .done_seq_o   (row_seq[r])
    );
  end

  // OUTPUT BUFFER
  dgs_raster_out #(
      .Lanes(Lanes)
  ) u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_out_q),
      .capture_i     (capture),
      .capture_tile_i(capture_tile),
      .ctl_trans_i   (ctl_q[StT-2]),
      .ctl_acc_i     (ctl_q[StAcc-2]),
      .trans_row_i   (trans_chain[0]),
      .sum_row_i     (sum_chain[0]),
      .shift_trans_o (shift_trans),
      .shift_sum_o   (shift_sum),
      .space_o       (out_space),
      .idle_o        (out_idle),
      .pix_valid_o   (pix_valid_o),
      .pix_ready_i   (pix_ready_i),
      .pix_o         (pix_o)
  );

  logic unused_job;
  assign unused_job = ^job_i;

  // ASSERTIONS
  `DGS_ASSERT(LanesDivide, (TilePixels % Lanes == 0) && (Lanes >= TileDim) && (Groups <= 4), clk_i,
              rst_ni)
  `DGS_ASSERT(KSigmaCopiesEqual, $isunknown(k_sigma_q) || (k_sigma_q == {6{k_sigma_q[0]}}), clk_i,
              rst_ni)
  `DGS_ASSERT(TermPulse, term_valid_o |=> !term_valid_o, clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(PixValidKnown, pix_valid_o, clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(TermKnown, term_valid_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Recent flushes, terminations and drain shifts, for the checks below. The
  // feeds may differ from the central copy for FlushLat + FeedLat clocks after a flush.
  localparam int unsigned FlushSkew = FlushLat + FeedLat;

  logic [FlushSkew-1:0] flush_past_q;
  logic [FeedLat-1:0] shift_trans_past_q, shift_sum_past_q;
  logic [1:0] term_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_past_q       <= '0;
      shift_trans_past_q <= '0;
      shift_sum_past_q   <= '0;
      term_stream_q      <= '0;
    end else begin
      flush_past_q       <= FlushSkew'({flush_past_q, flush});
      shift_trans_past_q <= FeedLat'({shift_trans_past_q, shift_trans});
      shift_sum_past_q   <= FeedLat'({shift_sum_past_q, shift_sum});
      term_stream_q      <= {term_valid_o && term_seq_o[0], term_valid_o && !term_seq_o[0]};
    end
  end

  // A stream holds its token until taken, except that upstream clears the
  // stream of a tile in the clock after its termination, and every stream at a
  // job start or flush.
  for (genvar h = 0; h < 2; h++) begin : g_stream_checks
    `DGS_ASSERT(SplatHold,
                (splat_valid_i[h] && !splat_ready_o[h] && !job_flush_i && !job_start_i) |=>
                (job_flush_i || job_start_i || term_stream_q[h] || (splat_valid_i[h] && $stable(
                    splat_tok_i[h]
                ))),
                clk_i, rst_ni)
  end

  // No TokEnd is taken at the port for a tile after the one that splat fetch holds as
  // current. A terminated tile's TokEnd may still come when upstream keeps sending.
  for (genvar h = 0; h < 2; h++) begin : g_end_checks
    logic end_later;
    assign end_later = $signed(splat_tok_i[h].tile.seq - port_seq_q) > 0;
    `DGS_ASSERT(PortEndInOrder,
                (splat_valid_i[h] && splat_ready_o[h] && (splat_tok_i[h].kind == TokEnd) &&
                 !flush) |-> !end_later,
                clk_i, rst_ni)
  end

  // Every row takes the slot of the central copy and the same drain shifts.
  for (genvar r = 0; r < Rows; r++) begin : g_row_checks
    `DGS_ASSERT(RowCtlCentral, (flush_past_q == '0) |-> (feed_ctl[r] == ctl_q[FeedLat-1]), clk_i,
                rst_ni)
    `DGS_ASSERT(RowShiftCentral,
                (flush_past_q == '0) |->
                ((feed_shift_trans[r] == shift_trans_past_q[FeedLat-1]) &&
                 (feed_shift_sum[r] == shift_sum_past_q[FeedLat-1])),
                clk_i, rst_ni)
    `DGS_ASSERT(RowFlushTogether, feed_flush[r] == feed_flush[0], clk_i, rst_ni)
  end

  // Flush registers at the port, and the central slot control empty FlushLat + 1
  // clocks after the port and whenever the array is idle
  logic central_busy;

  always_comb begin
    central_busy = 1'b0;
    for (int unsigned s = 0; s < StAcc; s++) begin
      central_busy = central_busy || ctl_q[s].marker || ctl_q[s].capture;
    end
  end

  `DGS_ASSERT(FlushRegistered, flush |=> (flush_tree_q && flush_setup_q && flush_out_q), clk_i,
              rst_ni)
  `DGS_ASSERT(CentralClearCopied, flush_setup_q |=> (central_clear_q == '1), clk_i, rst_ni)
  `DGS_ASSERT(CentralFlushEmpties, flush |=> ##FlushLat !central_busy, clk_i, rst_ni)
  `DGS_ASSERT(ClearCovers, ClearCopies * StagesPerClear >= StAcc, clk_i, rst_ni)
  `DGS_ASSERT(IdleCentralEmpty, idle_o |-> !central_busy, clk_i, rst_ni)
  `DGS_ASSERT(RowResetLater, rst_row_n == {Rows{$past(rst_ni)}}, clk_i, rst_ni)
`endif

endmodule
