// Sixteen-way streaming merger of one tile's runs, tree of fifteen merge nodes.
`include "dgs_assert.svh"

module dgs_sorter_merger
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
#(
    parameter  int unsigned SortEntries = 4096,
    localparam int unsigned BankAddrW   = $clog2(SortEntries / 4)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    // sorted tile
    input  logic                       tile_valid_i,
    output logic                       tile_ready_o,
    input  slot_tile_t                 tile_i,
    // scratch reads, data one clock after the grant
    output logic                       read_valid_o,
    input  logic                       read_grant_i,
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
    // tile finished or dropped
    output logic                       finish_valid_o,
    output logic       [  Regions-1:0] finish_regions_o,
    output logic                       finish_half_o,
    output logic                       finish_dropped_o,
    output logic                       busy_o
);

  localparam int unsigned Leaves = MergeWays;
  localparam int unsigned LeafW = $clog2(Leaves);
  localparam int unsigned MaxRunWords = RunWords << 2;
  localparam int unsigned WordsW = $clog2(MaxRunWords + 1);
  localparam int unsigned GroupW = 4 * KeyW;

  typedef enum logic [1:0] {
    MgIdle,
    MgStart,
    MgItems,
    MgEnd
  } merger_state_e;

  merger_state_e state_q, state_d;
  slot_tile_t cur_q;
  logic [ListCountW-1:0] sent_q, sent_d;
  logic accept, abort, tile_end, tree_clear, tree_on;
  logic out_space, out_push, root_pop;
  key_tok_t out_tok;
  logic [1:0] out_count_unused;

  assign accept = (state_q == MgIdle) && tile_valid_i && !clear_i;
  assign tile_ready_o = accept;
  assign abort = term_valid_i && (state_q != MgIdle) && (term_seq_i == cur_q.info.tile.seq);
  assign tree_on = (state_q != MgIdle);

  // LEAF BUFFERS, one run each or an endless pad run
  logic [Leaves-1:0][WordsW-1:0] words_left_q;
  logic read_pending_q;
  logic [LeafW-1:0] read_leaf_q;
  logic [Leaves-1:0] need;
  logic [LeafW-1:0] pick;
  logic pick_valid;

  logic [2*Leaves-1:1] s_valid;
  logic [2*Leaves-1:1] s_pop;
  logic [2*Leaves-1:1][KeyW-1:0] s_key;

  for (genvar j = 0; j < Leaves; j++) begin : g_leaf
    logic fifo_valid, fifo_pop, push, exhausted, in_flight, space_unused;
    logic [1:0] ptr_q;
    logic [1:0] fifo_count;
    group_t head;

    assign in_flight = read_pending_q && (read_leaf_q == LeafW'(j));
    assign push = in_flight && !tree_clear;
    assign need[j] = (words_left_q[j] != '0) && ((fifo_count + 2'(in_flight)) < 2'd2);

    dgs_fifo #(
        .Width(GroupW),
        .Depth(2)
    ) u_words (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (tree_clear),
        .in_valid_i (push),
        .in_ready_o (space_unused),
        .in_data_i  (bank_data_i[cur_q.bank]),
        .out_valid_o(fifo_valid),
        .out_ready_i(fifo_pop),
        .out_data_o (head),
        .count_o    (fifo_count)
    );

    assign exhausted = (words_left_q[j] == '0) && !in_flight && !fifo_valid;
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

  // Lowest leaf that has room wins the read
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int j = Leaves - 1; j >= 0; j--) begin
      if (need[j]) begin
        pick_valid = 1'b1;
        pick = LeafW'(j);
      end
    end
  end

  // A read granted in the clock of a termination returns into the cleared tree and is dropped
  assign read_valid_o = tree_on && pick_valid;
  assign read_bank_o  = cur_q.bank;
  logic [WordsW-1:0] run_words;

  assign run_words = WordsW'(RunWords) << cur_q.passes;
  assign read_addr_o = BankAddrW'(cur_q.base) + (BankAddrW'({pick, 4'b0}) << cur_q.passes) +
      BankAddrW'(run_words - words_left_q[pick]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_left_q <= '0;
      read_pending_q <= 1'b0;
      read_leaf_q <= '0;
    end else begin
      read_pending_q <= read_valid_o && read_grant_i && !tree_clear;
      if (read_valid_o && read_grant_i) begin
        read_leaf_q <= pick;
        words_left_q[pick] <= words_left_q[pick] - 1'b1;
      end
      if (accept) begin
        for (int j = 0; j < Leaves; j++) begin
          words_left_q[j] <= (RunCountW'(j) < tile_i.runs) ? (WordsW'(RunWords) << tile_i.passes) :
              '0;
        end
      end
      if (tree_clear) begin
        words_left_q <= '0;
      end
    end
  end

  // MERGE TREE, node i takes children 2i and 2i+1
  for (genvar i = 1; i < Leaves; i++) begin : g_node
    dgs_sorter_merge_node u_node (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (tree_clear),
        .enable_i   (tree_on),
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


  // FRAMING
  always_comb begin
    state_d = state_q;
    sent_d = sent_q;
    out_push = 1'b0;
    root_pop = 1'b0;
    tile_end = 1'b0;
    out_tok.tile = cur_q.info.tile;
    out_tok.kind = TokItem;
    out_tok.key = s_key[1];
    unique case (state_q)
      MgIdle: begin
        if (accept) begin
          state_d = MgStart;
          sent_d  = '0;
        end
      end
      MgStart: begin
        out_tok.kind = TokStart;
        out_tok.key = '0;
        out_push = out_space;
        if (out_space) begin
          state_d = (cur_q.info.count == '0) ? MgEnd : MgItems;
        end
      end
      MgItems: begin
        out_push = out_space && s_valid[1];
        root_pop = out_push;
        if (out_push) begin
          sent_d = sent_q + 1'b1;
          if (sent_q == cur_q.info.count - 1'b1) begin
            state_d = MgEnd;
          end
        end
      end
      MgEnd: begin
        out_tok.kind = TokEnd;
        out_tok.key = '0;
        out_push = out_space;
        if (out_space) begin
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
    if (accept) begin
      cur_q <= tile_i;
    end
  end

  assign finish_valid_o = (tile_end || abort) && !clear_i;
  assign finish_regions_o = cur_q.regions;
  assign finish_half_o = cur_q.info.half;
  assign finish_dropped_o = abort;

  // OUTPUT TOKENS, kept across a termination so the handshake completes
  dgs_fifo #(
      .Width($bits(key_tok_t) + 1),
      .Depth(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (out_push),
      .in_ready_o (out_space),
      .in_data_i  ({cur_q.info.half, out_tok}),
      .out_valid_o(key_valid_o),
      .out_ready_i(key_ready_i),
      .out_data_o ({key_half_o, key_tok_o}),
      .count_o    (out_count_unused)
  );

  assign busy_o = (state_q != MgIdle) || key_valid_o;

  logic unused_fields;
  assign unused_fields = ^{cur_q.load_bank, cur_q.groups};

  `DGS_ASSERT(root_order, (s_pop[1] && $past(s_pop[1]) && $past(state_q == MgItems) && !$past
                          (tree_clear)) |-> (s_key[1] >= $past(s_key[1])), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(item_is_pad, s_pop[1] && (s_key[1] == PadKey), clk_i, rst_ni)
  `DGS_ASSERT(runs_cover_count,
              tree_on |-> ((ListCountW'(cur_q.runs) << (6 + cur_q.passes)) >= cur_q.info.count),
              clk_i, rst_ni)
  `DGS_ASSERT_NEVER(too_many_runs, accept && (tile_i.runs > RunCountW'(MergeWays)), clk_i, rst_ni)

endmodule
