// Tile contexts passed between the sorter's stages.
package dgs_sorter_pkg;

  import dgs_pkg::*;

  localparam int unsigned MaxSortEntries = 4096;
  localparam int unsigned ListCountW = $clog2(MaxSortEntries + 1);
  localparam int unsigned ScratchAddrW = $clog2(MaxSortEntries / 4);
  localparam int unsigned Regions = 4;
  localparam int unsigned MergeWays = 16;
  localparam int unsigned RunKeys = 64;
  localparam int unsigned RunWords = RunKeys / 4;
  localparam int unsigned RunCountW = $clog2(MergeWays + 1);
  localparam int unsigned GroupCountW = $clog2(MaxSortEntries / 4 + 1);
  localparam logic [KeyW-1:0] PadKey = '1;  // above every real key, depth bits are a NaN

  typedef logic [3:0][KeyW-1:0] group_t;

  // Tile after its table entry is read
  typedef struct packed {
    tile_t                 tile;
    logic                  half;
    logic                  band_end;
    logic [ListCountW-1:0] count;
  } sort_tile_t;

  // Tile placed in the scratch, final runs hold RunWords << passes words
  typedef struct packed {
    sort_tile_t              info;
    logic [Regions-1:0]      regions;
    logic                    load_bank;
    logic                    bank;
    logic [ScratchAddrW-1:0] base;
    logic [GroupCountW-1:0]  groups;
    logic [1:0]              passes;
    logic [RunCountW-1:0]    runs;
  } slot_tile_t;

endpackage
