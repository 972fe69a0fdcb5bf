// Scratch load: list beats to sorted runs of up to 256 keys, four keys per clock.
`include "dgs_assert.svh"

module dgs_sorter_load
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
#(
    parameter  int unsigned SortEntries = 4096,
    parameter  int unsigned RunGroups   = run_groups(SortEntries),  // groups per run, a power of 2
    localparam int unsigned BankWords   = SortEntries / 4,
    localparam int unsigned BankAddrW   = $clog2(BankWords)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    clear_i,
    // next tile to load
    input  logic                                    tile_valid_i,
    output logic                                    tile_ready_o,
    input  sort_tile_t                              tile_i,
    // scratch regions
    input  logic       [Regions-1:0]                region_free_i,
    output logic                                    alloc_valid_o,
    output logic       [Regions-1:0]                alloc_mask_o,
    // list beats
    input  logic                                    beat_valid_i,
    output logic                                    beat_ready_o,
    input  rd_beat_t                                beat_i,
    // scratch writes, one queue per bank
    output logic       [        1:0]                write_valid_o,
    input  logic       [        1:0]                write_grant_i,
    output logic       [        1:0][BankAddrW-1:0] write_addr_o,
    output group_t     [        1:0]                write_data_o,
    // sorted tiles
    output logic                                    done_valid_o,
    input  logic                                    done_ready_i,
    output slot_tile_t                              done_o,
    output logic                                    busy_o
);

  localparam int unsigned RegionKeys = SortEntries / 2;
  localparam int unsigned GroupIdxW = $clog2(SortEntries / 4 + 1);
  localparam int unsigned BeatIdxW = $clog2(SortEntries / 8 + 1);
  localparam int unsigned PipeStages = 3;
  localparam int unsigned RunShift = $clog2(RunGroups);
  localparam int unsigned MergeStages = RunShift;
  localparam int unsigned RunsW = $clog2(SortEntries / (4 * RunGroups) + 1);

  // TILE START AND REGION CHOICE
  logic busy_q, busy_d;
  logic [ListCountW-1:0] count_q;
  logic [GroupIdxW-1:0] group_q, group_d, groups_q;
  logic [BeatIdxW-1:0] beats_taken_q, beats_taken_d, beats_q;
  logic [RunsW-1:0] runs;
  logic [GroupIdxW-1:0] groups;
  logic [RunWordW:0] last_words;
  logic two_regions, fits, start;
  logic [Regions-1:0] mask;
  logic [1:0] first_region, second_region;
  slot_tile_t place;
  logic place_ready;

  // Only the last group is padded, so the last run may be shorter
  assign groups = GroupIdxW'((tile_i.count + ListCountW'(3)) >> 2);
  assign runs = RunsW'((groups + GroupIdxW'(RunGroups - 1)) >> RunShift);
  assign last_words = (RunWordW + 1)'(((groups - 1'b1) & GroupIdxW'(RunGroups - 1)) + 1'b1);
  assign two_regions = (tile_i.count > ListCountW'(RegionKeys));

  // A list of up to S/2 keys takes the lowest free region, a longer one the lowest two
  always_comb begin
    fits = 1'b0;
    mask = '0;
    first_region = '0;
    second_region = '0;
    if (tile_i.count == '0) begin
      fits = 1'b1;
    end else begin
      for (int r = Regions - 1; r >= 0; r--) begin
        if (region_free_i[r]) begin
          second_region = first_region;
          first_region  = 2'(r);
        end
      end
      if (two_regions) begin
        fits = ($countones(region_free_i) >= 2);
        mask = Regions'((1 << first_region) | (1 << second_region));
      end else begin
        fits = (region_free_i != '0);
        mask = Regions'(1 << first_region);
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
    place.first_region = first_region;
    place.second_region = second_region;
    place.groups = GroupCountW'(groups);
    place.runs = RunCountW'(runs);
    place.last_words = last_words;
  end

  // GROUP SOURCE, two groups per beat, pad keys after the last key
  logic beat_valid_q;
  logic [7:0][KeyW-1:0] beat_q;
  logic group_ready, group_last, emit, pipe_ready;
  group_t group;

  assign group_ready = busy_q && (group_q != groups_q) && beat_valid_q;
  assign group_last = (group_q == groups_q - 1'b1);
  assign emit = group_ready && pipe_ready;

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      group[j] = group_q[0] ? beat_q[4+j] : beat_q[j];
      if (ListCountW'({group_q, 2'(j)}) >= count_q) begin
        group[j] = PadKey;
      end
    end
  end

  assign beat_ready_o = busy_q && !clear_i && (beats_taken_q != beats_q) &&
      (!beat_valid_q || (emit && (group_q[0] || group_last)));

  always_comb begin
    busy_d = busy_q;
    group_d = group_q;
    beats_taken_d = beats_taken_q;
    if (emit) begin
      group_d = group_q + 1'b1;
      if (group_last) begin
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
      end else if (emit && (group_q[0] || group_last)) begin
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
  logic [PipeStages:0] pipe_valid, pipe_last;
  logic [PipeStages:0] pipe_ready_v;
  group_t pipe_group[PipeStages+1];
  logic [PipeStages-1:0] pipe_valid_q, pipe_last_q;
  group_t pipe_q[PipeStages];
  logic stage_ready[MergeStages+1];

  assign pipe_valid[0] = emit;
  assign pipe_last[0] = group_last;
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
        pipe_last_q[s] <= pipe_last[s];
      end
    end

    assign pipe_valid[s+1] = pipe_valid_q[s];
    assign pipe_last[s+1]  = pipe_last_q[s];
    assign pipe_group[s+1] = pipe_q[s];
  end

  assign pipe_ready_v[PipeStages] = stage_ready[0];

  // STREAMING MERGES, runs of 4 to runs of 4 * RunGroups
  logic   stage_valid[MergeStages+1];
  logic   stage_last [MergeStages+1];
  group_t stage_group[MergeStages+1];

  assign stage_valid[0] = pipe_valid[PipeStages];
  assign stage_last[0]  = pipe_last[PipeStages];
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
        .in_last_i  (stage_last[m]),
        .out_valid_o(stage_valid[m+1]),
        .out_last_o (stage_last[m+1]),
        .out_ready_i(stage_ready[m+1]),
        .out_group_o(stage_group[m+1])
    );
  end

  // SCRATCH WRITER
  // Each bank has a queue of two words, so a merger read of one bank holds back only the
  // writes to that bank. The next tile enters the queues once the head tile is written.
  logic place_valid, place_pop, enter, all_entered;
  logic [1:0] queue_space;
  logic [1:0][1:0] queue_count;
  logic [GroupIdxW-1:0] entered_q;
  logic [ScratchAddrW-1:0] entered_word;
  slot_tile_t head;
  scratch_loc_t loc;
  logic [2:0] place_count_unused;

  typedef struct packed {
    logic [BankAddrW-1:0] addr;
    group_t               data;
  } write_entry_t;

  write_entry_t [1:0] queue_head;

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

  assign entered_word = ScratchAddrW'(entered_q);
  assign loc = scratch_loc(SortEntries, head.first_region, head.second_region, entered_word);
  assign all_entered = (entered_q == GroupIdxW'(head.groups));
  assign enter = place_valid && !all_entered && stage_valid[MergeStages] && queue_space[loc.bank];
  assign stage_ready[MergeStages] = enter;

  for (genvar b = 0; b < 2; b++) begin : g_queue
    dgs_fifo #(
        .Width($bits(write_entry_t)),
        .Depth(2)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (clear_i),
        .in_valid_i (enter && (loc.bank == 1'(b))),
        .in_ready_o (queue_space[b]),
        .in_data_i  ({BankAddrW'(loc.addr), stage_group[MergeStages]}),
        .out_valid_o(write_valid_o[b]),
        .out_ready_i(write_grant_i[b]),
        .out_data_o (queue_head[b]),
        .count_o    (queue_count[b])
    );

    assign write_addr_o[b] = queue_head[b].addr;
    assign write_data_o[b] = queue_head[b].data;
  end

  assign done_o = head;
  assign done_valid_o = place_valid && all_entered && (queue_count == '0);
  assign place_pop = done_valid_o && done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q <= '0;
    end else if (clear_i || place_pop) begin
      entered_q <= '0;
    end else if (enter) begin
      entered_q <= entered_q + 1'b1;
    end
  end

  assign busy_o = busy_q || place_valid;

  logic unused_inputs;
  assign unused_inputs = ^{beat_i.last, loc};

  `DGS_ASSERT_NEVER(beat_without_tile, beat_valid_i && beat_ready_o && !busy_q, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(list_too_long, tile_valid_i && (tile_i.count > ListCountW'(SortEntries)),
                    clk_i, rst_ni)
  `DGS_ASSERT_NEVER(write_outside_tile,
                    enter && ((head.regions & Regions'(1 << (loc.addr >> (BankAddrW - 2)))) == '0),
                    clk_i, rst_ni)
  `DGS_ASSERT(last_group_at_end,
              enter |-> (stage_last[MergeStages] == (entered_q == GroupIdxW'(head.groups) - 1'b1)),
              clk_i, rst_ni)
  `DGS_ASSERT_NEVER(stray_group, stage_valid[MergeStages] && !place_valid && !clear_i, clk_i,
                    rst_ni)

  // A region of S/2 keys must hold whole runs, and a list of S keys at most sixteen
  if ((RunGroups < 2) || (RunGroups > RunWords) || ((1 << RunShift) != RunGroups) ||
      (8 * RunGroups > SortEntries) || (SortEntries > 4 * RunGroups * MergeWays)) begin : g_run_check
    $error("dgs_sorter_load: RunGroups does not suit SortEntries");
  end

endmodule
