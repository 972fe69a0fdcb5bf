// Key scatter: row spans of pass two into sixteen write-combining banks.
`include "dgs_assert.svh"

module dgs_binner_scatter
  import dgs_pkg::*;
#(
    parameter int unsigned RowLanes = 4,
    parameter int unsigned CountW   = 20,
    parameter int unsigned KeyIdxW  = 29,
    parameter int unsigned WcbSets  = 16
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 clear_i,
    input  logic                                 stop_i,
    input  addr_t                                half_base_i,
    input  tile_coord_t                          first_row_i,
    input  tile_coord_t                          rows_i,
    input  tile_coord_t                          tiles_x_i,
    // tile state set-up
    input  logic                                 init_valid_i,
    input  tile_coord_t                          init_ty_i,
    input  tile_coord_t                          init_tx_i,
    input  logic        [ KeyIdxW-1:0]           init_base_i,
    input  logic        [  CountW-1:0]           init_count_i,
    // row spans from the coverage block
    input  logic                                 in_valid_i,
    output logic                                 in_ready_o,
    input  logic        [         1:0][KeyW-1:0] in_key_i,         // lower and upper lanes
    input  logic        [RowLanes-1:0]           in_span_valid_i,
    input  tile_coord_t [RowLanes-1:0]           in_ty_i,
    input  tile_coord_t [RowLanes-1:0]           in_tx_lo_i,
    input  tile_coord_t [RowLanes-1:0]           in_tx_hi_i,
    // band end
    input  logic                                 flush_all_i,
    output logic                                 flush_done_o,
    input  logic                                 check_start_i,
    output logic                                 check_done_o,
    output logic                                 check_bad_o,
    output logic                                 err_over_o,
    output logic                                 idle_o,
    output logic        [         3:0]           keys_o,
    // writes
    output logic                                 req_valid_o,
    input  logic                                 req_ready_i,
    output wr_req_t                              req_o,
    output logic                                 beat_valid_o,
    input  logic                                 beat_ready_i,
    output wr_beat_t                             beat_o
);

  localparam int unsigned Banks = 16;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned RunTiles = 8;

  // SPAN EXPANSION
  // Tile (tx, ty) lives in bank (tx + 3 ty) mod 16, so a run of eight
  // neighbouring tiles takes eight different banks. A row is cut into full
  // runs of eight tiles and a tail of one to eight tiles. The banks of every
  // tail and the pairs of tails that share a bank are computed ahead of the
  // group queue, so the expander's choice is a short chain of gates. Keys of a
  // tile may go out in any order.
  localparam int unsigned FullW = $clog2((MaxTilesDim + 7) / 8);

  typedef struct packed {
    tile_coord_t      ty;
    tile_coord_t      lo;      // next full run
    logic [FullW-1:0] full;    // full runs left
    tile_coord_t      tail;    // first tile of the tail
    logic [BankW-1:0] shift;   // bank of the next full run's first tile
    logic [BankW-1:0] tshift;  // bank of the tail's first tile
    logic [Banks-1:0] mask;    // banks of the tail
  } row_t;

  localparam int unsigned HalfLanes = RowLanes / 2;

  typedef struct packed {
    logic [1:0][KeyW-1:0]              key;       // the upper lanes' rows take key 1
    row_t [RowLanes-1:0]               row;
    logic [RowLanes-1:0]               band;
    logic [RowLanes-1:0]               has_full;
    logic [RowLanes-1:0][RowLanes-1:0] conflict;  // row l against earlier row k
  } group_t;

  function automatic logic [Banks-1:0] run_mask(input logic [3:0] width,
                                                input logic [BankW-1:0] rot);
    logic [2*Banks-1:0] wide;
    wide = (2 * Banks)'(8'hff >> (4'd8 - width)) << rot;
    return wide[Banks-1:0] | wide[2*Banks-1:Banks];
  endfunction

  // GROUP PLAN: band, full runs, tail banks and the pairs of tails that share a bank
  row_t [RowLanes-1:0] plan_row;
  logic [RowLanes-1:0] in_band, span_reversed;
  group_t group_in, group;
  logic group_valid, group_pop;
  logic [1:0] group_count;

  always_comb begin
    for (int l = 0; l < RowLanes; l++) begin
      tile_coord_t diff;
      in_band[l] = in_span_valid_i[l] && (in_ty_i[l] >= first_row_i) &&
          ({1'b0, in_ty_i[l]} < {1'b0, first_row_i} + {1'b0, rows_i});
      diff = in_tx_hi_i[l] - in_tx_lo_i[l];
      span_reversed[l] = in_band[l] && (in_tx_hi_i[l] < in_tx_lo_i[l]);
      plan_row[l].ty = in_ty_i[l];
      plan_row[l].lo = in_tx_lo_i[l];
      plan_row[l].full = in_band[l] ? FullW'(diff >> 3) : '0;
      plan_row[l].tail = in_tx_lo_i[l] + (diff & ~tile_coord_t'(7));
      plan_row[l].shift = BankW'(in_tx_lo_i[l] + (in_ty_i[l] << 1) + in_ty_i[l]);
      plan_row[l].tshift = plan_row[l].shift + BankW'(diff & ~tile_coord_t'(7));
      plan_row[l].mask = run_mask({1'b0, diff[2:0]} + 4'd1, plan_row[l].tshift);
    end
    group_in.key = in_key_i;
    group_in.row = plan_row;
    group_in.band = in_band;
    group_in.conflict = '0;
    for (int l = 0; l < RowLanes; l++) begin
      group_in.has_full[l] = (plan_row[l].full != '0);
      for (int k = 0; k < l; k++) begin
        group_in.conflict[l][k] = ((plan_row[l].mask & plan_row[k].mask) != '0);
      end
    end
  end

  // GROUP QUEUE
  dgs_fifo #(
      .Width($bits(group_t)),
      .Depth(2)
  ) u_groups (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (group_in),
      .out_valid_o(group_valid),
      .out_ready_i(group_pop),
      .out_data_o (group),
      .count_o    (group_count)
  );

  // EXPANDER
  // The held group sends its tails first, as many as fit in row order, and
  // then its full runs, one per clock. Its last clock is known without the
  // row-order choice: no two pending tails share a bank and no full run is
  // left. While it sends tails, the next group's tails join in row order on
  // banks that no pending tail of the held group touches, so the join never
  // waits for the row-order choice.
  logic held_q;
  logic [1:0][KeyW-1:0] held_key_q;
  row_t [RowLanes-1:0] held_row_q;
  logic [RowLanes-1:0] held_pending_q, held_full_q;
  logic [RowLanes-1:0][RowLanes-1:0] held_conflict_q;

  logic in_tails, tails_clash, held_last, lead_one, take_in, issue;
  logic [RowLanes-1:0] take, lead, merge, left;
  logic [Banks-1:0] held_used, used, full_mask;
  logic [RowLanes-1:0][Banks-1:0] run_banks;
  logic [Banks-1:0] bank_ready, bank_valid;
  tile_coord_t [Banks-1:0] bank_tx, bank_ty;
  logic [Banks-1:0][KeyW-1:0] bank_key;
  logic head_done;
  logic [RowLanes-1:0] head_sent_q;  // tails of the queue head already sent

  assign in_tails = held_q && (held_pending_q != '0);
  assign lead = held_full_q & (~held_full_q + 1'b1);

  // A full run takes eight of the banks, and the others stay free for the next group
  always_comb begin
    full_mask = '0;
    for (int l = 0; l < RowLanes; l++) begin
      run_banks[l] = run_mask(4'(RunTiles), held_row_q[l].shift);
      if (lead[l]) full_mask = full_mask | run_banks[l];
    end
  end

  always_comb begin
    tails_clash = 1'b0;
    held_used = '0;
    lead_one = 1'b0;
    for (int l = 0; l < RowLanes; l++) begin
      if (held_pending_q[l]) held_used = held_used | held_row_q[l].mask;
      for (int k = 0; k < l; k++) begin
        if (held_pending_q[l] && held_pending_q[k] && held_conflict_q[l][k]) tails_clash = 1'b1;
      end
      if (lead[l] && (held_row_q[l].full == FullW'(1))) lead_one = 1'b1;
    end
    if (held_q && !in_tails) held_used = full_mask;
  end

  // Tails of the held group in row order, on a clock that is not its last
  always_comb begin
    for (int l = 0; l < RowLanes; l++) begin
      take[l] = held_pending_q[l];
      for (int k = 0; k < l; k++) begin
        if (take[k] && held_conflict_q[l][k]) take[l] = 1'b0;
      end
    end
  end

  assign held_last = !held_q ||
      (in_tails ? (!tails_clash && (held_full_q == '0)) :
                  (((held_full_q & ~lead) == '0) && lead_one));
  assign take_in = group_valid && held_last;

  // Tails of the next group on banks that the held group no longer needs
  always_comb begin
    for (int l = 0; l < RowLanes; l++) begin
      merge[l] = group_valid && group.band[l] && !head_sent_q[l] &&
          ((group.row[l].mask & held_used) == '0);
      for (int k = 0; k < l; k++) begin
        if (merge[k] && group.conflict[l][k]) merge[l] = 1'b0;
      end
    end
  end

  always_comb begin
    used = '0;
    for (int l = 0; l < RowLanes; l++) begin
      if (in_tails && take[l]) used = used | held_row_q[l].mask;
      if (merge[l]) used = used | group.row[l].mask;
    end
    if (held_q && !in_tails) used = used | full_mask;
  end

  assign left = group.band & ~merge & ~head_sent_q;
  assign head_done = (left == '0) && (group.has_full == '0);

  // Runs go out when every bank they touch can take its key
  assign issue = ((used & ~bank_ready) == '0);
  assign bank_valid = issue ? used : '0;
  assign group_pop = take_in && issue;

  // Runs of one clock cover disjoint banks, so each bank's key comes from an AND-OR select
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      tile_coord_t start, ty;
      logic [BankW-1:0] shift;
      logic from_group, upper;
      start = '0;
      ty = '0;
      shift = '0;
      from_group = 1'b0;
      upper = 1'b0;
      for (int l = 0; l < RowLanes; l++) begin
        if (in_tails && take[l] && held_row_q[l].mask[b]) begin
          start = start | held_row_q[l].tail;
          ty = ty | held_row_q[l].ty;
          shift = shift | held_row_q[l].tshift;
          upper = upper | (l >= HalfLanes);
        end
        if (held_q && !in_tails && lead[l] && run_banks[l][b]) begin
          start = start | held_row_q[l].lo;
          ty = ty | held_row_q[l].ty;
          shift = shift | held_row_q[l].shift;
          upper = upper | (l >= HalfLanes);
        end
        if (merge[l] && group.row[l].mask[b]) begin
          start = start | group.row[l].tail;
          ty = ty | group.row[l].ty;
          shift = shift | group.row[l].tshift;
          from_group = 1'b1;
          upper = upper | (l >= HalfLanes);
        end
      end
      bank_tx[b]  = start + tile_coord_t'(BankW'(BankW'(b) - shift));
      bank_ty[b]  = ty;
      bank_key[b] = from_group ? group.key[upper] : held_key_q[upper];
    end
  end

`ifndef SYNTHESIS
  // Every bank takes at most one run per clock
  logic bank_overlap;
  always_comb begin
    bank_overlap = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      int n;
      n = 0;
      for (int l = 0; l < RowLanes; l++) begin
        n += int'(in_tails && take[l] && held_row_q[l].mask[b]);
        n += int'(held_q && !in_tails && lead[l] && run_banks[l][b]);
        n += int'(merge[l] && group.row[l].mask[b]);
      end
      if (n > 1) bank_overlap = 1'b1;
    end
  end
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_pending_q <= '0;
      held_full_q <= '0;
      head_sent_q <= '0;
    end else if (clear_i) begin
      held_q <= 1'b0;
      held_pending_q <= '0;
      held_full_q <= '0;
      head_sent_q <= '0;
    end else if (issue) begin
      head_sent_q <= take_in ? '0 : head_sent_q | merge;
      if (!held_last) begin
        if (in_tails) begin
          held_pending_q <= held_pending_q & ~take;
        end else begin
          for (int l = 0; l < RowLanes; l++) begin
            if (lead[l] && (held_row_q[l].full == FullW'(1))) held_full_q[l] <= 1'b0;
          end
        end
      end else begin
        held_q <= take_in && !head_done;
        held_pending_q <= take_in ? left : '0;
        held_full_q <= take_in ? group.has_full : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      if (!held_last && !in_tails) begin
        for (int l = 0; l < RowLanes; l++) begin
          if (lead[l]) begin
            held_row_q[l].lo <= held_row_q[l].lo + tile_coord_t'(RunTiles);
            held_row_q[l].shift <= held_row_q[l].shift + BankW'(RunTiles);
            held_row_q[l].full <= held_row_q[l].full - 1'b1;
          end
        end
      end else if (held_last && take_in) begin
        held_key_q <= group.key;
        held_row_q <= group.row;
        held_conflict_q <= group.conflict;
      end
    end
  end

  // BANKS
  logic [Banks-1:0] flush_done, check_done, check_bad, err_over, key_taken, bank_busy;
  logic [Banks-1:0] b_req_valid, b_req_ready, b_beat_valid, b_beat_ready;
  wr_req_t  [Banks-1:0] b_req;
  wr_beat_t [Banks-1:0] b_beat;

  typedef struct packed {
    tile_coord_t                 ty;
    logic [TileCoordW-BankW-1:0] col;
    logic [KeyW-1:0]             key;
  } bank_in_t;

  logic [Banks-1:0] queue_busy;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    // A short queue in front of each bank keeps the expander off the bank's own stall logic
    bank_in_t queue_in, queue_out;
    logic queue_valid, queue_take;
    logic [1:0] queue_count;
    assign queue_in = '{ty: bank_ty[b], col: bank_tx[b][6:BankW], key: bank_key[b]};

    dgs_fifo #(
        .Width($bits(bank_in_t)),
        .Depth(2)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (clear_i),
        .in_valid_i (bank_valid[b]),
        .in_ready_o (bank_ready[b]),
        .in_data_i  (queue_in),
        .out_valid_o(queue_valid),
        .out_ready_i(queue_take),
        .out_data_o (queue_out),
        .count_o    (queue_count)
    );
    assign queue_busy[b] = (queue_count != '0);

    dgs_binner_wcb #(
        .Bank   (b),
        .Banks  (Banks),
        .CountW (CountW),
        .KeyIdxW(KeyIdxW),
        .Sets   (WcbSets)
    ) u_wcb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .clear_i(clear_i),
        .stop_i(stop_i),
        .half_base_i(half_base_i),
        .init_valid_i     (init_valid_i && (BankW'(init_tx_i + (init_ty_i << 1) + init_ty_i) == BankW'(b))),
        .init_ty_i(init_ty_i),
        .init_col_i(init_tx_i[6:BankW]),
        .init_base_i(init_base_i),
        .init_count_i(init_count_i),
        .in_valid_i(queue_valid),
        .in_ready_o(queue_take),
        .in_ty_i(queue_out.ty),
        .in_col_i(queue_out.col),
        .in_key_i(queue_out.key),
        .key_taken_o(key_taken[b]),
        .err_over_o(err_over[b]),
        .flush_all_i(flush_all_i),
        .flush_done_o(flush_done[b]),
        .check_start_i(check_start_i),
        .check_first_row_i(first_row_i),
        .check_rows_i(rows_i),
        .tiles_x_i(tiles_x_i),
        .check_done_o(check_done[b]),
        .check_bad_o(check_bad[b]),
        .busy_o(bank_busy[b]),
        .req_valid_o(b_req_valid[b]),
        .req_ready_i(b_req_ready[b]),
        .req_o(b_req[b]),
        .beat_valid_o(b_beat_valid[b]),
        .beat_ready_i(b_beat_ready[b]),
        .beat_o(b_beat[b])
    );
  end

  // BURST ARBITER, round robin into a request register; granted banks queue up for their beats
  logic [BankW-1:0] pick, last_pick_q, head;
  logic pick_found, queue_ready, head_valid, load;
  logic [1:0] queue_count;
  logic slot_valid_q;
  logic [BankW-1:0] slot_bank_q;
  wr_req_t slot_q;

  always_comb begin
    pick = last_pick_q;
    pick_found = 1'b0;
    for (int i = Banks; i >= 1; i--) begin
      if (b_req_valid[BankW'(last_pick_q+BankW'(i))]) begin
        pick = BankW'(last_pick_q + BankW'(i));
        pick_found = 1'b1;
      end
    end
  end

  // The port sees only the register, which keeps the pick off the port's request path
  assign req_valid_o = slot_valid_q && queue_ready && !stop_i;
  assign req_o = slot_q;
  assign load = pick_found && !stop_i && (!slot_valid_q || (req_valid_o && req_ready_i));
  for (genvar b = 0; b < Banks; b++) begin : g_grant
    assign b_req_ready[b]  = load && (pick == BankW'(b));
    assign b_beat_ready[b] = head_valid && (head == BankW'(b)) && beat_ready_i;
  end
  assign beat_valid_o = head_valid && b_beat_valid[head];
  assign beat_o = b_beat[head];

  dgs_fifo #(
      .Width(BankW),
      .Depth(2)
  ) u_owners (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (req_valid_o && req_ready_i),
      .in_ready_o (queue_ready),
      .in_data_i  (slot_bank_q),
      .out_valid_o(head_valid),
      .out_ready_i(beat_valid_o && beat_ready_i && beat_o.last),
      .out_data_o (head),
      .count_o    (queue_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pick_q  <= '0;
      slot_valid_q <= 1'b0;
    end else if (clear_i) begin
      slot_valid_q <= 1'b0;
    end else begin
      if (load) begin
        last_pick_q  <= pick;
        slot_valid_q <= 1'b1;
      end else if (req_valid_o && req_ready_i) begin
        slot_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      slot_q <= b_req[pick];
      slot_bank_q <= pick;
    end
  end

  // STATUS
  // Up to sixteen keys land per clock and the count leaves at up to fifteen, so a
  // short backlog is carried. The keys average well below fifteen per clock.
  logic [BankW:0] keys_now;
  logic [7:0] keys_backlog_q, keys_total;
  always_comb begin
    keys_now = '0;
    for (int b = 0; b < Banks; b++) keys_now = keys_now + (BankW + 1)'(key_taken[b]);
  end
  assign keys_total = keys_backlog_q + 8'(keys_now);
  assign keys_o = (keys_backlog_q > 8'd15) ? 4'd15 : keys_backlog_q[3:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keys_backlog_q <= '0;
    end else begin
      keys_backlog_q <= keys_total - 8'(keys_o);
    end
  end

  assign flush_done_o = (&flush_done) && (queue_count == '0) && !slot_valid_q &&
      (keys_backlog_q == '0);
  assign check_done_o = &check_done;
  assign check_bad_o = |check_bad;
  assign err_over_o = |err_over;
  assign idle_o = !in_valid_i && !group_valid && !held_q && (bank_busy == '0) && (queue_busy == '0);

  `DGS_ASSERT(req_hold, (req_valid_o && !req_ready_i) |=> ((req_valid_o && $stable(req_o)
                        ) || stop_i || $past(clear_i)), clk_i, rst_ni)
  `DGS_ASSERT_HANDSHAKE(beat_hs, beat_valid_o, beat_ready_i, beat_o, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(owners_range, queue_count > 2'd2, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(keys_backlog_wrap, keys_total < keys_backlog_q, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(slot_one_grant, $countones(b_req_ready) > 1, clk_i, rst_ni)
  `DGS_ASSERT(in_hs_hold, (in_valid_i && !in_ready_o) |=> (in_valid_i || stop_i), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(groups_range, group_count > 2'd2, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(merge_twice, (merge & head_sent_q) != '0, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(one_run_per_bank, issue && bank_overlap, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(held_empty, held_q && (held_pending_q == '0) && (held_full_q == '0), clk_i,
                    rst_ni)
  `DGS_ASSERT_NEVER(span_order, in_valid_i && (span_reversed != '0), clk_i, rst_ni)

endmodule
