// Streaming two-way merge of sorted runs, four keys per clock.
`include "dgs_assert.svh"

module dgs_sorter_merge4
  import dgs_pkg::*;
#(
    parameter int unsigned Groups = 1  // four-key groups per input run
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  logic [3:0][KeyW-1:0] in_group_i,
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output logic [3:0][KeyW-1:0] out_group_o
);

  localparam int unsigned CntW = $clog2(Groups + 1);
  localparam int unsigned InW = $clog2(2 * Groups) > 0 ? $clog2(2 * Groups) : 1;
  localparam int unsigned FifoDepth = 2 * Groups;

  typedef logic [3:0][KeyW-1:0] group_t;


  // INPUT ROUTING, first run of a pair to side A, second to side B, key j of a group to lane j
  logic [InW-1:0] in_count_q;
  logic in_side_b, a_space, b_space;
  logic [3:0] a_lane_space, b_lane_space, a_valid, b_valid, a_pop, b_pop;
  group_t a_head, b_head;
  logic [3:0][$clog2(FifoDepth+1)-1:0] a_count_unused, b_count_unused;

  assign a_space = (a_lane_space == '1);
  assign b_space = (b_lane_space == '1);
  assign in_side_b = (in_count_q >= InW'(Groups));
  assign in_ready_o = in_side_b ? b_space : a_space;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q <= '0;
    end else if (clear_i) begin
      in_count_q <= '0;
    end else if (in_valid_i && in_ready_o) begin
      in_count_q <= (in_count_q == InW'(2 * Groups - 1)) ? '0 : in_count_q + 1'b1;
    end
  end

  for (genvar j = 0; j < 4; j++) begin : g_lane
    dgs_fifo #(
        .Width(KeyW),
        .Depth(FifoDepth)
    ) u_side_a (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (clear_i),
        .in_valid_i (in_valid_i && !in_side_b && a_space),
        .in_ready_o (a_lane_space[j]),
        .in_data_i  (in_group_i[j]),
        .out_valid_o(a_valid[j]),
        .out_ready_i(a_pop[j]),
        .out_data_o (a_head[j]),
        .count_o    (a_count_unused[j])
    );

    dgs_fifo #(
        .Width(KeyW),
        .Depth(FifoDepth)
    ) u_side_b (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (clear_i),
        .in_valid_i (in_valid_i && in_side_b && b_space),
        .in_ready_o (b_lane_space[j]),
        .in_data_i  (in_group_i[j]),
        .out_valid_o(b_valid[j]),
        .out_ready_i(b_pop[j]),
        .out_data_o (b_head[j]),
        .count_o    (b_count_unused[j])
    );
  end

  // MERGE CORE
  dgs_sorter_merge_core #(
      .MaxGroups(Groups)
  ) u_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .groups_i   (CntW'(Groups)),
      .a_valid_i  (a_valid),
      .a_key_i    (a_head),
      .a_pop_o    (a_pop),
      .b_valid_i  (b_valid),
      .b_key_i    (b_head),
      .b_pop_o    (b_pop),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_group_o(out_group_o)
  );

  logic in_ordered;
  assign in_ordered = (in_group_i[0] <= in_group_i[1]) && (in_group_i[1] <= in_group_i[2]) &&
      (in_group_i[2] <= in_group_i[3]);
  `DGS_ASSERT(in_sorted, in_valid_i |-> in_ordered, clk_i, rst_ni)

endmodule
