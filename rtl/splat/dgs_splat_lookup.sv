// Tag compare, victim choice and set update of one record lookup.
`include "dgs_assert.svh"

module dgs_splat_lookup
  import dgs_pkg::*;
  import dgs_splat_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  set_t                  tags_i,
    input  lookup_t               look_i,
    input  logic      [ SetW-1:0] set_i,
    input  logic      [ WayW-1:0] rotate_i,
    input  tile_seq_t             cur_seq_i,
    input  tile_seq_t             next_seq_i,      // cur_seq_i + 1
    input  tile_seq_t             after_seq_i,     // cur_seq_i + 2
    input  logic      [ItemW-1:0] consumed_i,
    input  logic      [FillW-1:0] issued_i,
    input  logic      [FillW-1:0] returned_i,
    input  logic      [FillW-1:0] fill_i,          // number of a fill issued by this lookup
    output logic                  head_o,          // lookup of a later tile, not the current one
    output logic                  hit_o,
    output logic                  pin_ok_o,
    output logic                  victim_valid_o,
    output set_t                  tags_next_o,
    output entry_t                entry_o
);

  key_tok_t tok;
  logic [TagW-1:0] tag;
  logic [WayW-1:0] hit_way, victim;
  logic [Ways-1:0] busy, free_way, held_next, held_after;
  logic [2:0] next_pins, after_pins;
  logic look_after, hit_held, hit_after;

  assign tok = look_i.tok;
  assign tag = {tok.tile.view, tok.key[GaussIdxW-1:SetW]};
  assign head_o = (tok.tile.seq != cur_seq_i);
  assign look_after = (tok.tile.seq == after_seq_i);

  logic [Ways-1:0] tag_match;
  for (genvar w = 0; w < Ways; w++) begin : g_match
    assign tag_match[w] = tags_i[w].valid && (tags_i[w].tag == tag);
  end

  // WAY STATE
  always_comb begin
    hit_o = 1'b0;
    hit_way = '0;
    next_pins = '0;
    after_pins = '0;
    for (int w = 0; w < Ways; w++) begin
      logic consumed;
      busy[w] = tags_i[w].valid && tags_i[w].pend &&
          fill_busy(tags_i[w].fill, issued_i, returned_i);
      consumed = (tags_i[w].user_seq < cur_seq_i) ||
          ((tags_i[w].user_seq == cur_seq_i) && (tags_i[w].user_idx < consumed_i));
      free_way[w] = !tags_i[w].valid || (!busy[w] && consumed);
      held_after[w] = tags_i[w].valid && (tags_i[w].user_seq == after_seq_i);
      held_next[w] = held_after[w] || (tags_i[w].valid && (tags_i[w].user_seq == next_seq_i));
      next_pins = next_pins + 3'(held_next[w]);
      after_pins = after_pins + 3'(held_after[w]);
      if (tags_i[w].valid && (tags_i[w].tag == tag)) begin
        hit_o   = 1'b1;
        hit_way = WayW'(w);
      end
    end
  end

  // VICTIM, an empty way first, else a free way from a rotating start
  always_comb begin
    victim_valid_o = 1'b0;
    victim = '0;
    for (int k = Ways - 1; k >= 0; k--) begin
      logic [WayW-1:0] w;
      w = rotate_i + WayW'(k);
      if (free_way[w]) begin
        victim_valid_o = 1'b1;
        victim = w;
      end
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!tags_i[w].valid) begin
        victim_valid_o = 1'b1;
        victim = WayW'(w);
      end
    end
  end

  // PIN LIMIT
  // The two later tiles together may hold all ways of a set but one, and the tile after next
  // all but two, so that the current tile can always allocate and the next one is not shut
  // out by the tile behind it. A hit on a way that a later tile already holds adds no pin.
  assign hit_held = |(tag_match & held_next);
  assign hit_after = |(tag_match & held_after);
  assign pin_ok_o = !head_o || ((hit_held || (next_pins < 3'(Ways - 1))) &&
      (!look_after || hit_after || (after_pins < 3'(Ways - 2))));

  // SET UPDATE
  always_comb begin
    tags_next_o = tags_i;
    for (int w = 0; w < Ways; w++) begin
      tags_next_o[w].pend = busy[w];
    end
    if (hit_o) begin
      // A line already held by the next tile keeps that later position
      if (!(tags_i[hit_way].user_seq > tok.tile.seq)) begin
        tags_next_o[hit_way].user_seq = tok.tile.seq;
        tags_next_o[hit_way].user_idx = look_i.idx;
      end
    end else begin
      tags_next_o[victim].valid = 1'b1;
      tags_next_o[victim].pend = 1'b1;
      tags_next_o[victim].tag = tag;
      tags_next_o[victim].fill = fill_i;
      tags_next_o[victim].user_seq = tok.tile.seq;
      tags_next_o[victim].user_idx = look_i.idx;
    end
  end

  always_comb begin
    entry_o.kind = tok.kind;
    entry_o.tile = tok.tile;
    entry_o.line = hit_o ? {set_i, hit_way} : {set_i, victim};
    entry_o.wait_fill = (tok.kind != TokItem) ? 1'b0 : hit_o ? busy[hit_way] : 1'b1;
    entry_o.fill = hit_o ? tags_i[hit_way].fill : fill_i;
  end

  logic unused_key;
  assign unused_key = ^tok.key[KeyW-1:GaussIdxW];

  `DGS_ASSERT_NEVER(victim_busy,
                    valid_i && (tok.kind == TokItem) && !hit_o && victim_valid_o && busy[victim],
                    clk_i, rst_ni)
  `DGS_ASSERT_NEVER(two_hits, valid_i && ($countones(tag_match) > 1), clk_i, rst_ni)

endmodule
