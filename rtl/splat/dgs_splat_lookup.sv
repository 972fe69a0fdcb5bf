// Victim choice, pin limit and set update of one record lookup.
`include "dgs_assert.svh"

module dgs_splat_lookup
  import dgs_pkg::*;
  import dgs_splat_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  set_t                   tags_i,
    input  way_state_t             state_i,
    input  lookup_t                look_i,
    input  logic       [ SetW-1:0] set_i,
    input  logic       [ WayW-1:0] rotate_i,
    input  tile_seq_t              cur_seq_i,
    input  tile_seq_t              after_seq_i,     // cur_seq_i + 2
    input  logic       [FillW-1:0] fill_i,          // number of a fill issued by this lookup
    output logic                   head_o,          // lookup of a later tile, not the current one
    output logic                   hit_o,
    output logic                   pin_ok_o,
    output logic                   victim_valid_o,
    output set_t                   tags_next_o,
    output entry_t                 entry_o
);

  localparam int unsigned CountW = $clog2(Ways + 1);

  key_tok_t tok;
  logic [WayW-1:0] hit_way, victim;
  logic [CountW-1:0] later_pins, after_pins;
  logic look_after, hit_held, hit_after, unused_key;

  assign tok = look_i.tok;
  assign unused_key = ^{tok.key[KeyW-1:GaussIdxW], tok.key[SetW-1:0]};
  assign head_o = (tok.tile.seq != cur_seq_i);
  assign look_after = (tok.tile.seq == after_seq_i);
  assign hit_o = (state_i.match != '0);

  always_comb begin
    hit_way = '0;
    later_pins = '0;
    after_pins = '0;
    for (int w = 0; w < Ways; w++) begin
      later_pins = later_pins + CountW'(state_i.held_later[w]);
      after_pins = after_pins + CountW'(state_i.held_after[w]);
      if (state_i.match[w]) begin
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
      if (state_i.free[w]) begin
        victim_valid_o = 1'b1;
        victim = w;
      end
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!state_i.valid[w]) begin
        victim_valid_o = 1'b1;
        victim = WayW'(w);
      end
    end
  end

  // PIN LIMIT
  // The two later tiles together may hold all ways of a set but one, and the tile after next
  // all but two, so that the current tile can always allocate and the next one is not shut
  // out by the tile behind it. A hit on a way that a later tile already holds adds no pin.
  assign hit_held = |(state_i.match & state_i.held_later);
  assign hit_after = |(state_i.match & state_i.held_after);
  assign pin_ok_o = !head_o || ((hit_held || (later_pins < CountW'(Ways - 1))) &&
      (!look_after || hit_after || (after_pins < CountW'(Ways - 2))));

  // SET UPDATE
  always_comb begin
    tags_next_o = tags_i;
    for (int w = 0; w < Ways; w++) begin
      tags_next_o[w].pend = state_i.busy[w];
    end
    if (hit_o) begin
      // A line already held by a later tile keeps that later position
      if (!(tags_i[hit_way].user_seq > tok.tile.seq)) begin
        tags_next_o[hit_way].user_seq = tok.tile.seq;
        tags_next_o[hit_way].user_idx = look_i.idx;
      end
    end else begin
      tags_next_o[victim].valid = 1'b1;
      tags_next_o[victim].pend = 1'b1;
      tags_next_o[victim].tag = tag_of(tok.tile.view, tok.key[GaussIdxW-1:SetW]);
      tags_next_o[victim].fill = fill_i;
      tags_next_o[victim].user_seq = tok.tile.seq;
      tags_next_o[victim].user_idx = look_i.idx;
    end
  end

  always_comb begin
    entry_o.kind = tok.kind;
    entry_o.tile = tok.tile;
    entry_o.line = hit_o ? {set_i, hit_way} : {set_i, victim};
    entry_o.wait_fill = (tok.kind != TokItem) ? 1'b0 : hit_o ? state_i.busy[hit_way] : 1'b1;
    entry_o.fill = hit_o ? tags_i[hit_way].fill : fill_i;
  end

  `DGS_ASSERT_NEVER(
      victim_busy,
      valid_i && (tok.kind == TokItem) && !hit_o && victim_valid_o && state_i.busy[victim], clk_i,
      rst_ni)
  `DGS_ASSERT_NEVER(two_hits, valid_i && ($countones(state_i.match) > 1), clk_i, rst_ni)

endmodule
