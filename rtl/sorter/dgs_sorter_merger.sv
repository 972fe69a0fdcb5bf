// Sixteen-way streaming merger of one tile's runs, tree of fifteen merge nodes.
`include "dgs_assert.svh"

module dgs_sorter_merger
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
#(
    parameter  int unsigned SortEntries = 4096,
    parameter  int unsigned RunGroups   = run_groups(SortEntries),  // groups per loaded run
    localparam int unsigned BankAddrW   = $clog2(SortEntries / 4),
    localparam int unsigned LeafW       = $clog2(MergeWays)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    // sorted tile or chunk in the scratch
    input  logic                       tile_valid_i,
    output logic                       tile_ready_o,
    input  slot_tile_t                 tile_i,
    // merge of runs in memory
    input  logic                       mem_job_valid_i,
    output logic                       mem_job_ready_o,
    input  mem_job_t                   mem_job_i,
    input  logic                       mem_kill_i,
    input  logic       [MergeWays-1:0] mem_avail_i,       // leaf words waiting in the prefetch
    input  group_t                     mem_data_i,
    output logic                       mem_mode_o,
    // leaf reads, data one clock after the grant
    output logic                       read_valid_o,
    input  logic                       read_grant_i,
    output logic       [    LeafW-1:0] read_leaf_o,
    output logic                       read_bank_o,
    output logic       [BankAddrW-1:0] read_addr_o,
    input  group_t     [          1:0] bank_data_i,
    // termination
    input  logic                       term_valid_i,
    input  tile_seq_t                  term_seq_i,
    // key stream
    output logic                       key_valid_o,
    input  logic                       key_ready_i,
    output key_tok_t                   key_tok_o,
    output logic                       key_half_o,        // key-buffer half of the token's band
    // keys of a run to memory
    output logic                       run_valid_o,
    input  logic                       run_ready_i,
    output logic       [     KeyW-1:0] run_key_o,
    output logic                       run_last_o,
    // tile finished or dropped
    output logic                       finish_valid_o,
    output logic       [  Regions-1:0] finish_regions_o,
    output logic                       finish_half_o,
    output logic                       finish_dropped_o,
    output logic                       finish_memory_o,
    output logic                       busy_o
);

  localparam int unsigned Leaves = MergeWays;
  localparam int unsigned GroupW = 4 * KeyW;
  localparam int unsigned RunShift = $clog2(RunGroups);

  typedef enum logic [1:0] {
    MgIdle,
    MgStart,
    MgItems,
    MgEnd
  } merger_state_e;

  typedef struct packed {
    tile_t                 tile;
    logic                  half;
    logic                  from_memory;
    logic                  to_runs;
    logic [LongCountW-1:0] count;
    logic [RunCountW-1:0]  runs;
    logic [LeafWordsW-1:0] run_words;
    logic [LeafWordsW-1:0] last_words;
    logic [Regions-1:0]    regions;
    logic [1:0]            first_region;
    logic [1:0]            second_region;
  } merge_cur_t;

  typedef struct packed {
    logic     to_run;
    logic     run_last;
    logic     half;
    key_tok_t tok;
  } out_entry_t;

  merger_state_e state_q, state_d;
  merge_cur_t cur_q, cur_d;
  logic [LongCountW-1:0] sent_q, sent_d;
  logic accept, accept_mem, accept_tile, abort, tile_end, tree_clear, tree_on;
  logic out_space, out_push, root_pop, out_empty, out_flush;
  out_entry_t out_in, out_head;
  logic [1:0] out_count;
  logic out_valid, out_pop;

  // A job that writes runs starts with an empty output queue, so a kill can drop the queue whole
  assign accept_mem = (state_q == MgIdle) && mem_job_valid_i && !clear_i &&
      (!mem_job_i.to_runs || out_empty);
  assign accept_tile = (state_q == MgIdle) && tile_valid_i && !mem_job_valid_i && !clear_i &&
      (!tile_i.info.chunk || out_empty);
  assign accept = accept_mem || accept_tile;
  assign mem_job_ready_o = accept_mem;
  assign tile_ready_o = accept_tile;
  assign tree_on = (state_q != MgIdle);
  assign mem_mode_o = tree_on && cur_q.from_memory;

  // Runs of a chunk are written whole, so only tiles that stream take a term
  always_comb begin
    abort = 1'b0;
    if (state_q != MgIdle) begin
      if (cur_q.from_memory) begin
        abort = mem_kill_i;
      end else if (!cur_q.to_runs) begin
        abort = term_valid_i && (term_seq_i == cur_q.tile.seq);
      end
    end
  end

  // JOB DESCRIPTORS
  always_comb begin
    cur_d = cur_q;
    if (accept_mem) begin
      cur_d.tile = mem_job_i.tile;
      cur_d.half = mem_job_i.half;
      cur_d.from_memory = 1'b1;
      cur_d.to_runs = mem_job_i.to_runs;
      cur_d.count = mem_job_i.count;
      cur_d.runs = mem_job_i.runs;
      cur_d.run_words = mem_job_i.run_words;
      cur_d.last_words = mem_job_i.last_words;
      cur_d.regions = '0;
      cur_d.first_region = '0;
      cur_d.second_region = '0;
    end else if (accept_tile) begin
      cur_d.tile = tile_i.info.tile;
      cur_d.half = tile_i.info.half;
      cur_d.from_memory = 1'b0;
      cur_d.to_runs = tile_i.info.chunk;
      cur_d.count = LongCountW'(tile_i.info.count);
      cur_d.runs = tile_i.runs;
      cur_d.run_words = LeafWordsW'(RunGroups);
      cur_d.last_words = LeafWordsW'(tile_i.last_words);
      cur_d.regions = tile_i.regions;
      cur_d.first_region = tile_i.first_region;
      cur_d.second_region = tile_i.second_region;
    end
  end

  // LEAF BUFFERS, one run each or an endless pad run
  logic [Leaves-1:0][LeafWordsW-1:0] words_left_q;
  logic [Leaves-1:0][  RunShift-1:0] words_read_q;  // scratch tiles only
  logic read_pending_q, read_bank_q;
  logic [ScratchAddrW-1:0] read_word;
  scratch_loc_t read_loc;
  logic [LeafW-1:0] read_leaf_q, rr_q;
  logic [Leaves-1:0] need, leaf_full;
  logic filled_q;
  logic [LeafW-1:0] pick;
  logic pick_valid;
  group_t leaf_word;

  logic [2*Leaves-1:1] s_valid;
  logic [2*Leaves-1:1] s_pop;
  logic [2*Leaves-1:1][KeyW-1:0] s_key;

  assign leaf_word = cur_q.from_memory ? mem_data_i : bank_data_i[read_bank_q];

  for (genvar j = 0; j < Leaves; j++) begin : g_leaf
    logic fifo_valid, fifo_pop, push, exhausted, in_flight, space_unused;
    logic [1:0] ptr_q;
    logic [1:0] fifo_count;
    group_t head;

    assign in_flight = read_pending_q && (read_leaf_q == LeafW'(j));
    assign push = in_flight && !tree_clear;
    assign need[j] = (words_left_q[j] != '0) && ((fifo_count + 2'(in_flight)) < 2'd2) &&
        (!cur_q.from_memory || mem_avail_i[j]);

    dgs_fifo #(
        .Width(GroupW),
        .Depth(2)
    ) u_words (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (tree_clear),
        .in_valid_i (push),
        .in_ready_o (space_unused),
        .in_data_i  (leaf_word),
        .out_valid_o(fifo_valid),
        .out_ready_i(fifo_pop),
        .out_data_o (head),
        .count_o    (fifo_count)
    );

    assign exhausted = (words_left_q[j] == '0) && !in_flight && !fifo_valid;
    assign leaf_full[j] = (fifo_count == 2'd2) || ((words_left_q[j] == '0) && !in_flight);
    assign s_valid[Leaves+j] = tree_on && (fifo_valid || exhausted);
    assign s_key[Leaves+j] = exhausted ? PadKey : head[ptr_q];
    assign fifo_pop = s_pop[Leaves+j] && fifo_valid && (ptr_q == 2'd3);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ptr_q <= '0;
      end else if (tree_clear) begin
        ptr_q <= '0;
      end else if (s_pop[Leaves+j] && fifo_valid) begin
        ptr_q <= ptr_q + 1'b1;
      end
    end

    `DGS_ASSERT_NEVER(leaf_overflow, push && (fifo_count == 2'd2), clk_i, rst_ni)
  end

  // Round robin from the leaf after the last one served
  always_comb begin
    pick_valid = 1'b0;
    pick = rr_q;
    for (int k = Leaves - 1; k >= 0; k--) begin
      if (need[LeafW'(rr_q+LeafW'(k))]) begin
        pick_valid = 1'b1;
        pick = LeafW'(rr_q + LeafW'(k));
      end
    end
  end

  // A read granted in the clock of a termination returns into the cleared tree and is dropped
  assign read_valid_o = tree_on && pick_valid;
  assign read_leaf_o = pick;
  assign read_word = ScratchAddrW'({pick, words_read_q[pick]});
  assign read_loc = scratch_loc(SortEntries, cur_q.first_region, cur_q.second_region, read_word);
  assign read_bank_o = read_loc.bank;
  assign read_addr_o = BankAddrW'(read_loc.addr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_left_q <= '0;
      words_read_q <= '0;
      read_pending_q <= 1'b0;
      read_bank_q <= 1'b0;
      read_leaf_q <= '0;
      rr_q <= '0;
    end else begin
      read_pending_q <= read_valid_o && read_grant_i && !tree_clear;
      if (read_valid_o && read_grant_i) begin
        read_leaf_q <= pick;
        read_bank_q <= read_loc.bank;
        rr_q <= pick + 1'b1;
        words_left_q[pick] <= words_left_q[pick] - 1'b1;
        words_read_q[pick] <= words_read_q[pick] + 1'b1;
      end
      if (accept) begin
        rr_q <= '0;
        words_read_q <= '0;
        for (int j = 0; j < Leaves; j++) begin
          words_left_q[j] <= (RunCountW'(j) + 1'b1 < cur_d.runs) ? cur_d.run_words :
              (RunCountW'(j) + 1'b1 == cur_d.runs) ? cur_d.last_words : '0;
        end
      end
      if (tree_clear) begin
        words_left_q <= '0;
      end
    end
  end

  // The tree starts with every leaf full, because all leaves ask for words at once at the
  // start and a run drained first would otherwise wait out a whole round of refills
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= 1'b0;
    end else if (tree_clear || !tree_on) begin
      filled_q <= 1'b0;
    end else if (leaf_full == '1) begin
      filled_q <= 1'b1;
    end
  end

  // MERGE TREE, node i takes children 2i and 2i+1
  for (genvar i = 1; i < Leaves; i++) begin : g_node
    dgs_sorter_merge_node u_node (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (tree_clear),
        .enable_i   (tree_on && filled_q),
        .a_valid_i  (s_valid[2*i]),
        .a_key_i    (s_key[2*i]),
        .a_pop_o    (s_pop[2*i]),
        .b_valid_i  (s_valid[2*i+1]),
        .b_key_i    (s_key[2*i+1]),
        .b_pop_o    (s_pop[2*i+1]),
        .out_valid_o(s_valid[i]),
        .out_pop_i  (s_pop[i]),
        .out_key_o  (s_key[i])
    );
  end

  // FRAMING, a job that writes a run sends items only
  always_comb begin
    state_d = state_q;
    sent_d = sent_q;
    out_push = 1'b0;
    root_pop = 1'b0;
    tile_end = 1'b0;
    out_in.to_run = cur_q.to_runs;
    out_in.run_last = 1'b0;
    out_in.half = cur_q.half;
    out_in.tok.tile = cur_q.tile;
    out_in.tok.kind = TokItem;
    out_in.tok.key = s_key[1];
    unique case (state_q)
      MgIdle: begin
        if (accept) begin
          state_d = MgStart;
          sent_d  = '0;
        end
      end
      MgStart: begin
        if (cur_q.to_runs) begin
          state_d = MgItems;
        end else begin
          out_in.tok.kind = TokStart;
          out_in.tok.key = '0;
          out_push = out_space;
          if (out_space) begin
            state_d = (cur_q.count == '0) ? MgEnd : MgItems;
          end
        end
      end
      MgItems: begin
        out_push = out_space && s_valid[1];
        root_pop = out_push;
        out_in.run_last = cur_q.to_runs && (sent_q == cur_q.count - 1'b1);
        if (out_push) begin
          sent_d = sent_q + 1'b1;
          if (sent_q == cur_q.count - 1'b1) begin
            state_d = MgEnd;
          end
        end
      end
      MgEnd: begin
        out_in.tok.kind = TokEnd;
        out_in.tok.key = '0;
        out_push = out_space && !cur_q.to_runs;
        if (out_space || cur_q.to_runs) begin
          state_d  = MgIdle;
          tile_end = 1'b1;
        end
      end
      default: state_d = MgIdle;
    endcase
    if (abort) begin
      state_d  = MgIdle;
      out_push = 1'b0;
      root_pop = 1'b0;
      tile_end = 1'b0;
    end
    if (clear_i) begin
      state_d = MgIdle;
    end
  end

  assign s_pop[1]   = root_pop;
  assign tree_clear = clear_i || tile_end || abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MgIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    sent_q <= sent_d;
    cur_q  <= cur_d;
  end

  assign finish_valid_o = (tile_end || abort) && !clear_i;
  assign finish_regions_o = cur_q.regions;
  assign finish_half_o = cur_q.half;
  assign finish_dropped_o = abort && !cur_q.from_memory;
  assign finish_memory_o = cur_q.from_memory;

  // OUTPUT TOKENS, kept across a termination so the handshake completes
  assign out_flush = clear_i || (abort && cur_q.to_runs);
  assign out_empty = (out_count == '0);

  dgs_fifo #(
      .Width($bits(out_entry_t)),
      .Depth(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (out_flush),
      .in_valid_i (out_push),
      .in_ready_o (out_space),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign key_valid_o = out_valid && !out_head.to_run;
  assign run_valid_o = out_valid && out_head.to_run;
  assign out_pop = (key_valid_o && key_ready_i) || (run_valid_o && run_ready_i);
  assign key_tok_o = out_head.tok;
  assign key_half_o = out_head.half;
  assign run_key_o = out_head.tok.key;
  assign run_last_o = out_head.run_last;

  assign busy_o = (state_q != MgIdle) || out_valid;

  logic unused_fields;
  assign unused_fields = ^{tile_i.groups, read_loc};

  // ASSERTIONS
  `DGS_ASSERT(root_order, (s_pop[1] && $past(s_pop[1]) && $past(state_q == MgItems) && !$past
                          (tree_clear)) |-> (s_key[1] >= $past(s_key[1])), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(item_is_pad, s_pop[1] && (s_key[1] == PadKey), clk_i, rst_ni)
  `DGS_ASSERT(
      runs_cover_count,
      (tree_on && !cur_q.from_memory && (cur_q.runs != '0)) |-> ((LongCountW'(cur_q.runs - 1'b1) * LongCountW'(RunGroups) + LongCountW'(cur_q.last_words)) * 4 >= cur_q.count),
      clk_i, rst_ni)
  `DGS_ASSERT(
      words_cover_count,
      (tree_on && cur_q.from_memory && (cur_q.runs != '0)) |-> (((LongCountW + 4)'(cur_q.runs - 1'b1) * (LongCountW + 4)'(cur_q.run_words) + (LongCountW + 4)'(cur_q.last_words)) * 4 >= (LongCountW + 4)'(cur_q.count)),
      clk_i, rst_ni)
  `DGS_ASSERT_NEVER(
      too_many_runs,
      (accept_tile && (tile_i.runs > RunCountW'(MergeWays))) || (accept_mem && (mem_job_i.runs > RunCountW'(MergeWays))),
      clk_i, rst_ni)
  `DGS_ASSERT_NEVER(empty_run_job, accept && cur_d.to_runs && (cur_d.count == '0), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(memory_read_unavailable,
                    read_valid_o && cur_q.from_memory && !mem_avail_i[pick], clk_i, rst_ni)
  `DGS_ASSERT(run_hold, (run_valid_o && !run_ready_i && !out_flush) |=> (run_valid_o && $stable
                        (run_key_o) && $stable(run_last_o)), clk_i, rst_ni)
  `DGS_ASSERT(
      mem_job_hold,
      (mem_job_valid_i && !mem_job_ready_o && !clear_i && !mem_kill_i) |=> (mem_kill_i || clear_i || (mem_job_valid_i && $stable
      (mem_job_i))), clk_i, rst_ni)

endmodule
