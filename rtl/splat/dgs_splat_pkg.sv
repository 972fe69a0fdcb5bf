// Record cache geometry and the entries of the splat queue.
package dgs_splat_pkg;

  import dgs_pkg::*;

  localparam int unsigned Records = 2048;
  localparam int unsigned Ways = 4;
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

  // Set from the low index bits, the tag keeps the view and the high bits
  function automatic logic [SetW-1:0] set_of(logic view, logic [SetW-1:0] index_low);
    return index_low ^ {view, (SetW - 1)'(0)};
  endfunction

endpackage
