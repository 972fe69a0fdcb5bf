module equiv_m61
  import dgs_pkg::*;
#(
    parameter int unsigned Groups = 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 clear_i,
    input logic                 in_valid_i,
    input logic [3:0][KeyW-1:0] in_group_i,
    input logic                 in_last_i,
    input logic                 out_ready_i
);

  localparam int unsigned PairDepth = 2 * Groups + 8;

  logic gold_in_ready, gold_out_valid, gold_out_last;
  logic gate_in_ready, gate_out_valid, gate_out_last;
  logic [3:0][KeyW-1:0] gold_out_group, gate_out_group;

  dgs_sorter_merge4 #(
      .Groups(Groups)
  ) gold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (gold_in_ready),
      .in_group_i (in_group_i),
      .in_last_i  (in_last_i),
      .out_valid_o(gold_out_valid),
      .out_ready_i(out_ready_i),
      .out_group_o(gold_out_group),
      .out_last_o (gold_out_last)
  );

  dgs_sorter_merge4_gate #(
      .Groups(Groups)
  ) gate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (gate_in_ready),
      .in_group_i (in_group_i),
      .in_last_i  (in_last_i),
      .out_valid_o(gate_out_valid),
      .out_ready_i(out_ready_i),
      .out_group_o(gate_out_group),
      .out_last_o (gate_out_last)
  );

  // RESET IN THE FIRST CLOCK
  // Both copies power up alike, so their unreset registers start equal
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      for (int k = 0; k < PairDepth; k++) assume (gold.pair_q[k] == gate.pair_q[k]);
      assume (gold.u_core.a_head_q == gate.u_core.a_head_q);
      assume (gold.u_core.b_head_q == gate.u_core.b_head_q);
      assume (gold.u_core.stage_q == gate.u_core.stage_q);
    end
  end

  // RUN BUFFERS
  // The buffers are cut, and the two copies' buffers give the same outputs. That holds
  // because the buffers of both copies start alike and take the same inputs, which is
  // asserted below.
  always_comb begin
    assume (gold.u_side_a.in_ready_o == gate.u_side_a.in_ready_o);
    assume (gold.u_side_a.out_valid_o == gate.u_side_a.out_valid_o);
    assume (gold.u_side_a.out_key_o == gate.u_side_a.out_key_o);
    assume (gold.u_side_b.in_ready_o == gate.u_side_b.in_ready_o);
    assume (gold.u_side_b.out_valid_o == gate.u_side_b.out_valid_o);
    assume (gold.u_side_b.out_key_o == gate.u_side_b.out_key_o);
    assert (gold.u_side_a.in_valid_i == gate.u_side_a.in_valid_i);
    assert (gold.u_side_a.out_pop_i == gate.u_side_a.out_pop_i);
    assert (gold.u_side_b.in_valid_i == gate.u_side_b.in_valid_i);
    assert (gold.u_side_b.out_pop_i == gate.u_side_b.out_pop_i);
  end

  // EMPTY STAGE
  // The design's assertion empty_without_pair, proved on its own by the stage's formal
  // harness sorter_merge4_empty
  always_comb begin
    if (gold.pairs_q == '0) begin
      assume (gold.a_valid == '0);
      assume (gold.b_valid == '0);
      assume (gold.u_core.a_head_valid_q == '0);
      assume (gold.u_core.b_head_valid_q == '0);
      assume (gold.u_core.a_count_q == '0);
      assume (gold.u_core.b_count_q == '0);
    end
  end

  // OUTPUTS
  always_comb begin
    assert (gold_in_ready == gate_in_ready);
    assert (gold_out_valid == gate_out_valid);
    assert (gold_out_last == gate_out_last);
    if (gold_out_valid) assert (gold_out_group == gate_out_group);
  end

  // LOCKSTEP
  // Every register matches except the output stage's keys while it holds no group, the only
  // place the head's default can reach
  always_comb begin
    assert (gold.in_side_b_q == gate.in_side_b_q);
    assert (gold.in_groups_q == gate.in_groups_q);
    assert (gold.pair_write_ptr_q == gate.pair_write_ptr_q);
    assert (gold.pair_read_ptr_q == gate.pair_read_ptr_q);
    assert (gold.pairs_q == gate.pairs_q);
    for (int k = 0; k < PairDepth; k++) assert (gold.pair_q[k] == gate.pair_q[k]);
    assert (int'(gold.pair_read_ptr_q) < PairDepth);
    assert (gold.u_core.a_head_valid_q == gate.u_core.a_head_valid_q);
    assert (gold.u_core.b_head_valid_q == gate.u_core.b_head_valid_q);
    assert (gold.u_core.a_head_q == gate.u_core.a_head_q);
    assert (gold.u_core.b_head_q == gate.u_core.b_head_q);
    assert (gold.u_core.a_count_q == gate.u_core.a_count_q);
    assert (gold.u_core.b_count_q == gate.u_core.b_count_q);
    assert (gold.u_core.stage_valid_q == gate.u_core.stage_valid_q);
    assert (gold.u_core.stage_last_q == gate.u_core.stage_last_q);
    if (gold.u_core.stage_valid_q) assert (gold.u_core.stage_q == gate.u_core.stage_q);
  end

endmodule
