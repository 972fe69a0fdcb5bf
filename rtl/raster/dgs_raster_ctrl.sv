// Tile sequencing of the blend array: token intake, slots, termination and tile change.
`include "dgs_assert.svh"

module dgs_raster_ctrl
  import dgs_pkg::*;
  import dgs_raster_pkg::*;
#(
    parameter  int unsigned Lanes  = 256,
    localparam int unsigned Groups = TilePixels / Lanes,
    localparam int unsigned Rows   = Lanes / RowLanes
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   job_start_i,
    input  logic                   job_flush_i,
    output logic                   idle_o,
    // stream heads from the port registers
    input  logic        [     1:0] splat_valid_i,
    output logic        [     1:0] splat_ready_o,
    input  splat_tok_t  [     1:0] splat_tok_i,
    // slot towards setup
    output rec2d_t                 rec_o,
    output tile_coord_t            tx_o,
    output tile_coord_t            ty_o,
    output ctl_t                   ctl_o,
    // termination
    input  logic        [Rows-1:0] row_done_i,
    input  tile_seq_t   [Rows-1:0] row_seq_i,
    output logic                   term_valid_o,
    output tile_seq_t              term_seq_o,
    // output buffer
    input  logic                   out_space_i,
    input  logic                   out_idle_i,
    output logic                   capture_o,
    output tile_t                  capture_tile_o,
    // performance
    output logic                   perf_work_o,
    output logic                   perf_accept_o,
    output logic                   perf_pair_o,
    output logic                   perf_term_o
);

  localparam int unsigned PhaseW = 2;
  localparam int unsigned HoldClocks = 9;
  localparam int unsigned QuietClocks = 80;
  // The rows clear FlushLat + TreeLat clocks after the port, and are empty a clock later.
  localparam int unsigned FlushPath = FlushLat + TreeLat + 1;
  // A tile's 16 rows leave the lanes' shift chains one per clock after the
  // last group is captured, so tile ends are at least this far apart.
  localparam int unsigned EndSpacing = TileDim + Groups - 1;
  localparam int unsigned SpacingW = $clog2(EndSpacing);
  // Each copy of a stream select picks this many bits of the token.
  localparam int unsigned TokW = $bits(splat_tok_t);
  localparam int unsigned TokSliceW = 6;
  localparam int unsigned TokSlices = (TokW + TokSliceW - 1) / TokSliceW;

  // Token of the stream that each copy of a select names, slice by slice
  function automatic splat_tok_t select_tok(input splat_tok_t [1:0] tok,
                                            input logic [TokSlices-1:0] select);
    splat_tok_t picked;
    for (int unsigned b = 0; b < TokW; b++) begin
      picked[b] = tok[select[b/TokSliceW]][b];
    end
    return picked;
  endfunction

  // SLOT PHASE
  logic [PhaseW-1:0] phase_q;
  logic slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (phase_q == PhaseW'(Groups - 1)) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // FLUSH REGISTERS
  // Only the stream ready and the slot block see the ports. The state clears a
  // clock later from registers of its own, and the block covers that clock too.
  logic flush, start_q, block;
  logic [1:0] clear_q;  // tile sequence and the rest of the state

  assign flush = job_start_i || job_flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      clear_q <= '0;
    end else begin
      start_q <= job_start_i;
      clear_q <= {2{flush}};
    end
  end

  assign block = flush || clear_q[1];

  // JOB START HOLD
  // The support level is a product of job fields and settles a few clocks after
  // start. The hold also outlasts the rows' flush, which clears their done flags
  // FlushLat + TreeLat clocks after the start, and the termination register
  // behind them. It is loaded from the registered start, a clock late.
  logic [3:0] hold_q;
  logic reset_marker_q;
  logic armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (start_q) begin
      armed_q <= 1'b1;
    end else if (clear_q[1]) begin
      armed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (start_q) begin
      hold_q <= 4'(HoldClocks);
    end else if (hold_q != '0) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  assign slot = (phase_q == '0) && (hold_q == '0) && armed_q && !block;

  // TILE STATE
  logic cur_active_q, nxt_valid_q, term_pending_q;
  tile_t cur_tile_q, nxt_tile_q;
  tile_seq_t want_seq_q;
  logic [1:0] count_q;  // splats taken, saturating at two
  logic parity_q;
  logic [1:0] disc_valid_q;
  tile_seq_t [1:0] disc_seq_q;
  // Copies of the stream bit of each tile and of the wanted stream (bit 0 of
  // want_seq_q), one per token slice and the last for the rest of the control
  logic [TokSlices:0] cur_select_q, nxt_select_q, want_select_q;

  // STREAM HEADS
  logic [1:0] drop;
  logic cur_stream, nxt_stream;
  logic cur_item, cur_end, start_cap;
  splat_tok_t cur_tok, nxt_tok, want_tok;

  for (genvar h = 0; h < 2; h++) begin : g_drop
    assign drop[h] = splat_valid_i[h] && disc_valid_q[h] && !clear_q[1] &&
        (splat_tok_i[h].tile.seq == disc_seq_q[h]);
  end

  assign cur_stream = cur_select_q[TokSlices];
  assign nxt_stream = want_select_q[TokSlices];
  assign cur_tok = select_tok(splat_tok_i, cur_select_q[TokSlices-1:0]);
  assign nxt_tok = select_tok(splat_tok_i, nxt_select_q[TokSlices-1:0]);
  assign want_tok = select_tok(splat_tok_i, want_select_q[TokSlices-1:0]);
  assign cur_item = cur_active_q && !term_pending_q && splat_valid_i[cur_stream] &&
      !drop[cur_stream] && (cur_tok.kind == TokItem);
  assign cur_end = cur_active_q && !term_pending_q && splat_valid_i[cur_stream] &&
      !drop[cur_stream] && (cur_tok.kind == TokEnd);
  assign start_cap = armed_q && !block && (hold_q == '0) && !nxt_valid_q &&
      splat_valid_i[nxt_stream] && !drop[nxt_stream] && (want_tok.kind == TokStart);

  // TERMINATION DETECT
  // A row raises its flag once the last pixel group of a slot has passed the
  // termination test with every pixel of the row done. Flags come with the
  // slot's tile, and only those of the current tile count.
  logic term_q;
  tile_seq_t term_seq_q;
  logic term_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_q     <= 1'b0;
      term_seq_q <= '0;
    end else begin
      term_q     <= &row_done_i;
      term_seq_q <= row_seq_i[0];
    end
  end

  assign term_now = term_q && cur_active_q && !term_pending_q && !clear_q[1] &&
      (term_seq_q == cur_tile_q.seq);

  // SLOT DECISION
  logic finish, start, take_first, take_item;
  tile_t new_tile;

  logic [SpacingW-1:0] spacing_q;

  assign finish = slot && cur_active_q && (cur_end || term_pending_q) && out_space_i &&
      (spacing_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= '0;
    end else if (finish) begin
      spacing_q <= SpacingW'(EndSpacing - 1);
    end else if (spacing_q != '0) begin
      spacing_q <= spacing_q - 1'b1;
    end
  end

  assign start = slot && nxt_valid_q && (finish || !cur_active_q);
  assign new_tile = nxt_tile_q;
  assign take_first = start && splat_valid_i[nxt_tile_q.seq[0]] && !drop[nxt_tile_q.seq[0]] &&
      (nxt_tok.kind == TokItem) && (nxt_tok.tile.seq == nxt_tile_q.seq);
  assign take_item = slot && !finish && cur_item;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_active_q   <= 1'b0;
      nxt_valid_q    <= 1'b0;
      term_pending_q <= 1'b0;
      cur_tile_q     <= '0;
      nxt_tile_q     <= '0;
      count_q        <= '0;
      parity_q       <= 1'b0;
      disc_valid_q   <= '0;
      disc_seq_q     <= '0;
      reset_marker_q <= 1'b0;
    end else if (clear_q[1]) begin
      cur_active_q   <= 1'b0;
      nxt_valid_q    <= 1'b0;
      term_pending_q <= 1'b0;
      count_q        <= '0;
      parity_q       <= 1'b0;
      disc_valid_q   <= '0;
      reset_marker_q <= start_q;
    end else begin
      // discard window ends at the first token of another tile
      for (int unsigned h = 0; h < 2; h++) begin
        if (splat_valid_i[h] && disc_valid_q[h] && (splat_tok_i[h].tile.seq != disc_seq_q[h])) begin
          disc_valid_q[h] <= 1'b0;
        end
      end

      if (start_cap) begin
        nxt_valid_q <= 1'b1;
        nxt_tile_q  <= want_tok.tile;
      end

      if (term_now) begin
        term_pending_q <= 1'b1;
        disc_valid_q[cur_stream] <= 1'b1;
        disc_seq_q[cur_stream] <= cur_tile_q.seq;
      end

      if (slot) begin
        reset_marker_q <= 1'b0;
      end

      if (finish) begin
        cur_active_q   <= 1'b0;
        term_pending_q <= 1'b0;
      end

      if (start) begin
        cur_active_q <= 1'b1;
        cur_tile_q   <= new_tile;
        nxt_valid_q  <= start_cap;
        count_q      <= take_first ? 2'd1 : 2'd0;
        parity_q     <= take_first;
      end else if (take_item) begin
        count_q  <= (count_q == 2'd2) ? 2'd2 : count_q + 1'b1;
        parity_q <= !parity_q;
      end
    end
  end

  // Stream select copies, loaded with the tiles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_select_q <= '0;
      nxt_select_q <= '0;
    end else if (!clear_q[1]) begin
      if (start_cap) begin
        nxt_select_q <= {(TokSlices + 1) {want_tok.tile.seq[0]}};
      end
      if (start) begin
        cur_select_q <= nxt_select_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_seq_q    <= '0;
      want_select_q <= '0;
    end else if (clear_q[0]) begin
      want_seq_q    <= '0;
      want_select_q <= '0;
    end else if (start_cap) begin
      want_seq_q    <= want_seq_q + 1'b1;
      want_select_q <= ~want_select_q;
    end
  end

  // STREAM READY
  always_comb begin
    splat_ready_o = drop;
    if (job_flush_i) begin
      splat_ready_o = 2'b11;
    end else begin
      if (start_cap) begin
        splat_ready_o[nxt_stream] = 1'b1;
      end
      if (take_item || (finish && cur_end)) begin
        splat_ready_o[cur_stream] = 1'b1;
      end
      if (take_first) begin
        splat_ready_o[nxt_tile_q.seq[0]] = 1'b1;
      end
    end
  end

  // SLOT OUTPUT
  logic item;
  tile_t slot_tile;
  logic slot_live;
  logic [1:0] slot_count;
  logic slot_parity;

  assign item = take_item || take_first;
  assign slot_tile = start ? new_tile : cur_tile_q;
  assign slot_live = start || (cur_active_q && !finish);
  assign slot_count = start ? 2'd0 : count_q;
  assign slot_parity = start ? 1'b0 : parity_q;

  // The setup needs the record and tile of an item slot only. A current tile
  // that shows an item can neither end nor start the next tile in this slot, so
  // the head's kind picks the record without waiting for the slot decision.
  logic rec_cur;

  assign rec_cur = cur_active_q && !term_pending_q && (cur_tok.kind == TokItem);

  ctl_t ctl_new;

  always_comb begin
    rec_o = rec_cur ? cur_tok.rec : nxt_tok.rec;
    tx_o = rec_cur ? cur_tile_q.tx : nxt_tile_q.tx;
    ty_o = rec_cur ? cur_tile_q.ty : nxt_tile_q.ty;
    ctl_new = '0;
    ctl_new.item = item;
    ctl_new.first = item && (slot_count == 2'd0);
    ctl_new.second = item && (slot_count == 2'd1);
    ctl_new.parity = slot_parity;
    ctl_new.marker = finish || (slot && reset_marker_q);
    ctl_new.capture = finish;
    ctl_new.live = slot_live;
    ctl_new.phase = phase_q;
    ctl_new.seq = slot_tile.seq;
  end

  // The marker of slot 0 covers every phase of the slot, so marker and capture
  // are held through the phases of a multi-clock slot.
  logic marker_hold_q, capture_hold_q, live_hold_q, item_hold_q, first_hold_q, second_hold_q;
  logic parity_hold_q;
  tile_seq_t seq_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_hold_q  <= 1'b0;
      capture_hold_q <= 1'b0;
      live_hold_q    <= 1'b0;
      item_hold_q    <= 1'b0;
      first_hold_q   <= 1'b0;
      second_hold_q  <= 1'b0;
      parity_hold_q  <= 1'b0;
      seq_hold_q     <= '0;
    end else if (phase_q == '0) begin
      marker_hold_q  <= ctl_new.marker;
      capture_hold_q <= ctl_new.capture;
      live_hold_q    <= ctl_new.live;
      item_hold_q    <= ctl_new.item;
      first_hold_q   <= ctl_new.first;
      second_hold_q  <= ctl_new.second;
      parity_hold_q  <= ctl_new.parity;
      seq_hold_q     <= ctl_new.seq;
    end
  end

  always_comb begin
    ctl_o = ctl_new;
    if (phase_q != '0) begin
      ctl_o.item    = item_hold_q;
      ctl_o.first   = first_hold_q;
      ctl_o.second  = second_hold_q;
      ctl_o.parity  = parity_hold_q;
      ctl_o.marker  = marker_hold_q;
      ctl_o.capture = capture_hold_q;
      ctl_o.live    = live_hold_q;
      ctl_o.seq     = seq_hold_q;
    end
  end

  // CAPTURE AND TERM
  // The output buffer takes a place at each finish. Its copy of the finish
  // leaves out the job start and flush at the port, which empty the output
  // buffer two clocks later through the shell's flush register, so that the
  // port's flush reaches the shell's registers alone in its clock and not the
  // output buffer's counters across the band. In that clock the copy may
  // count a place that no finish takes, and the flush clears it.
  logic slot_held, finish_place;
  assign slot_held = (phase_q == '0) && (hold_q == '0) && armed_q && !clear_q[1];
  assign finish_place = slot_held && cur_active_q && (cur_end || term_pending_q) && out_space_i &&
      (spacing_q == '0);
  assign capture_o = finish_place;
  assign capture_tile_o = cur_tile_q;
  assign term_valid_o = term_now;
  assign term_seq_o = cur_tile_q.seq;

  // IDLE
  logic [6:0] quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (slot && (item || ctl_new.marker)) begin
      quiet_q <= 7'(QuietClocks);
    end else if (quiet_q != '0) begin
      quiet_q <= quiet_q - 1'b1;
    end
  end

  // Every clock of a flush that meets a busy array is followed down the flush
  // path, and idle waits until it has passed the rows. A flush is held until
  // the units are idle, so one that meets an idle array must leave idle high.
  logic drained;
  logic [FlushPath-1:0] flush_path_q;

  assign drained = !cur_active_q && !nxt_valid_q && (quiet_q == '0) && out_idle_i &&
      (splat_valid_i == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_path_q <= '0;
    end else begin
      flush_path_q <= FlushPath'({flush_path_q, flush && !drained});
    end
  end

  assign idle_o = drained && (flush_path_q == '0);

  // PERFORMANCE
  assign perf_work_o = (cur_active_q && !term_pending_q && !cur_end && !clear_q[1]) || start;
  assign perf_accept_o = slot && item;
  assign perf_pair_o = slot && item;
  assign perf_term_o = term_now;

  logic unused_ctl;
  assign unused_ctl = ^{slot_tile.view, slot_tile.last, slot_tile.tx, slot_tile.ty, cur_tok.tile,
                        want_tok.rec};

  // ASSERTIONS
  `DGS_ASSERT(ItemSeq, take_item |-> (splat_tok_i[cur_stream].tile.seq == cur_tile_q.seq), clk_i,
              rst_ni)
  `DGS_ASSERT(EndSeq, (finish && cur_end) |-> (splat_tok_i[cur_stream].tile.seq == cur_tile_q.seq),
              clk_i, rst_ni)
  `DGS_ASSERT(StartSeq, start_cap |-> (splat_tok_i[nxt_stream].tile.seq == want_seq_q), clk_i,
              rst_ni)
  `DGS_ASSERT(
      NoStrayStart,
      (cur_active_q && !term_pending_q && splat_valid_i[cur_stream] && !drop[cur_stream]) |-> (splat_tok_i[cur_stream].kind != TokStart),
      clk_i, rst_ni)
  `DGS_ASSERT(
      SelectCopies,
      (cur_select_q == {(TokSlices + 1) {cur_tile_q.seq[0]}}) && (nxt_select_q == {(TokSlices + 1) {nxt_tile_q.seq[0]}}),
      clk_i, rst_ni)
  `DGS_ASSERT(WantSelectCopies, want_select_q == {(TokSlices + 1) {want_seq_q[0]}}, clk_i, rst_ni)
  `DGS_ASSERT(
      RecordOfItem,
      item |-> ((rec_o == (take_first ? nxt_tok.rec : cur_tok.rec)) && (tx_o == slot_tile.tx) && (ty_o == slot_tile.ty)),
      clk_i, rst_ni)
  `DGS_ASSERT(TermOnce, term_now |=> !term_now, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(FinishWithoutSpace, finish && !out_space_i, clk_i, rst_ni)
  `DGS_ASSERT(EndsSpaced, finish |=> !finish [* EndSpacing - 1], clk_i, rst_ni)
  // The first slot comes 2 + HoldClocks clocks after the start, and its tile is
  // active from the clock after, when the last stale row flag has left term_q.
  `DGS_ASSERT(HoldCoversTree, HoldClocks + 2 > FlushLat + TreeLat, clk_i, rst_ni)
  `DGS_ASSERT(HoldCoversClear, job_start_i |=> !slot [* HoldClocks + 1], clk_i, rst_ni)
  `DGS_ASSERT_NEVER(SlotInFlush, slot && (job_flush_i || job_start_i || clear_q[1]), clk_i, rst_ni)
  `DGS_ASSERT(PlaceAtFinish, !flush |-> (finish_place == finish), clk_i, rst_ni)
  `DGS_ASSERT(
      ClearEmpties,
      clear_q[1] |=> (!cur_active_q && !nxt_valid_q && !term_pending_q && (want_seq_q == '0) && (disc_valid_q == '0)),
      clk_i, rst_ni)
  `DGS_ASSERT(IdleAfterFlush, (flush && !drained) |=> !idle_o [* FlushPath], clk_i, rst_ni)
  `DGS_ASSERT(QuietCoversPipeline, QuietClocks > SetupLat + TreeLat + Stages, clk_i, rst_ni)
  // A tile can only be done after it has taken a splat, so a flag of another tile never counts.
  `DGS_ASSERT_NEVER(TermWithoutSplat, term_now && (count_q == '0), clk_i, rst_ni)
  for (genvar r = 1; r < Rows; r++) begin : g_row_seq
    `DGS_ASSERT(RowSeqEqual, row_seq_i[r] == row_seq_i[0], clk_i, rst_ni)
  end

endmodule
