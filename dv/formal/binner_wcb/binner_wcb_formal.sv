module binner_wcb_formal
  import dgs_pkg::*;
#(
    parameter int unsigned Sets = 2,
    parameter int unsigned CountW = 2,
    parameter int unsigned KeyIdxW = 6,
    parameter int unsigned ValueW = 3,
    parameter bit SharedBlocks = 1'b1,  // tiles of one set may share a 256-byte block
    parameter bit OneTileBand = 1'b0,  // the second tile gets no keys in the band
    localparam int unsigned Tiles = 2,
    localparam int unsigned Banks = 16,
    localparam int unsigned ColW = TileCoordW - $clog2(Banks),
    localparam int unsigned TileW = $clog2(Tiles)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               second_row_i,
    input logic [KeyIdxW-1:0] tile_base_i [Tiles],
    input logic [ CountW-1:0] tile_count_i[Tiles],
    input logic [ ValueW-1:0] watched_i,
    input logic               in_valid_i,
    input logic [  TileW-1:0] in_tile_i,
    input logic [ ValueW-1:0] in_key_i,
    input logic               flush_all_i,
    input logic               req_ready_i,
    input logic               beat_ready_i
);

  localparam int unsigned LineKeys = 8;

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // TILES AND WATCHED KEY, chosen in the first clock and held
  // Tile 0 is (0, 0) and tile 1 is (16, 0) or (29, 1), both in bank 0, so the two tiles share a
  // set or not as the solver picks.
  tile_coord_t tile_ty[Tiles];
  logic [ColW-1:0] tile_col[Tiles];
  logic second_row_q;
  logic [KeyIdxW-1:0] tile_base[Tiles], tile_base_q[Tiles];
  logic [CountW-1:0] tile_count[Tiles], tile_count_q[Tiles];
  logic [  KeyW-1:0] watched;
  logic [ValueW-1:0] watched_q;

  assign tile_ty[0] = '0;
  assign tile_col[0] = '0;
  assign tile_ty[1] = tile_coord_t'(second_row_i);
  assign tile_col[1] = ColW'(1);
  assign tile_base = tile_base_i;
  assign tile_count = tile_count_i;
  assign watched = KeyW'(watched_i);

  always_ff @(posedge clk_i) begin
    second_row_q <= second_row_i;
    tile_base_q <= tile_base_i;
    tile_count_q <= tile_count_i;
    watched_q <= watched_i;
  end

  always_comb begin
    if (started_q) begin
      assume (watched_i == watched_q && second_row_i == second_row_q);
      for (int t = 0; t < Tiles; t++) begin
        assume (tile_base_i[t] == tile_base_q[t] && tile_count_i[t] == tile_count_q[t]);
      end
    end
  end

  // TILE SET-UP, one tile per clock after reset
  logic [TileW:0] init_q;
  logic init_valid, ready;
  logic [TileW-1:0] init_tile;

  assign init_valid = (init_q < (TileW + 1)'(Tiles));
  assign init_tile = TileW'(init_q);
  assign ready = !init_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) init_q <= '0;
    else if (init_valid) init_q <= init_q + 1'b1;
  end

  // DUT
  logic in_ready, key_taken, err_over, flush_done, check_done, check_bad, busy;
  logic req_valid, beat_valid;
  wr_req_t  req;
  wr_beat_t beat;

  dgs_binner_wcb #(
      .Bank   (0),
      .Banks  (Banks),
      .CountW (CountW),
      .KeyIdxW(KeyIdxW),
      .Sets   (Sets)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (1'b0),
      .stop_i           (1'b0),
      .half_base_i      ('0),
      .init_valid_i     (init_valid && rst_ni),
      .init_ty_i        (tile_ty[init_tile]),
      .init_col_i       (tile_col[init_tile]),
      .init_base_i      (tile_base[init_tile]),
      .init_count_i     (tile_count[init_tile]),
      .in_valid_i       (in_valid_i),
      .in_ready_o       (in_ready),
      .in_ty_i          (tile_ty[in_tile_i]),
      .in_col_i         (tile_col[in_tile_i]),
      .in_key_i         (KeyW'(in_key_i)),
      .key_taken_o      (key_taken),
      .err_over_o       (err_over),
      .flush_all_i      (flush_all_i),
      .flush_done_o     (flush_done),
      .check_start_i    (1'b0),
      .check_first_row_i('0),
      .check_rows_i     ('0),
      .tiles_x_i        ('0),
      .check_done_o     (check_done),
      .check_bad_o      (check_bad),
      .busy_o           (busy),
      .req_valid_o      (req_valid),
      .req_ready_i      (req_ready_i),
      .req_o            (req),
      .beat_valid_o     (beat_valid),
      .beat_ready_i     (beat_ready_i),
      .beat_o           (beat)
  );

  // LISTS in tile order on 64-byte boundaries
  logic [KeyIdxW-1:0] first_end;

  assign first_end = tile_base[0] + KeyIdxW'(tile_count[0]) - 1'b1;

  always_comb begin
    assume ((KeyIdxW + 1)'(first_end) < (KeyIdxW + 1)'(tile_base[1]));
    if (!SharedBlocks) assume (first_end[KeyIdxW-1:5] != tile_base[1][KeyIdxW-1:5]);
    for (int t = 0; t < Tiles; t++) begin
      assume (tile_base[t][2:0] == '0);
      if (t == 0 || !OneTileBand) assume (tile_count[t] != '0);
      else assume (tile_count[t] == '0);
      assume ((KeyIdxW + 1)'(tile_base[t]) + (KeyIdxW + 1)'(tile_count[t]) <= (KeyIdxW + 1)'(1 << KeyIdxW));
    end
  end

  // KEYS, at most the tile's count, and a band-end flush once every tile has its keys and the
  // bank pipeline is empty
  logic [Tiles-1:0][CountW-1:0] sent_q;
  logic flushing_q, take;

  assign take = in_valid_i && in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      flushing_q <= 1'b0;
    end else begin
      if (take) sent_q[in_tile_i] <= sent_q[in_tile_i] + 1'b1;
      if (flush_all_i) flushing_q <= 1'b1;
      else if (flush_done) flushing_q <= 1'b0;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (int'(in_tile_i) < Tiles);
    if (in_valid_i) assume (rst_ni && ready && !flushing_q && !flush_all_i);
    if (in_valid_i) assume (sent_q[in_tile_i] < tile_count[in_tile_i]);
    if (flush_all_i) assume (rst_ni && ready && !flushing_q && !busy);
    for (int t = 0; t < Tiles; t++) begin
      if (flush_all_i) assume (sent_q[t] == tile_count[t]);
    end
  end

  // WATCHED KEY, taken at most once
  logic in_count_q;
  logic [TileW-1:0] watched_tile_q;

  always_comb begin
    if (take && KeyW'(in_key_i) == watched) assume (!in_count_q);
  end

  // WATCHED POSITION, given by the bank when it stores the key, and the last key written there
  logic placed_q, landed_q;
  logic [KeyIdxW-1:0] position_q;
  logic [ValueW-1:0] landed_key_q;
  logic [KeyIdxW-1:0] burst_q;  // key index of the burst's first lane
  logic [1:0] beat_q;
  logic place;

  assign place = dut.take_key && (dut.s2_key_q == watched);

  // Until it is written, the watched key must lie in the range and mask of its slot or of a queued
  // flush
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned PosW = 5;
  localparam int unsigned BlockW = KeyIdxW - PosW;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned SlotKeys = 32;

  logic [SetW-1:0] set_q;
  logic buffer_q;
  logic covered;

  always_comb begin
    logic [BlockW-1:0] block;
    logic [  PosW-1:0] offset;
    {block, offset} = position_q;
    covered = dut.slot_q[set_q].valid && dut.slot_q[set_q].buffer == buffer_q &&
        dut.slot_q[set_q].block == block && dut.slot_q[set_q].lo <= offset &&
        offset <= dut.slot_q[set_q].hi && dut.slot_q[set_q].written[offset];
    for (int k = 0; k < QueueDepth; k++) begin
      logic [SlotKeys+BlockW+2*PosW+SetW:0] entry;
      entry = dut.u_queue.mem_q[3'(dut.u_queue.rd_ptr_q+3'(k))];
      if (k < int'(dut.u_queue.count_q) && entry[SetW-1:0] == set_q && entry[SetW] == buffer_q &&
          entry[SetW+1+:PosW] >= offset && entry[SetW+1+PosW+:PosW] <= offset &&
          entry[SetW+1+2*PosW+:BlockW] == block && entry[SetW+1+2*PosW+BlockW+offset])
        covered = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q <= 1'b0;
      placed_q   <= 1'b0;
      landed_q   <= 1'b0;
      beat_q     <= '0;
    end else begin
      if (take && KeyW'(in_key_i) == watched) begin
        in_count_q <= 1'b1;
        watched_tile_q <= in_tile_i;
      end
      if (place) begin
        placed_q   <= 1'b1;
        position_q <= dut.s2_pos_q;
        set_q      <= dut.s2_set_q;
        buffer_q   <= dut.use_buffer;
      end
      if (req_valid && req_ready_i) begin
        burst_q <= KeyIdxW'(req.addr >> 3);
        beat_q  <= '0;
      end else if (beat_valid && beat_ready_i) begin
        beat_q <= beat_q + 1'b1;
        for (int j = 0; j < LineKeys; j++) begin
          if (placed_q && beat.strb[j*KeyBytes] &&
              (burst_q + KeyIdxW'({beat_q, 3'(j)}) == position_q)) begin
            landed_q <= 1'b1;
            landed_key_q <= ValueW'(beat.data[j*KeyW+:KeyW]);
          end
        end
      end
    end
  end

  // PROPERTIES
  // At band end every tile has all its keys. Each key must then hold the position it was given,
  // inside its own tile's list, and since the solver may watch any key, no two keys share one.
  always_comb begin
    if (rst_ni && started_q) begin
      assert (!err_over);
      if (place) begin
        assert (in_count_q && !placed_q);
        assert (dut.s2_pos_q >= tile_base[watched_tile_q]);
        assert ((KeyIdxW + 1)'(dut.s2_pos_q) < (KeyIdxW + 1)'(tile_base[watched_tile_q]) +
                                              (KeyIdxW + 1)'(tile_count[watched_tile_q]));
      end
      if (placed_q && !landed_q) assert (covered);
      if (flushing_q && flush_done) begin
        assert (placed_q == in_count_q);
        if (placed_q) assert (landed_q && landed_key_q == watched_i);
      end
      // Reach checks for the cover runs, the watched key's slot evicted, a band-end flush started
      // with the key still queued, and the end of a band of one to three keys
      if (!OneTileBand) begin
        cover (dut.evict && dut.queue_push && placed_q && !landed_q);
        cover (flush_all_i && placed_q && !landed_q);
      end else begin
        cover (flushing_q && flush_done && placed_q && tile_count[0] == 2'd1);
        cover (flushing_q && flush_done && placed_q && tile_count[0] == 2'd3);
      end
    end
  end

endmodule
