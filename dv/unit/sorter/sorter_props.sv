// Simulation copies of the sorter's formal properties, bound into the sorter, the loader, the merge core, node and merger.
`include "dgs_assert.svh"

module dgs_sorter_merge_core_props
  import dgs_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 clear_i,
    input logic                 pair_end,
    input logic                 fire,
    input logic                 stage_ready,
    input logic                 out_valid_o,
    input logic                 out_ready_i,
    input logic [3:0][KeyW-1:0] out_group_o
);

  // Last group of a pair, following the output stage
  logic stage_last_q, have_last_q;
  logic [KeyW-1:0] last_q;
  logic out_fire;

  assign out_fire = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_last_q <= 1'b0;
      have_last_q  <= 1'b0;
    end else if (clear_i) begin
      stage_last_q <= 1'b0;
      have_last_q  <= 1'b0;
    end else begin
      if (stage_ready) stage_last_q <= fire && pair_end;
      if (out_fire) have_last_q <= !stage_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_fire) last_q <= out_group_o[3];
  end

  `DGS_ASSERT(
      group_sorted,
      out_valid_o |-> ((out_group_o[0] <= out_group_o[1]) && (out_group_o[1] <= out_group_o[2]) && (out_group_o[2] <= out_group_o[3])),
      clk_i, rst_ni)
  `DGS_ASSERT(pair_sorted, (out_valid_o && have_last_q && !clear_i) |-> (last_q <= out_group_o[0]),
              clk_i, rst_ni)

endmodule

module dgs_sorter_merge_node_props
  import dgs_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            clear_i,
    input logic            a_pop_o,
    input logic            b_pop_o,
    input logic            out_valid_o,
    input logic            out_pop_i,
    input logic [KeyW-1:0] out_key_o,
    input logic [     1:0] count_unused
);

  localparam int unsigned CountW = 32;

  logic have_last_q;
  logic [KeyW-1:0] last_q;
  logic [CountW-1:0] taken_q, given_q;
  logic out_fire;

  assign out_fire = out_valid_o && out_pop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_last_q <= 1'b0;
      taken_q <= '0;
      given_q <= '0;
    end else if (clear_i) begin
      have_last_q <= 1'b0;
      taken_q <= '0;
      given_q <= '0;
    end else begin
      if (out_fire) have_last_q <= 1'b1;
      taken_q <= taken_q + CountW'(a_pop_o || b_pop_o);
      given_q <= given_q + CountW'(out_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_fire) last_q <= out_key_o;
  end

  `DGS_ASSERT(out_order, (out_fire && have_last_q && !clear_i) |-> (last_q <= out_key_o), clk_i,
              rst_ni)
  `DGS_ASSERT(keys_conserved, !clear_i |-> (taken_q == given_q + CountW'(count_unused)), clk_i,
              rst_ni)
  `DGS_ASSERT_NEVER(both_popped, a_pop_o && b_pop_o, clk_i, rst_ni)

endmodule

module dgs_sorter_merger_props
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      accept,
    input logic                      abort,
    input logic                      out_push,
    input tok_e                      push_kind,
    input logic                      push_run_last,
    input logic                      root_pop,
    input logic     [LongCountW-1:0] count,
    input logic                      to_runs,
    input logic     [      KeyW-1:0] run_key_o,
    input key_tok_t                  key_tok_o,
    input logic                      key_valid_o,
    input logic                      run_valid_o
);

  // Items of a tile counted where they enter the output FIFO
  logic [LongCountW-1:0] items_q;
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      items_q   <= '0;
      started_q <= 1'b0;
    end else if (accept) begin
      items_q   <= '0;
      started_q <= 1'b1;
    end else if (root_pop) begin
      items_q <= items_q + 1'b1;
    end
  end

  `DGS_ASSERT(
      end_after_count,
      (out_push && !abort && !to_runs && (push_kind == TokEnd)) |-> (started_q && (items_q == count)),
      clk_i, rst_ni)
  `DGS_ASSERT(
      run_last_at_count,
      (out_push && !abort && to_runs && push_run_last) |-> (started_q && (items_q + 1'b1 == count)),
      clk_i, rst_ni)
  `DGS_ASSERT_NEVER(pad_streamed,
                    key_valid_o && (key_tok_o.kind == TokItem) && (key_tok_o.key == PadKey), clk_i,
                    rst_ni)
  `DGS_ASSERT_NEVER(pad_to_run, run_valid_o && (run_key_o == PadKey), clk_i, rst_ni)

endmodule

module dgs_sorter_load_props
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    clear_i,
    input logic                    load_fire,
    input logic                    last_write,
    input logic                    first_write,
    input logic                    run_start,
    input group_t                  write_data_o,
    input logic   [ListCountW-1:0] count
);

  // Keys of the tile written so far and the last key written, each run sorted on its own
  logic [ListCountW-1:0] real_q, real_now;
  logic [KeyW-1:0] last_q;

  always_comb begin
    real_now = '0;
    for (int j = 0; j < 4; j++) real_now += ListCountW'(write_data_o[j] != PadKey);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      real_q <= '0;
    end else if (clear_i) begin
      real_q <= '0;
    end else if (load_fire) begin
      real_q <= last_write ? '0 : (first_write ? '0 : real_q) + real_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_fire) last_q <= write_data_o[3];
  end

  `DGS_ASSERT(
      group_sorted,
      load_fire |-> ((write_data_o[0] <= write_data_o[1]) && (write_data_o[1] <= write_data_o[2]) && (write_data_o[2] <= write_data_o[3])),
      clk_i, rst_ni)
  `DGS_ASSERT(run_sorted, (load_fire && !run_start) |-> (last_q <= write_data_o[0]), clk_i, rst_ni)
  `DGS_ASSERT(keys_written_once,
              (load_fire && last_write) |-> (((first_write ? '0 : real_q) + real_now) == count),
              clk_i, rst_ni)

endmodule

module dgs_sorter_stream_props
  import dgs_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     clear_i,
    input logic     key_valid_o,
    input logic     key_ready_i,
    input key_tok_t key_tok_o
);

  // Last item of the tile on the stream
  logic have_last_q;
  logic [KeyW-1:0] last_q;
  logic fire;

  assign fire = key_valid_o && key_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_last_q <= 1'b0;
    end else if (clear_i) begin
      have_last_q <= 1'b0;
    end else if (fire) begin
      have_last_q <= (key_tok_o.kind == TokItem);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) last_q <= key_tok_o.key;
  end

  `DGS_ASSERT(stream_order,
              (fire && have_last_q && (key_tok_o.kind == TokItem)) |-> (last_q <= key_tok_o.key),
              clk_i, rst_ni)

endmodule

module dgs_sorter_path_props
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clear,
    input logic             load_valid,
    input logic             load_ready,
    input sort_tile_t       load_head,
    input logic             load_beat_valid,
    input logic             load_beat_ready,
    input rd_beat_t         mem_rd_beat_i,
    input logic       [1:0] key_valid_o,
    input logic       [1:0] key_ready_i,
    input key_tok_t   [1:0] key_tok_o,
    input logic             term_valid_i,
    input tile_seq_t        term_seq_i
);

  localparam int unsigned LineKeys = AxiDataW / KeyW;
  localparam int unsigned Slots = 16;  // above the tiles between the load queue and the streams
  localparam int unsigned MaxKeys = MaxSortEntries;

  // SCRATCH PATH, from the loader's list beats to the merger's stream
  // Every tile that fits the scratch must stream exactly its own keys in sorted order, or a
  // prefix of them once a term drops it. The reference is a sorted copy of the tile's keys, kept
  // in a ring of slots by sequence number. Chunks of longer lists go to memory runs and are not
  // followed here.
  logic [KeyW-1:0] slot_keys[Slots][MaxKeys];
  int unsigned slot_count[Slots];
  tile_seq_t slot_seq[Slots];
  logic [Slots-1:0] slot_valid, slot_dropped;
  int unsigned slot_next;
  logic [KeyW-1:0] load_keys[$];
  tile_seq_t load_seq;
  int unsigned load_left;
  logic load_open, load_bad;
  int unsigned stream_slot[2], stream_pos[2];
  logic [1:0] stream_known;
  logic item_wrong_q, end_wrong_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid = '0;
      slot_next = 0;
      load_open = 1'b0;
      stream_known = '0;
      item_wrong_q <= 1'b0;
      end_wrong_q  <= 1'b0;
    end else if (clear) begin
      slot_valid = '0;
      load_open = 1'b0;
      stream_known = '0;
      item_wrong_q <= 1'b0;
      end_wrong_q  <= 1'b0;
    end else begin
      item_wrong_q <= 1'b0;
      end_wrong_q  <= 1'b0;

      // Keys of the tile in load, sorted into the next slot once its count is in
      if (load_valid && load_ready && !load_head.chunk) begin
        load_seq  = load_head.tile.seq;
        load_left = int'(load_head.count);
        load_keys.delete();
        load_bad  = 1'b0;
        load_open = 1'b1;
      end
      if (load_open && load_beat_valid && load_beat_ready) begin
        if (mem_rd_beat_i.err) load_bad = 1'b1;
        for (int j = 0; j < LineKeys; j++) begin
          if (load_left != 0) begin
            load_keys.push_back(mem_rd_beat_i.data[j*KeyW+:KeyW]);
            load_left = load_left - 1;
          end
        end
      end
      if (load_open && load_left == 0) begin
        load_keys.sort();
        for (int k = 0; k < load_keys.size(); k++) slot_keys[slot_next][k] = load_keys[k];
        slot_count[slot_next] = load_keys.size();
        slot_seq[slot_next] = load_seq;
        slot_valid[slot_next] = !load_bad;
        slot_dropped[slot_next] = 1'b0;
        slot_next = (slot_next + 1) % Slots;
        load_open = 1'b0;
      end

      for (int t = 0; t < Slots; t++) begin
        if (term_valid_i && slot_valid[t] && slot_seq[t] == term_seq_i) slot_dropped[t] = 1'b1;
      end

      // Stream of each merger against the sorted copy
      for (int p = 0; p < 2; p++) begin
        if (key_valid_o[p] && key_ready_i[p]) begin
          if (key_tok_o[p].kind == TokStart) begin
            stream_known[p] = 1'b0;
            stream_pos[p]   = 0;
            for (int t = 0; t < Slots; t++) begin
              if (slot_valid[t] && slot_seq[t] == key_tok_o[p].tile.seq) begin
                stream_known[p] = 1'b1;
                stream_slot[p]  = t;
              end
            end
          end else if (stream_known[p] && key_tok_o[p].kind == TokItem) begin
            if (stream_pos[p] >= slot_count[stream_slot[p]] ||
                key_tok_o[p].key != slot_keys[stream_slot[p]][stream_pos[p]]) begin
              item_wrong_q <= 1'b1;
            end
            stream_pos[p] = stream_pos[p] + 1;
          end else if (stream_known[p]) begin
            if (!slot_dropped[stream_slot[p]] && stream_pos[p] != slot_count[stream_slot[p]]) begin
              end_wrong_q <= 1'b1;
            end
            slot_valid[stream_slot[p]] = 1'b0;
            stream_known[p] = 1'b0;
          end
        end
      end
    end
  end

  // Reported one clock after the token, because the reference is built in the clocked block
  `DGS_ASSERT_NEVER(path_item_not_next_key, item_wrong_q, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(path_tile_short, end_wrong_q, clk_i, rst_ni)

endmodule

module dgs_sorter_load_rate_props (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       load_offer,
    input logic       load_enter,
    input logic [1:0] merger_busy,
    input logic [1:0] mem_mode
);

  // LOAD RATE BESIDE TWO STREAMS
  // Clocks in which the last merge stage offers a word while both mergers stream scratch
  // tiles, and how many of those words the write queues took
  longint unsigned offered, entered;
  logic streams;

  assign streams = (merger_busy == 2'b11) && (mem_mode == 2'b00);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered <= 0;
      entered <= 0;
    end else if (streams && load_offer) begin
      offered <= offered + 1;
      entered <= entered + longint'(load_enter);
    end
  end

  final begin
    if (offered == 0) begin
      $display(
          "load beside two streams: not measured, no word offered while both mergers streamed");
    end else begin
      $display("load beside two streams: %0d words offered, %0d taken, %0.3f keys per clock",
               offered, entered, 4.0 * real'(entered) / real'(offered));
    end
  end

endmodule

bind dgs_sorter_merge_core dgs_sorter_merge_core_props u_props (.*);
bind dgs_sorter_merge_node dgs_sorter_merge_node_props u_props (.*);
bind dgs_sorter_merger dgs_sorter_merger_props u_props (
    .push_kind(out_in.tok.kind),
    .push_run_last(out_in.run_last),
    .count(cur_q.count),
    .to_runs(cur_q.to_runs),
    .*
);
bind dgs_sorter_load dgs_sorter_load_props u_load_props (
    .load_fire(enter),
    .last_write(enter && (entered_q == GroupIdxW'(head.groups) - 1'b1)),
    .first_write(entered_q == '0),
    .run_start((entered_q & GroupIdxW'(RunGroups - 1)) == '0),
    .write_data_o(stage_group[MergeStages]),
    .count(head.info.count),
    .*
);
bind dgs_sorter_merger dgs_sorter_stream_props u_stream_props (.*);
bind dgs_sorter dgs_sorter_path_props u_path_props (.*);
bind dgs_sorter dgs_sorter_load_rate_props u_load_rate_props (
    .load_offer(u_load.place_valid && !u_load.all_entered && u_load.stage_valid[u_load.MergeStages]),
    .load_enter(u_load.enter),
    .*
);
