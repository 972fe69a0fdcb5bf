// Two-way merge of sorted runs, four keys per clock with one compare in the loop.
`include "dgs_assert.svh"

module dgs_sorter_merge_core
  import dgs_pkg::*;
#(
    parameter int unsigned MaxGroups = 1,
    localparam int unsigned CntW = $clog2(MaxGroups + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    // Group counts of the pair's runs, held while it is merged except as noted below
    input logic [CntW-1:0] a_groups_i,  // at least one
    input logic [CntW-1:0] b_groups_i,  // zero for a lone run
    input logic last_i,  // the pair ends its tile
    // key k of a run sits in lane k mod 4
    input logic [3:0] a_valid_i,
    input logic [3:0][KeyW-1:0] a_key_i,
    output logic [3:0] a_pop_o,
    input logic [3:0] b_valid_i,
    input logic [3:0][KeyW-1:0] b_key_i,
    output logic [3:0] b_pop_o,
    output logic pair_end_o,
    output logic out_valid_o,
    input logic out_ready_i,
    output logic [3:0][KeyW-1:0] out_group_o,
    output logic out_last_o
);

  typedef logic [3:0][KeyW-1:0] group_t;

  // Ascending order of a cyclically bitonic group, two compare levels
  function automatic group_t sort_bitonic(group_t v);
    group_t s;
    s = v;
    for (int i = 0; i < 2; i++) begin
      if (s[i] > s[i+2]) {s[i], s[i+2]} = {s[i+2], s[i]};
    end
    for (int i = 0; i < 4; i += 2) begin
      if (s[i] > s[i+1]) {s[i], s[i+1]} = {s[i+1], s[i]};
    end
    return s;
  endfunction

  logic [3:0] a_head_valid_q, b_head_valid_q, a_take, b_take;
  group_t a_head_q, b_head_q;
  logic [3:0][CntW-1:0] a_count_q, b_count_q, a_count_d, b_count_d;
  logic [3:0] a_done, b_done, lane_ready, take_a;
  logic pair_end, fire, stage_valid_q, stage_last_q, stage_ready;
  group_t lane_min, stage_q;

  // HEAD REGISTERS, keep the buffer read out of the loop
  for (genvar i = 0; i < 4; i++) begin : g_head
    assign a_pop_o[i] = a_valid_i[i] && (!a_head_valid_q[i] || a_take[i]);
    assign b_pop_o[i] = b_valid_i[i] && (!b_head_valid_q[i] || b_take[i]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        a_head_valid_q[i] <= 1'b0;
        b_head_valid_q[i] <= 1'b0;
      end else if (clear_i) begin
        a_head_valid_q[i] <= 1'b0;
        b_head_valid_q[i] <= 1'b0;
      end else begin
        if (!a_head_valid_q[i] || a_take[i]) begin
          a_head_valid_q[i] <= a_valid_i[i];
        end
        if (!b_head_valid_q[i] || b_take[i]) begin
          b_head_valid_q[i] <= b_valid_i[i];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (a_pop_o[i]) begin
        a_head_q[i] <= a_key_i[i];
      end
      if (b_pop_o[i]) begin
        b_head_q[i] <= b_key_i[i];
      end
    end
  end

  // LANE COMPARES
  // The keys taken from both runs always add up to a multiple of four, so lane i of A
  // and lane 3-i of B hold keys of opposite rank among the next four of each run. One
  // compare per lane is then the half-cleaner of the bitonic merge, and the four minima
  // are the four smallest keys left.
  for (genvar i = 0; i < 4; i++) begin : g_lane
    assign a_done[i] = (a_count_q[i] == a_groups_i);
    assign b_done[i] = (b_count_q[i] == b_groups_i);
    assign lane_ready[i] = (a_done[i] || a_head_valid_q[i]) && (b_done[3-i] || b_head_valid_q[3-i]);
    assign take_a[i] = !a_done[i] && (b_done[3-i] || (a_head_q[i] <= b_head_q[3-i]));
    assign lane_min[i] = take_a[i] ? a_head_q[i] : b_head_q[3-i];
    assign a_take[i] = fire && take_a[i];
    assign b_take[3-i] = fire && !take_a[i];
  end

  assign fire = (lane_ready == '1) && stage_ready;

  // PAIR END
  // Counts restart at the end of a pair, so the run lengths may change for the next one.
  // A count may fall to its run's length while that run is still arriving, as long as it
  // is known before the run's last key is taken, so that the pair ends on a fire.
  always_comb begin
    pair_end = 1'b1;
    for (int i = 0; i < 4; i++) begin
      a_count_d[i] = a_count_q[i] + CntW'(a_take[i]);
      b_count_d[i] = b_count_q[i] + CntW'(b_take[i]);
      pair_end &= (a_count_d[i] == a_groups_i) && (b_count_d[i] == b_groups_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_count_q <= '0;
      b_count_q <= '0;
    end else if (clear_i || pair_end) begin
      a_count_q <= '0;
      b_count_q <= '0;
    end else begin
      a_count_q <= a_count_d;
      b_count_q <= b_count_d;
    end
  end

  assign pair_end_o  = pair_end;

  // OUTPUT STAGE, sorts the four minima after the register
  assign stage_ready = !stage_valid_q || out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_last_q  <= 1'b0;
    end else if (clear_i) begin
      stage_valid_q <= 1'b0;
      stage_last_q  <= 1'b0;
    end else if (stage_ready) begin
      stage_valid_q <= fire;
      stage_last_q  <= fire && pair_end && last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_ready) begin
      stage_q <= lane_min;
    end
  end

  assign out_valid_o = stage_valid_q;
  assign out_group_o = sort_bitonic(stage_q);
  assign out_last_o  = stage_last_q;

  // PAIR LENGTH CHECK
  // The output run of a pair is checked against its counts at its last group, and the tile
  // mark may fall on that group only
`ifndef SYNTHESIS
  logic stage_end_q;
  logic [CntW:0] stage_groups_q, out_groups_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_end_q  <= 1'b0;
      out_groups_q <= '0;
    end else if (clear_i) begin
      stage_end_q  <= 1'b0;
      out_groups_q <= '0;
    end else begin
      if (stage_ready) begin
        stage_end_q <= fire && pair_end;
        stage_groups_q <= (CntW + 1)'(a_groups_i) + (CntW + 1)'(b_groups_i);
      end
      if (out_valid_o && out_ready_i) begin
        out_groups_q <= stage_end_q ? '0 : out_groups_q + 1'b1;
      end
    end
  end

  `DGS_ASSERT(pair_length, (out_valid_o && stage_end_q) |-> (out_groups_q + 1'b1 == stage_groups_q),
              clk_i, rst_ni)
  `DGS_ASSERT(out_last_at_pair_end, out_last_o |-> (out_valid_o && stage_end_q), clk_i, rst_ni)
`endif

  `DGS_ASSERT(out_hold,
              (out_valid_o && !out_ready_i && !clear_i) |=> (clear_i || (out_valid_o && $stable
              (out_group_o))), clk_i, rst_ni)

  logic out_ordered;
  assign out_ordered = (out_group_o[0] <= out_group_o[1]) && (out_group_o[1] <= out_group_o[2]) &&
      (out_group_o[2] <= out_group_o[3]);
  `DGS_ASSERT(out_sorted, out_valid_o |-> out_ordered, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(both_sides_done,
                    fire && ((a_done & {b_done[0], b_done[1], b_done[2], b_done[3]}) != '0), clk_i,
                    rst_ni)
  `DGS_ASSERT_NEVER(a_groups_zero, ((a_head_valid_q | b_head_valid_q) != '0) && (a_groups_i == '0),
                    clk_i, rst_ni)
  `DGS_ASSERT(pair_end_on_fire, pair_end |-> fire, clk_i, rst_ni)
  `DGS_ASSERT(out_last_held, (out_valid_o && !out_ready_i && !clear_i) |=> (clear_i || $stable
                             (out_last_o)), clk_i, rst_ni)
  `DGS_ASSERT(a_groups_in_range, int'(a_groups_i) <= MaxGroups, clk_i, rst_ni)
  `DGS_ASSERT(b_groups_in_range, int'(b_groups_i) <= MaxGroups, clk_i, rst_ni)

endmodule
