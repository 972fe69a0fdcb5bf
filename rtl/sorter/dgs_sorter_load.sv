// Scratch load: list beats to sorted runs of 64 keys, four keys per clock.
`include "dgs_assert.svh"

module dgs_sorter_load
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
#(
    parameter  int unsigned SortEntries = 4096,
    parameter  int unsigned RunGroups   = RunWords,          // groups per run, a power of 2
    localparam int unsigned BankWords   = SortEntries / 4,
    localparam int unsigned BankAddrW   = $clog2(BankWords)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    // next tile to load
    input  logic                       tile_valid_i,
    output logic                       tile_ready_o,
    input  sort_tile_t                 tile_i,
    // scratch regions
    input  logic       [  Regions-1:0] region_free_i,
    output logic                       alloc_valid_o,
    output logic       [  Regions-1:0] alloc_mask_o,
    // list beats
    input  logic                       beat_valid_i,
    output logic                       beat_ready_o,
    input  rd_beat_t                   beat_i,
    // scratch writes
    output logic                       write_valid_o,
    input  logic                       write_grant_i,
    output logic                       write_bank_o,
    output logic       [BankAddrW-1:0] write_addr_o,
    output group_t                     write_data_o,
    // sorted tiles
    output logic                       done_valid_o,
    input  logic                       done_ready_i,
    output slot_tile_t                 done_o,
    // pass reads of the scratch
    output logic                       read_valid_o,
    input  logic                       read_grant_i,
    output logic                       read_bank_o,
    output logic       [BankAddrW-1:0] read_addr_o,
    input  group_t     [          1:0] bank_data_i,
    output logic                       busy_o
);

  localparam int unsigned RegionKeys = SortEntries / 2;
  localparam int unsigned RegionWords = BankWords / 2;
  localparam int unsigned GroupIdxW = $clog2(SortEntries / 4 + 1);
  localparam int unsigned BeatIdxW = $clog2(SortEntries / 8 + 1);
  localparam int unsigned PipeStages = 3;
  localparam int unsigned RunShift = $clog2(RunGroups);
  localparam int unsigned MergeStages = RunShift;

  // TILE START AND REGION CHOICE
  logic busy_q, busy_d;
  logic [ListCountW-1:0] count_q;
  logic [GroupIdxW-1:0] group_q, group_d, groups_q;
  logic [BeatIdxW-1:0] beats_taken_q, beats_taken_d, beats_q;
  logic [6:0] raw_runs, padded_runs;
  logic [1:0] passes;
  logic [GroupIdxW-1:0] groups;
  logic whole_bank, fits, start;
  logic [Regions-1:0] mask;
  logic [BankAddrW-1:0] base;
  logic bank;
  slot_tile_t place;
  logic place_ready;

  // Lists of more than sixteen runs are padded to whole pairs of every pass
  assign raw_runs = 7'((tile_i.count + ListCountW'(4 * RunGroups - 1)) >> (RunShift + 2));
  assign passes = (raw_runs > 7'd32) ? 2'd2 : (raw_runs > 7'd16) ? 2'd1 : 2'd0;
  assign padded_runs = (passes == 2'd2) ? ((raw_runs + 7'd3) & ~7'd3) :
      (passes == 2'd1) ? ((raw_runs + 7'd1) & ~7'd1) : raw_runs;
  assign groups = GroupIdxW'(padded_runs) << RunShift;
  assign whole_bank = (tile_i.count > ListCountW'(RegionKeys));

  // Region r sits in bank r[0] and half r[1], and a list with passes takes both banks
  always_comb begin
    fits = 1'b0;
    mask = '0;
    base = '0;
    bank = 1'b0;
    if (tile_i.count == '0) begin
      fits = 1'b1;
    end else if (passes != '0) begin
      if (whole_bank) begin
        fits = (region_free_i == '1);
        mask = '1;
      end else begin
        for (int h = 1; h >= 0; h--) begin
          if (region_free_i[2*h] && region_free_i[2*h+1]) begin
            fits = 1'b1;
            mask = Regions'(3 << (2 * h));
            base = (h == 1) ? BankAddrW'(RegionWords) : '0;
          end
        end
      end
    end else if (whole_bank) begin
      for (int b = 1; b >= 0; b--) begin
        if (region_free_i[b] && region_free_i[b+2]) begin
          fits = 1'b1;
          bank = 1'(b);
          mask = Regions'((1 << b) | (1 << (b + 2)));
        end
      end
    end else begin
      for (int r = Regions - 1; r >= 0; r--) begin
        if (region_free_i[r]) begin
          fits = 1'b1;
          bank = r[0];
          mask = Regions'(1 << r);
          base = r[1] ? BankAddrW'(RegionWords) : '0;
        end
      end
    end
  end

  assign start = tile_valid_i && !busy_q && fits && place_ready && !clear_i;
  assign tile_ready_o = start;
  assign alloc_valid_o = start && (tile_i.count != '0);
  assign alloc_mask_o = mask;

  always_comb begin
    place.info = tile_i;
    place.regions = mask;
    place.load_bank = bank;
    place.bank = bank ^ passes[0];
    place.base = ScratchAddrW'(base);
    place.groups = GroupCountW'(groups);
    place.passes = passes;
    place.runs = RunCountW'(padded_runs >> passes);
  end

  // GROUP SOURCE, two groups per beat then pad groups up to a whole run
  logic beat_valid_q;
  logic [7:0][KeyW-1:0] beat_q;
  logic in_beats, group_ready, emit, pipe_ready;
  group_t group;

  assign in_beats = (group_q < GroupIdxW'({beats_q, 1'b0}));
  assign group_ready = busy_q && (group_q != groups_q) && (!in_beats || beat_valid_q);
  assign emit = group_ready && pipe_ready;

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      group[j] = group_q[0] ? beat_q[4+j] : beat_q[j];
      if (!in_beats || (ListCountW'({group_q, 2'(j)}) >= count_q)) begin
        group[j] = PadKey;
      end
    end
  end

  assign beat_ready_o = busy_q && !clear_i && (beats_taken_q != beats_q) &&
      (!beat_valid_q || (emit && group_q[0]));

  always_comb begin
    busy_d = busy_q;
    group_d = group_q;
    beats_taken_d = beats_taken_q;
    if (emit) begin
      group_d = group_q + 1'b1;
      if (group_q == groups_q - 1'b1) begin
        busy_d = 1'b0;
      end
    end
    if (beat_valid_i && beat_ready_o) begin
      beats_taken_d = beats_taken_q + 1'b1;
    end
    if (start && (tile_i.count != '0)) begin
      busy_d = 1'b1;
      group_d = '0;
      beats_taken_d = '0;
    end
    if (clear_i) begin
      busy_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      beat_valid_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
      if (clear_i) begin
        beat_valid_q <= 1'b0;
      end else if (beat_valid_i && beat_ready_o) begin
        beat_valid_q <= 1'b1;
      end else if (emit && group_q[0]) begin
        beat_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    group_q <= group_d;
    beats_taken_q <= beats_taken_d;
    if (start) begin
      count_q  <= tile_i.count;
      groups_q <= groups;
      beats_q  <= BeatIdxW'((tile_i.count + ListCountW'(7)) >> 3);
    end
    if (beat_valid_i && beat_ready_o) begin
      // Error beats carry garbage, and the job ends with a memory error
      beat_q <= beat_i.err ? '0 : beat_i.data;
    end
  end

  // FOUR-KEY NETWORK, one compare level per stage
  logic [PipeStages:0] pipe_valid;
  logic [PipeStages:0] pipe_ready_v;
  group_t pipe_group[PipeStages+1];
  logic [PipeStages-1:0] pipe_valid_q;
  group_t pipe_q[PipeStages];
  logic stage_ready[MergeStages+1];

  assign pipe_valid[0] = emit;
  assign pipe_group[0] = group;
  assign pipe_ready = pipe_ready_v[0];

  for (genvar s = 0; s < PipeStages; s++) begin : g_net
    group_t level;
    always_comb begin
      level = pipe_group[s];
      if (s == 0) begin
        if (level[0] > level[1]) level[1:0] = {level[0], level[1]};
        if (level[2] > level[3]) level[3:2] = {level[2], level[3]};
      end else if (s == 1) begin
        if (level[0] > level[2]) {level[2], level[0]} = {level[0], level[2]};
        if (level[1] > level[3]) {level[3], level[1]} = {level[1], level[3]};
      end else begin
        if (level[1] > level[2]) level[2:1] = {level[1], level[2]};
      end
    end

    assign pipe_ready_v[s] = !pipe_valid_q[s] || pipe_ready_v[s+1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pipe_valid_q[s] <= 1'b0;
      end else if (clear_i) begin
        pipe_valid_q[s] <= 1'b0;
      end else if (pipe_ready_v[s]) begin
        pipe_valid_q[s] <= (s == 0) ? pipe_valid[0] : pipe_valid_q[s-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (pipe_ready_v[s]) begin
        pipe_q[s] <= level;
      end
    end

    assign pipe_valid[s+1] = pipe_valid_q[s];
    assign pipe_group[s+1] = pipe_q[s];
  end

  assign pipe_ready_v[PipeStages] = stage_ready[0];

  // STREAMING MERGES, runs of 4 to runs of 4 * RunGroups
  logic   stage_valid[MergeStages+1];
  group_t stage_group[MergeStages+1];

  assign stage_valid[0] = pipe_valid[PipeStages];
  assign stage_group[0] = pipe_group[PipeStages];

  for (genvar m = 0; m < MergeStages; m++) begin : g_merge
    dgs_sorter_merge4 #(
        .Groups(1 << m)
    ) u_merge (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .in_valid_i (stage_valid[m]),
        .in_ready_o (stage_ready[m]),
        .in_group_i (stage_group[m]),
        .out_valid_o(stage_valid[m+1]),
        .out_ready_i(stage_ready[m+1]),
        .out_group_o(stage_group[m+1])
    );
  end

  // SCRATCH WRITER, tiles leave in load order
  logic place_valid, place_pop, last_write, load_write, sorted_q, pass_done;
  logic pass_read_valid, pass_write_valid, pass_write_bank, pass_busy;
  logic [BankAddrW-1:0] pass_write_addr, pass_read_addr, load_addr;
  group_t pass_write_data;
  slot_tile_t head;
  logic [GroupIdxW-1:0] written_q;
  logic [2:0] place_count_unused;

  dgs_fifo #(
      .Width($bits(slot_tile_t)),
      .Depth(4)
  ) u_place (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (start),
      .in_ready_o (place_ready),
      .in_data_i  (place),
      .out_valid_o(place_valid),
      .out_ready_i(place_pop),
      .out_data_o (head),
      .count_o    (place_count_unused)
  );

  assign last_write = (written_q == GroupIdxW'(head.groups) - 1'b1);
  assign load_write = place_valid && (written_q != GroupIdxW'(head.groups)) &&
      stage_valid[MergeStages] && (!last_write || (head.passes != '0) || done_ready_i);
  assign stage_ready[MergeStages] = load_write && write_grant_i;

  assign write_valid_o = load_write || pass_write_valid;
  assign load_addr = BankAddrW'(head.base) + BankAddrW'(written_q);
  assign write_bank_o = load_write ? head.load_bank : pass_write_bank;
  assign write_addr_o = load_write ? load_addr : pass_write_addr;
  assign write_data_o = load_write ? stage_group[MergeStages] : pass_write_data;

  assign done_o = head;
  assign done_valid_o = place_valid && ((head.groups == '0) || sorted_q ||
      (stage_ready[MergeStages] && last_write && (head.passes == '0)));
  assign place_pop = done_valid_o && done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      sorted_q  <= 1'b0;
    end else if (clear_i || place_pop) begin
      written_q <= '0;
      sorted_q  <= 1'b0;
    end else begin
      if (stage_ready[MergeStages]) begin
        written_q <= written_q + 1'b1;
      end
      if (pass_done) begin
        sorted_q <= 1'b1;
      end
    end
  end

  // MERGE PASSES
  dgs_sorter_pass #(
      .SortEntries(SortEntries),
      .RunGroups  (RunGroups)
  ) u_pass (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (stage_ready[MergeStages] && last_write && (head.passes != '0)),
      .bank_i       (head.load_bank),
      .base_i       (head.base),
      .groups_i     (head.groups),
      .passes_i     (head.passes),
      .done_o       (pass_done),
      .busy_o       (pass_busy),
      .read_valid_o (pass_read_valid),
      .read_grant_i (read_grant_i),
      .read_bank_o  (read_bank_o),
      .read_addr_o  (pass_read_addr),
      .bank_data_i  (bank_data_i),
      .write_valid_o(pass_write_valid),
      .write_grant_i(write_grant_i && !load_write),
      .write_bank_o (pass_write_bank),
      .write_addr_o (pass_write_addr),
      .write_data_o (pass_write_data)
  );

  assign read_valid_o = pass_read_valid;
  assign read_addr_o = pass_read_addr;

  assign busy_o = busy_q || place_valid || pass_busy;

  logic unused_inputs;
  assign unused_inputs = beat_i.last;

  `DGS_ASSERT(done_hold, (done_valid_o && !done_ready_i) |-> ((head.groups == '0) || sorted_q),
              clk_i, rst_ni)
  `DGS_ASSERT_NEVER(pass_write_during_load, pass_write_valid && load_write, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(beat_without_tile, beat_valid_i && beat_ready_o && !busy_q, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(list_too_long, tile_valid_i && (tile_i.count > ListCountW'(SortEntries)),
                    clk_i, rst_ni)
  if ((RunGroups < 2) || (RunGroups > RunWords) || ((1 << RunShift) != RunGroups) ||
      (SortEntries > 16 * RunGroups * MergeWays)) begin : g_run_check
    $error("dgs_sorter_load: RunGroups does not suit SortEntries");
  end

  `DGS_ASSERT_NEVER(stray_group, stage_valid[MergeStages] && !place_valid && !clear_i, clk_i,
                    rst_ni)

endmodule
