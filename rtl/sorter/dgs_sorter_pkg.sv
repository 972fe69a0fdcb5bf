// Tile contexts passed between the sorter's stages.
package dgs_sorter_pkg;

  import dgs_pkg::*;

  localparam int unsigned MinSortEntries = 128;  // the list beat count is too narrow below
  localparam int unsigned MaxSortEntries = 4096;
  localparam int unsigned ListCountW = $clog2(MaxSortEntries + 1);
  localparam int unsigned ScratchAddrW = $clog2(MaxSortEntries / 4);
  localparam int unsigned Regions = 4;
  localparam int unsigned MergeWays = 16;
  localparam int unsigned RunKeys = 256;  // longest loaded run, shorter in builds below 512
  localparam int unsigned RunWords = RunKeys / 4;
  localparam int unsigned RunWordW = $clog2(RunWords);
  localparam int unsigned RunCountW = $clog2(MergeWays + 1);
  localparam int unsigned GroupCountW = $clog2(MaxSortEntries / 4 + 1);
  localparam logic [KeyW-1:0] PadKey = '1;  // above every real key, depth bits are a NaN

  // LONG LISTS, sized for one key per Gaussian
  localparam int unsigned LongCountW = GaussCntW;
  localparam int unsigned SpillRunsW = LongCountW - 9;  // runs of at least 1,024 keys
  localparam int unsigned LeafBeats = 32;  // run prefetch per leaf
  localparam int unsigned LeafBeatW = $clog2(LeafBeats);
  localparam int unsigned LeafWordsW = LongCountW - 1;  // 256-bit words of one run, pad included

  typedef logic [3:0][KeyW-1:0] group_t;

  // Groups of four keys in a loaded run, so that a region of S/2 keys holds whole runs
  function automatic int unsigned run_groups(int unsigned sort_entries);
    return (sort_entries / 8 < RunWords) ? sort_entries / 8 : RunWords;
  endfunction

  typedef struct packed {
    logic                    bank;
    logic [ScratchAddrW-1:0] addr;
  } scratch_loc_t;

  // Word w of a region sits in bank w[0] at bank address {region, w >> 1}. A tile of two
  // regions fills its first region before its second.
  function automatic scratch_loc_t scratch_loc(int unsigned sort_entries, logic [1:0] first_region,
                                               logic [1:0] second_region,
                                               logic [ScratchAddrW-1:0] word);
    int unsigned region_shift;
    logic [1:0] region;
    scratch_loc_t loc;
    region_shift = $clog2(sort_entries / 8);
    region = word[region_shift] ? second_region : first_region;
    loc.bank = word[0];
    loc.addr = ScratchAddrW'((word & ScratchAddrW'((1 << region_shift) - 1)) >> 1) |
        (ScratchAddrW'(region) << (region_shift - 1));
    return loc;
  endfunction

  // Tile after its table entry is read
  typedef struct packed {
    tile_t                 tile;
    logic                  half;
    logic                  band_end;
    logic                  chunk;     // S keys or fewer of a longer list, merged into a run
    logic [ListCountW-1:0] count;
  } sort_tile_t;

  // Tile placed in the scratch, in one region or two
  typedef struct packed {
    sort_tile_t             info;
    logic [Regions-1:0]     regions;
    logic [1:0]             first_region;
    logic [1:0]             second_region;
    logic [GroupCountW-1:0] groups;
    logic [RunCountW-1:0]   runs;
    logic [RunWordW:0]      last_words;     // words of the last run
  } slot_tile_t;

  // Merge of up to sixteen runs from memory, runs before the last hold run_words each
  typedef struct packed {
    tile_t                 tile;
    logic                  half;
    logic                  to_runs;     // a spill pass, keys go back to memory
    logic [LongCountW-1:0] count;
    logic [RunCountW-1:0]  runs;
    logic [LeafWordsW-1:0] run_words;
    logic [LeafWordsW-1:0] last_words;
  } mem_job_t;

  // Kind of an outstanding read, in request order
  typedef enum logic [1:0] {
    ReadTable = 2'd0,
    ReadList  = 2'd1,
    ReadRun   = 2'd2
  } read_kind_e;

  typedef struct packed {
    read_kind_e                   kind;
    logic [$clog2(MergeWays)-1:0] leaf;
  } read_tag_t;

endpackage
