// Record cache geometry and the entries of the splat queue.
package dgs_splat_pkg;

  import dgs_pkg::*;

  localparam int unsigned Records = 2048;
  localparam int unsigned Ways = 8;
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned Sets = Records / Ways;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned LineW = $clog2(Records);
  localparam int unsigned TagW = 1 + GaussIdxW - SetW;
  localparam int unsigned FillW = 16;
  localparam int unsigned ItemW = GaussCntW;  // items of one tile, up to every Gaussian

  typedef struct packed {
    logic             valid;
    logic             pend;      // a fill was issued, done once the fill counters pass it
    logic [TagW-1:0]  tag;
    logic [FillW-1:0] fill;
    tile_seq_t        user_seq;  // last queued entry that reads the line
    logic [ItemW-1:0] user_idx;
  } way_t;

  typedef way_t [Ways-1:0] set_t;

  // State of the ways of a set for one lookup, taken a clock before it is used
  typedef struct packed {
    logic [Ways-1:0] valid;
    logic [Ways-1:0] match;
    logic [Ways-1:0] busy;        // fill outstanding
    logic [Ways-1:0] free;
    logic [Ways-1:0] held_later;  // last reader is the next tile or the one after
    logic [Ways-1:0] held_after;  // last reader is the tile after next
  } way_state_t;

  typedef struct packed {
    tok_e             kind;
    tile_t            tile;
    logic [LineW-1:0] line;
    logic             wait_fill;
    logic [FillW-1:0] fill;
  } entry_t;

  typedef struct packed {
    key_tok_t         tok;
    logic [ItemW-1:0] idx;
  } lookup_t;

  // Fills return in issue order, so a fill is outstanding while its number lies between
  // the counters
  function automatic logic fill_busy(logic [FillW-1:0] id, logic [FillW-1:0] issued,
                                     logic [FillW-1:0] returned);
    return (FillW'(id - returned) < FillW'(issued - returned));
  endfunction

  // A way state that is a clock old errs on the safe side. Fills only return and the raster
  // only moves on, so an old state shows more busy, held and unconsumed ways. The fills of the
  // current clock are covered by the issued bound, which is two ahead of the fill counter.
  function automatic way_state_t state_of(
      set_t set, logic [TagW-1:0] tag, tile_seq_t cur_seq, logic [ItemW-1:0] consumed,
      logic [FillW-1:0] issued_bound, logic [FillW-1:0] returned);
    way_state_t state;
    tile_seq_t next_seq, after_seq;
    next_seq  = cur_seq + 1'b1;
    after_seq = cur_seq + TileSeqW'(2);
    for (int w = 0; w < Ways; w++) begin
      logic taken;
      state.valid[w] = set[w].valid;
      state.match[w] = set[w].valid && (set[w].tag == tag);
      state.busy[w] = set[w].valid && set[w].pend && fill_busy(set[w].fill, issued_bound, returned);
      taken = (set[w].user_seq < cur_seq) ||
          ((set[w].user_seq == cur_seq) && (set[w].user_idx < consumed));
      state.free[w] = !set[w].valid || (!state.busy[w] && taken);
      state.held_after[w] = set[w].valid && (set[w].user_seq == after_seq);
      state.held_later[w] = state.held_after[w] || (set[w].valid && (set[w].user_seq == next_seq));
    end
    return state;
  endfunction

  // State after another lookup wrote one way of the set. The written way is shown as not free,
  // which errs on the safe side, and the rest is known from the writer's own lookup.
  function automatic way_state_t state_written(way_state_t state, logic [WayW-1:0] way, logic miss,
                                               logic tag_equal, tile_seq_t writer_seq,
                                               tile_seq_t cur_seq);
    way_state_t result;
    logic later, after;
    later = (writer_seq == cur_seq + 1'b1) || (writer_seq == cur_seq + TileSeqW'(2));
    after = (writer_seq == cur_seq + TileSeqW'(2));
    result = state;
    result.valid[way] = 1'b1;
    result.free[way] = 1'b0;
    if (miss) begin
      result.match[way] = tag_equal;
      result.busy[way] = 1'b1;
      result.held_later[way] = later;
      result.held_after[way] = after;
    end else begin
      result.held_later[way] = state.held_later[way] || later;
      result.held_after[way] = state.held_after[way] || after;
    end
    return result;
  endfunction

  // Tag of a key token, the view and the index bits above the set
  function automatic logic [TagW-1:0] tag_of(logic view, logic [TagW-2:0] index_high);
    return {view, index_high};
  endfunction

  // Set from the low index bits, the tag keeps the view and the high bits
  function automatic logic [SetW-1:0] set_of(logic view, logic [SetW-1:0] index_low);
    return index_low ^ {view, (SetW - 1)'(0)};
  endfunction

endpackage
