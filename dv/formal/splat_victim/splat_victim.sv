// Proof harness of the victim choice and the pin limit of splat fetch, with way states a clock old.
module splat_victim_harness
  import dgs_pkg::*;
  import dgs_splat_pkg::*;
(
    input logic                  clk,
    // the set a clock ago, and a write of the other slot in that clock
    input set_t                  old_tags,
    input logic                  other_write,
    input logic      [ WayW-1:0] other_way,
    input logic                  other_miss,
    input way_t                  other_line,
    // counters a clock ago and their steps
    input tile_seq_t             old_cur,
    input logic      [ItemW-1:0] old_consumed,
    input logic      [FillW-1:0] old_issued,
    input logic      [FillW-1:0] old_returned,
    input logic                  advance,
    input logic                  take,
    input logic      [      1:0] issue_step,
    input logic                  return_step,
    // the lookup that resolves now
    input lookup_t               look,
    input logic      [ SetW-1:0] set,
    input logic      [ WayW-1:0] rotate,
    input logic      [FillW-1:0] fill
);

  localparam int unsigned PinW = $clog2(Ways + 1);
  localparam int unsigned MaxOutstanding = 2 * 8 + 128 + 2;

  // LIVE VALUES
  tile_seq_t cur, next, after;
  logic [ItemW-1:0] consumed;
  logic [FillW-1:0] issued, returned;
  set_t tags;

  assign cur = old_cur + TileSeqW'(advance);
  assign next = cur + 1'b1;
  assign after = cur + 2'd2;
  assign consumed = advance ? '0 : old_consumed + ItemW'(take);
  assign issued = old_issued + FillW'(issue_step);
  assign returned = old_returned + FillW'(return_step);

  always_comb begin
    tags = old_tags;
    if (other_write) begin
      tags[other_way] = other_line;
    end
  end

  // WAY STATE AS THE SLOT HOLDS IT, taken a clock ago and patched with the other write
  way_state_t old_state, state;
  logic tag_equal;

  logic [TagW-1:0] look_tag;

  assign look_tag = tag_of(look.tok.tile.view, look.tok.key[GaussIdxW-1:SetW]);
  assign old_state = state_of(
      old_tags, look_tag, old_cur, old_consumed, old_issued + FillW'(2), old_returned
  );
  assign tag_equal = (other_line.tag == look_tag);
  assign state = other_write ? state_written(
      old_state, other_way, other_miss, tag_equal, other_line.user_seq, old_cur
  ) : old_state;

  logic head, hit, pin_ok, victim_valid;
  set_t   tags_next;
  entry_t entry;

  dgs_splat_lookup u_lookup (
      .clk_i         (clk),
      .rst_ni        (1'b1),
      .valid_i       (1'b1),
      .tags_i        (tags),
      .state_i       (state),
      .look_i        (look),
      .set_i         (set),
      .rotate_i      (rotate),
      .cur_seq_i     (cur),
      .after_seq_i   (after),
      .fill_i        (fill),
      .head_o        (head),
      .hit_o         (hit),
      .pin_ok_o      (pin_ok),
      .victim_valid_o(victim_valid),
      .tags_next_o   (tags_next),
      .entry_o       (entry)
  );

  // LIVE WAY FACTS
  function automatic logic busy_now(way_t line);
    return line.valid && line.pend && fill_busy(line.fill, issued, returned);
  endfunction

  function automatic logic taken_now(way_t line);
    return (line.user_seq < cur) || ((line.user_seq == cur) && (line.user_idx < consumed));
  endfunction

  function automatic logic [PinW-1:0] held(set_t lines, tile_seq_t first_seq, tile_seq_t last_seq);
    logic [PinW-1:0] count;
    count = '0;
    for (int w = 0; w < Ways; w++) begin
      count = count + PinW'(lines[w].valid &&
                            ((lines[w].user_seq == first_seq) || (lines[w].user_seq == last_seq)));
    end
    return count;
  endfunction

  // ENVIRONMENT
  // Tile numbers restart at every job and a job has far fewer than 65,536 tiles, so the window
  // never wraps, and a tile has at most one item per Gaussian. Fills return in order and never pass the issued count.
  logic [FillW-1:0] old_outstanding;
  tile_seq_t seq;

  assign old_outstanding = old_issued - old_returned;
  assign seq = look.tok.tile.seq;

  always_comb begin
    assume (old_cur < TileSeqW'(16'hfff0));
    assume (old_consumed < ItemW'(MaxGaussians));
    assume (old_outstanding <= FillW'(MaxOutstanding));
    assume (!(return_step && (old_outstanding == '0)));
    assume (issue_step != 2'd3);
    // the lookup and the other writer belong to the window
    assume ((seq == cur) || (seq == next) || (seq == after));
    assume (look.tok.kind == TokItem);
    assume ((other_line.user_seq >= old_cur) && (other_line.user_seq <= old_cur + 2'd2));
    // a miss of the other slot installs a line with a fill of the last clock
    if (other_write && other_miss) begin
      assume (other_line.valid && other_line.pend);
      assume ((other_line.fill == old_issued) || ((other_line.fill == old_issued + 1'b1) &&
                                                  (issue_step != '0)));
      assume (issue_step != '0);
    end
    // a hit only moves the last reader of a valid line, never to an earlier tile
    if (other_write && !other_miss) begin
      assume (old_tags[other_way].valid && other_line.valid);
      assume (other_line.tag == old_tags[other_way].tag);
      assume (other_line.fill == old_tags[other_way].fill);
      assume (other_line.pend == old_tags[other_way].pend);
      assume (other_line.user_seq >= old_tags[other_way].user_seq);
    end
    // no line is read by a tile beyond the window, and a set holds a tag once
    for (int w = 0; w < Ways; w++) begin
      assume (!old_tags[w].valid || (old_tags[w].user_seq <= old_cur + 2'd2));
      for (int v = w + 1; v < Ways; v++) begin
        assume (!(old_tags[w].valid && old_tags[v].valid && (old_tags[w].tag == old_tags[v].tag)));
      end
      if (other_write && other_miss) begin
        assume (!(old_tags[w].valid && (old_tags[w].tag == other_line.tag)));
      end
    end
    // the set kept the pin limit of its window a clock ago and now, as every write checks it
    assume (held(old_tags, old_cur + 1'b1, old_cur + 2'd2) <= PinW'(Ways - 1));
    assume (held(old_tags, old_cur + 2'd2, old_cur + 2'd2) <= PinW'(Ways - 2));
    assume (held(tags, old_cur + 1'b1, old_cur + 2'd2) <= PinW'(Ways - 1));
    assume (held(tags, old_cur + 2'd2, old_cur + 2'd2) <= PinW'(Ways - 2));
    assume (held(tags, next, after) <= PinW'(Ways - 1));
    assume (held(tags, after, after) <= PinW'(Ways - 2));
  end

  // A way frees itself when it is not held by a later tile and its fill returns, the raster
  // takes its reader, or it is free already and the state a clock old did not show it yet
  logic [Ways-1:0] freeing;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      freeing[w] = tags[w].valid && (tags[w].user_seq != next) && (tags[w].user_seq != after) &&
          (busy_now(tags[w]) || (tags[w].user_seq == cur) || taken_now(tags[w]));
    end
  end

  // PROPERTIES
  logic [WayW-1:0] way;
  logic can_write;

  assign way = entry.line[WayW-1:0];
  assign can_write = pin_ok && (hit || victim_valid);

  always_comb begin
    // R3: a miss never takes a line whose fill is outstanding or whose last reader is queued
    if (!hit && victim_valid) begin
      assert (!tags[way].valid || (!busy_now(tags[way]) && taken_now(tags[way])));
    end
    // R2: the current tile is never held at the pin limit, and a set without a victim for it
    // holds a way that a returning fill or the raster will free
    if (seq == cur) begin
      assert (pin_ok);
    end
    if ((seq == cur) && !hit && !victim_valid) begin
      assert (freeing != '0);
    end
    // and every write keeps the pin limit
    if (can_write) begin
      assert (held(tags_next, next, after) <= PinW'(Ways - 1));
      assert (held(tags_next, after, after) <= PinW'(Ways - 2));
    end
  end

endmodule
