// Key scatter: row spans of pass two into eight write-combining banks.
`include "dgs_assert.svh"

module dgs_binner_scatter
  import dgs_pkg::*;
#(
    parameter int unsigned RowLanes = 4,
    parameter int unsigned CountW   = 20,
    parameter int unsigned KeyIdxW  = 29
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       stop_i,
    input  addr_t                      half_base_i,
    input  tile_coord_t                first_row_i,
    input  tile_coord_t                rows_i,
    input  tile_coord_t                tiles_x_i,
    // tile state set-up
    input  logic                       init_valid_i,
    input  tile_coord_t                init_ty_i,
    input  tile_coord_t                init_tx_i,
    input  logic        [ KeyIdxW-1:0] init_base_i,
    input  logic        [  CountW-1:0] init_count_i,
    // row spans from the coverage block
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic        [    KeyW-1:0] in_key_i,
    input  logic        [RowLanes-1:0] in_span_valid_i,
    input  tile_coord_t [RowLanes-1:0] in_ty_i,
    input  tile_coord_t [RowLanes-1:0] in_tx_lo_i,
    input  tile_coord_t [RowLanes-1:0] in_tx_hi_i,
    // band end
    input  logic                       flush_all_i,
    output logic                       flush_done_o,
    input  logic                       check_start_i,
    output logic                       check_done_o,
    output logic                       check_bad_o,
    output logic                       err_over_o,
    output logic                       idle_o,
    output logic        [         3:0] keys_o,
    // writes
    output logic                       req_valid_o,
    input  logic                       req_ready_i,
    output wr_req_t                    req_o,
    output logic                       beat_valid_o,
    input  logic                       beat_ready_i,
    output wr_beat_t                   beat_o
);

  localparam int unsigned Banks = 8;
  localparam int unsigned LaneW = $clog2(RowLanes);

  // SPAN EXPANSION
  // Tile (tx, ty) lives in bank (tx + 3 ty) mod 8, so a run of up to eight
  // neighbouring tiles fills distinct banks and the short spans of a few
  // neighbouring rows mostly land in different banks in the same clock. A
  // group that needs more than one clock is held, and the next group's spans
  // join it in the clock that finishes it.
  localparam int unsigned Cands = 2 * RowLanes;
  localparam int unsigned CandW = $clog2(Cands);

  logic held_q;
  logic [KeyW-1:0] held_key_q;
  logic [RowLanes-1:0] held_pending_q;
  tile_coord_t [RowLanes-1:0] held_ty_q, held_lo_q, held_hi_q;

  logic [RowLanes-1:0] in_band;
  logic [Cands-1:0] pending, take;
  tile_coord_t [Cands-1:0] c_ty, c_lo, c_end, c_hi;
  logic [Cands-1:0][2:0] shift;
  logic [Cands-1:0][Banks-1:0] mask;
  logic [Cands-1:0] whole;
  logic [Banks-1:0] used;
  logic [Banks-1:0] bank_ready, bank_valid;
  logic [Banks-1:0][CandW-1:0] bank_cand;
  tile_coord_t [Banks-1:0] bank_tx, bank_ty;
  logic [Banks-1:0][KeyW-1:0] bank_key;
  logic [CandW-1:0] lead;
  logic lead_found, lead_last, held_done, take_in, issue;

  // INPUT QUEUE
  // The expander works from registers, and the coverage block sees only the
  // queue's own ready, so its stall does not wait on the expander.
  typedef struct packed {
    logic [KeyW-1:0]            key;
    logic [RowLanes-1:0]        band;
    tile_coord_t [RowLanes-1:0] ty;
    tile_coord_t [RowLanes-1:0] lo;
    tile_coord_t [RowLanes-1:0] hi;
  } group_t;

  group_t group_in, group;
  logic group_valid, group_pop;
  logic [1:0] group_count;

  // Rows outside the band carry no keys
  for (genvar l = 0; l < RowLanes; l++) begin : g_band
    assign in_band[l] = in_span_valid_i[l] && (in_ty_i[l] >= first_row_i) &&
        ({1'b0, in_ty_i[l]} < {1'b0, first_row_i} + {1'b0, rows_i});
  end
  assign group_in = '{
          key: in_key_i,
          band: in_band,
          ty: in_ty_i,
          lo: in_tx_lo_i,
          hi: in_tx_hi_i
      };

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

  function automatic logic [Banks-1:0] run_mask(input logic [3:0] width, input logic [2:0] rot);
    logic [2*Banks-1:0] wide;
    wide = {8'h00, 8'hff >> (4'd8 - width)} << rot;
    return wide[Banks-1:0] | wide[2*Banks-1:Banks];
  endfunction

  // Candidates 0..7 are the held group's rows, 8..15 the incoming group's
  always_comb begin
    for (int l = 0; l < RowLanes; l++) begin
      pending[l] = held_q && held_pending_q[l];
      c_ty[l] = held_ty_q[l];
      c_lo[l] = held_lo_q[l];
      c_end[l] = held_hi_q[l];
      pending[RowLanes+l] = group_valid && group.band[l];
      c_ty[RowLanes+l] = group.ty[l];
      c_lo[RowLanes+l] = group.lo[l];
      c_end[RowLanes+l] = group.hi[l];
    end
    for (int c = 0; c < Cands; c++) begin
      logic [7:0] span;
      span = {1'b0, c_end[c]} - {1'b0, c_lo[c]};
      whole[c] = (span <= 8'd7);
      c_hi[c] = whole[c] ? c_end[c] : c_lo[c] + tile_coord_t'(7);
      shift[c] = 3'(c_lo[c] + (c_ty[c] << 1) + c_ty[c]);
      mask[c] = run_mask(4'(c_hi[c] - c_lo[c]) + 4'd1, shift[c]);
    end

    // The lowest pending row of the oldest group may go out in part
    lead = '0;
    lead_found = 1'b0;
    for (int c = Cands - 1; c >= 0; c--) begin
      if (pending[c] && (held_q ? (c < RowLanes) : 1'b1)) begin
        lead = CandW'(c);
        lead_found = 1'b1;
      end
    end

    used = '0;
    take = '0;
    lead_last = 1'b0;
    if (lead_found) begin
      take[lead] = 1'b1;
      used = mask[lead];
      lead_last = whole[lead];
    end
    for (int l = 0; l < RowLanes; l++) begin
      if (pending[l] && !take[l] && whole[l] && ((mask[l] & used) == '0)) begin
        take[l] = 1'b1;
        used = used | mask[l];
      end
    end
    held_done = !held_q ||
        (((held_pending_q & ~take[RowLanes-1:0]) == '0) && (lead_last || lead >= CandW'(RowLanes)));
    take_in = group_valid && held_done;
    for (int l = 0; l < RowLanes; l++) begin
      if (take_in && pending[RowLanes+l] && !take[RowLanes+l] && whole[RowLanes+l] &&
          ((mask[RowLanes+l] & used) == '0)) begin
        take[RowLanes+l] = 1'b1;
        used = used | mask[RowLanes+l];
      end
    end
    if (!take_in) begin
      for (int l = 0; l < RowLanes; l++) begin
        if (take[RowLanes+l]) used = used & ~mask[RowLanes+l];
      end
      take[Cands-1:RowLanes] = '0;
    end

    for (int b = 0; b < Banks; b++) begin
      bank_cand[b] = '0;
      for (int c = 0; c < Cands; c++) begin
        if (take[c] && mask[c][b]) bank_cand[b] = CandW'(c);
      end
      bank_tx[b]  = c_lo[bank_cand[b]] + tile_coord_t'(3'(3'(b) - shift[bank_cand[b]]));
      bank_ty[b]  = c_ty[bank_cand[b]];
      bank_key[b] = (bank_cand[b] < CandW'(RowLanes)) ? held_key_q : group.key;
    end
  end

  // Runs go out when every bank they touch can take its key
  assign issue = ((used & ~bank_ready) == '0);
  assign bank_valid = issue ? used : '0;
  assign group_pop = take_in && issue;

  // What is left of a group after this clock
  logic [RowLanes-1:0] left_held, left_in;
  logic lead_part;
  assign lead_part = lead_found && !lead_last;
  always_comb begin
    left_held = held_pending_q & ~take[RowLanes-1:0];
    left_in   = group.band & ~take[Cands-1:RowLanes];
    if (lead_part && lead < CandW'(RowLanes)) left_held[lead[LaneW-1:0]] = 1'b1;
    if (lead_part && lead >= CandW'(RowLanes)) left_in[lead[LaneW-1:0]] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_pending_q <= '0;
    end else if (clear_i) begin
      held_q <= 1'b0;
      held_pending_q <= '0;
    end else if (issue) begin
      if (!held_done) begin
        held_pending_q <= left_held;
      end else if (take_in) begin
        held_q <= (left_in != '0);
        held_pending_q <= left_in;
      end else begin
        held_q <= 1'b0;
        held_pending_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      if (!held_done) begin
        if (lead_part) held_lo_q[lead[LaneW-1:0]] <= c_hi[lead] + 1'b1;
      end else if (take_in) begin
        held_key_q <= group.key;
        held_ty_q  <= group.ty;
        held_hi_q  <= group.hi;
        held_lo_q  <= group.lo;
        if (lead_part) held_lo_q[lead[LaneW-1:0]] <= c_hi[lead] + 1'b1;
      end
    end
  end

  // BANKS
  logic [Banks-1:0] flush_done, check_done, check_bad, err_over, key_taken, bank_busy;
  logic [Banks-1:0] b_req_valid, b_req_ready, b_beat_valid, b_beat_ready;
  wr_req_t  [Banks-1:0] b_req;
  wr_beat_t [Banks-1:0] b_beat;

  typedef struct packed {
    tile_coord_t     ty;
    logic [3:0]      col;
    logic [KeyW-1:0] key;
  } bank_in_t;

  logic [Banks-1:0] queue_busy;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    // A short queue in front of each bank keeps the expander off the bank's own stall logic
    bank_in_t queue_in, queue_out;
    logic queue_valid, queue_take;
    logic [1:0] queue_count;
    assign queue_in = '{ty: bank_ty[b], col: bank_tx[b][6:3], key: bank_key[b]};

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
        .CountW (CountW),
        .KeyIdxW(KeyIdxW)
    ) u_wcb (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .clear_i          (clear_i),
        .stop_i           (stop_i),
        .half_base_i      (half_base_i),
        .init_valid_i     (init_valid_i && (3'(init_tx_i + (init_ty_i << 1) + init_ty_i) == 3'(b))),
        .init_ty_i        (init_ty_i),
        .init_col_i       (init_tx_i[6:3]),
        .init_base_i      (init_base_i),
        .init_count_i     (init_count_i),
        .in_valid_i       (queue_valid),
        .in_ready_o       (queue_take),
        .in_ty_i          (queue_out.ty),
        .in_col_i         (queue_out.col),
        .in_key_i         (queue_out.key),
        .key_taken_o      (key_taken[b]),
        .err_over_o       (err_over[b]),
        .flush_all_i      (flush_all_i),
        .flush_done_o     (flush_done[b]),
        .check_start_i    (check_start_i),
        .check_first_row_i(first_row_i),
        .check_rows_i     (rows_i),
        .tiles_x_i        (tiles_x_i),
        .check_done_o     (check_done[b]),
        .check_bad_o      (check_bad[b]),
        .busy_o           (bank_busy[b]),
        .req_valid_o      (b_req_valid[b]),
        .req_ready_i      (b_req_ready[b]),
        .req_o            (b_req[b]),
        .beat_valid_o     (b_beat_valid[b]),
        .beat_ready_i     (b_beat_ready[b]),
        .beat_o           (b_beat[b])
    );
  end

  // BURST ARBITER, round robin; granted banks queue up for their beats
  logic [2:0] pick, last_pick_q, head;
  logic pick_found, queue_ready, head_valid;
  logic [1:0] queue_count;

  // An offered request stays with its bank until taken
  logic offer_q;
  logic [2:0] offer_pick_q;

  always_comb begin
    pick = last_pick_q;
    pick_found = 1'b0;
    for (int i = Banks; i >= 1; i--) begin
      if (b_req_valid[3'(last_pick_q+3'(i))]) begin
        pick = 3'(last_pick_q + 3'(i));
        pick_found = 1'b1;
      end
    end
    if (offer_q && b_req_valid[offer_pick_q]) begin
      pick = offer_pick_q;
      pick_found = 1'b1;
    end
  end

  assign req_valid_o = queue_ready && pick_found && !stop_i;
  assign req_o = b_req[pick];
  for (genvar b = 0; b < Banks; b++) begin : g_grant
    assign b_req_ready[b]  = req_valid_o && (pick == 3'(b)) && req_ready_i;
    assign b_beat_ready[b] = head_valid && (head == 3'(b)) && beat_ready_i;
  end
  assign beat_valid_o = head_valid && b_beat_valid[head];
  assign beat_o = b_beat[head];

  dgs_fifo #(
      .Width(3),
      .Depth(2)
  ) u_owners (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (req_valid_o && req_ready_i),
      .in_ready_o (queue_ready),
      .in_data_i  (pick),
      .out_valid_o(head_valid),
      .out_ready_i(beat_valid_o && beat_ready_i && beat_o.last),
      .out_data_o (head),
      .count_o    (queue_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pick_q <= '0;
      offer_q <= 1'b0;
      offer_pick_q <= '0;
    end else begin
      offer_q <= req_valid_o && !req_ready_i;
      offer_pick_q <= pick;
      if (req_valid_o && req_ready_i) begin
        last_pick_q <= pick;
      end
    end
  end

  // STATUS
  always_comb begin
    keys_o = '0;
    for (int b = 0; b < Banks; b++) keys_o = keys_o + 4'(key_taken[b]);
  end

  assign flush_done_o = (&flush_done) && (queue_count == '0);
  assign check_done_o = &check_done;
  assign check_bad_o = |check_bad;
  assign err_over_o = |err_over;
  assign idle_o = !in_valid_i && !group_valid && !held_q && (bank_busy == '0) && (queue_busy == '0);

  `DGS_ASSERT(req_hold, (req_valid_o && !req_ready_i) |=> ((req_valid_o && $stable(req_o)
                        ) || stop_i || $past(clear_i)), clk_i, rst_ni)
  `DGS_ASSERT_HANDSHAKE(beat_hs, beat_valid_o, beat_ready_i, beat_o, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(owners_range, queue_count > 2'd2, clk_i, rst_ni)
  `DGS_ASSERT(in_hs_hold, (in_valid_i && !in_ready_o) |=> (in_valid_i || stop_i), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(groups_range, group_count > 2'd2, clk_i, rst_ni)

endmodule
