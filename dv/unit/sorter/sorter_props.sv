// Simulation copies of the sorter's formal properties, bound into the loader, the merge core, node and merger.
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

  // Keys of the tile written so far and the last key written, runs of 64 keys being sorted apart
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
    .load_fire(stage_ready[4]),
    .first_write(written_q == '0),
    .run_start(written_q[3:0] == '0),
    .count(head.info.count),
    .*
);
bind dgs_sorter_merger dgs_sorter_stream_props u_stream_props (.*);
