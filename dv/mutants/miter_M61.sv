module miter_m61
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

  localparam int unsigned CntW = $clog2(Groups + 1);
  localparam int unsigned PairDepth = 2 * Groups + 8;
  localparam int unsigned PairPtrW = $clog2(PairDepth);
  localparam int unsigned LaneDepth = (2 * Groups < 3) ? 3 : 2 * Groups;
  localparam int unsigned LanePtrW = $clog2(LaneDepth);
  localparam int unsigned SumW = 16;

  // The lane invariants below describe the flop FIFOs, so the RAM wrapper builds are refused
  if (2 * Groups * 4 * KeyW > dgs_ram_pkg::RamFlopBits) begin : g_ram_refused
    $error("miter_m61 covers the run buffers in flops only");
  end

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
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // OUTPUTS
  always_comb begin
    assert (gold_in_ready == gate_in_ready);
    assert (gold_out_valid == gate_out_valid);
    assert (gold_out_last == gate_out_last);
    if (gold_out_valid) assert (gold_out_group == gate_out_group);
  end

  // LOCKSTEP
  // Both copies hold the same state in every clock. Words that no pointer or valid bit
  // covers are left out, because the unreset arrays start from different values.
  logic [PairDepth-1:0] pair_live;
  logic pairs_equal;

  always_comb begin
    pairs_equal = 1'b1;
    for (int k = 0; k < PairDepth; k++) begin
      if (pair_live[k]) pairs_equal &= (gold.pair_q[k] == gate.pair_q[k]);
    end
  end

  always_comb begin
    assert (gold.in_side_b_q == gate.in_side_b_q);
    assert (gold.in_groups_q == gate.in_groups_q);
    assert (gold.pair_write_ptr_q == gate.pair_write_ptr_q);
    assert (gold.pair_read_ptr_q == gate.pair_read_ptr_q);
    assert (gold.pairs_q == gate.pairs_q);
    assert (pairs_equal);
    assert (gold.u_core.a_head_valid_q == gate.u_core.a_head_valid_q);
    assert (gold.u_core.b_head_valid_q == gate.u_core.b_head_valid_q);
    assert (gold.u_core.a_count_q == gate.u_core.a_count_q);
    assert (gold.u_core.b_count_q == gate.u_core.b_count_q);
    assert (gold.u_core.stage_valid_q == gate.u_core.stage_valid_q);
    assert (gold.u_core.stage_last_q == gate.u_core.stage_last_q);
    if (gold.u_core.stage_valid_q) assert (gold.u_core.stage_q == gate.u_core.stage_q);
  end

  for (genvar i = 0; i < 4; i++) begin : g_head
    always_comb begin
      if (gold.u_core.a_head_valid_q[i])
        assert (gold.u_core.a_head_q[i] == gate.u_core.a_head_q[i]);
      if (gold.u_core.b_head_valid_q[i])
        assert (gold.u_core.b_head_q[i] == gate.u_core.b_head_q[i]);
    end
  end

  // PAIR QUEUE ACCOUNTING
  // Every open pair is listed with the groups written so far on each side. The pair still
  // being written is the last one, and its entry holds full counts.
  logic writing, entries_ok;
  logic [PairPtrW:0] pairs_written;
  logic [SumW-1:0] sum_a, sum_b, head_a, head_b;

  always_comb begin
    logic [PairPtrW:0] offset;
    logic [SumW-1:0] side_a, side_b;

    writing = gold.in_side_b_q || (gold.in_groups_q != '0);
    entries_ok = 1'b1;
    sum_a = '0;
    sum_b = '0;
    head_a = '0;
    head_b = '0;
    for (int k = 0; k < PairDepth; k++) begin
      offset = (PairPtrW + 1)'(k) - gold.pair_read_ptr_q;
      if (k < int'(gold.pair_read_ptr_q)) offset += (PairPtrW + 1)'(PairDepth);
      pair_live[k] = (offset < gold.pairs_q);
      if (pair_live[k]) begin
        if (writing && (offset + 1'b1 == gold.pairs_q)) begin
          side_a = gold.in_side_b_q ? SumW'(Groups) : SumW'(gold.in_groups_q);
          side_b = gold.in_side_b_q ? SumW'(gold.in_groups_q) : '0;
          entries_ok &= !gold.pair_q[k].lone && (gold.pair_q[k].groups == CntW'(Groups)) &&
              !gold.pair_q[k].last;
        end else begin
          side_a = gold.pair_q[k].lone ? SumW'(gold.pair_q[k].groups) : SumW'(Groups);
          side_b = gold.pair_q[k].lone ? '0 : SumW'(gold.pair_q[k].groups);
          entries_ok &= (gold.pair_q[k].groups != '0) && (gold.pair_q[k].groups <= CntW'(Groups));
        end
        sum_a += side_a;
        sum_b += side_b;
        if (offset == 0) begin
          head_a = side_a;
          head_b = side_b;
        end
      end
    end
  end

  assign pairs_written = (gold.pair_write_ptr_q >= gold.pair_read_ptr_q) ?
      (PairPtrW + 1)'(gold.pair_write_ptr_q - gold.pair_read_ptr_q) :
      (PairPtrW + 1)'(PairDepth) + gold.pair_write_ptr_q - gold.pair_read_ptr_q;

  always_comb begin
    assert (entries_ok);
    assert (int'(gold.pairs_q) >= int'(writing));
    assert (int'(gold.pairs_q) < PairDepth);
    assert (int'(gold.in_groups_q) < Groups);
    assert (pairs_written == gold.pairs_q - (PairPtrW + 1)'(writing));
    assert (int'(gold.pair_write_ptr_q) < PairDepth);
    assert (int'(gold.pair_read_ptr_q) < PairDepth);
  end

  // LANE ACCOUNTING
  // The keys of a lane in its FIFO, its head register and taken from the head pair add up
  // to the lane's share of every open pair. With no pair open the core then holds no key
  // and its counts are zero, which is the only state where the two copies' heads differ.
  // Every fire takes one key from each pair of compared lanes, so all four end together.
  logic [SumW-1:0] fires;

  assign fires = SumW'(gold.u_core.a_count_q[0]) + SumW'(gold.u_core.b_count_q[3]);

  always_comb begin
    if (gold.pairs_q != '0) assert (fires < SumW'(gold.a_groups) + SumW'(gold.b_groups));
  end

  for (genvar i = 0; i < 4; i++) begin : g_lane
    always_comb begin
      assert (SumW'(gold.u_side_a.g_lanes.g_lane[i].u_lane.count_q) +
              SumW'(gold.u_core.a_head_valid_q[i]) + SumW'(gold.u_core.a_count_q[i]) == sum_a);
      assert (SumW'(gold.u_side_b.g_lanes.g_lane[i].u_lane.count_q) +
              SumW'(gold.u_core.b_head_valid_q[i]) + SumW'(gold.u_core.b_count_q[i]) == sum_b);
      assert (SumW'(gold.u_core.a_count_q[i]) <= head_a);
      assert (SumW'(gold.u_core.b_count_q[i]) <= head_b);
      assert (SumW'(gold.u_core.a_count_q[i]) + SumW'(gold.u_core.b_count_q[3-i]) == fires);
    end
  end

  // LANE FIFOS
  for (genvar side = 0; side < 2; side++) begin : g_side
    for (genvar i = 0; i < 4; i++) begin : g_lane
      logic [LanePtrW-1:0] gold_read, gold_write, gate_read, gate_write;
      logic [LanePtrW:0] gold_count, gate_count, gold_end;
      logic [LaneDepth-1:0][KeyW-1:0] gold_words, gate_words;

      if (side == 0) begin : g_a
        assign gold_read  = gold.u_side_a.g_lanes.g_lane[i].u_lane.rd_ptr_q;
        assign gold_write = gold.u_side_a.g_lanes.g_lane[i].u_lane.wr_ptr_q;
        assign gold_count = gold.u_side_a.g_lanes.g_lane[i].u_lane.count_q;
        assign gate_read  = gate.u_side_a.g_lanes.g_lane[i].u_lane.rd_ptr_q;
        assign gate_write = gate.u_side_a.g_lanes.g_lane[i].u_lane.wr_ptr_q;
        assign gate_count = gate.u_side_a.g_lanes.g_lane[i].u_lane.count_q;
        for (genvar j = 0; j < LaneDepth; j++) begin : g_word
          assign gold_words[j] = gold.u_side_a.g_lanes.g_lane[i].u_lane.mem_q[j];
          assign gate_words[j] = gate.u_side_a.g_lanes.g_lane[i].u_lane.mem_q[j];
        end
      end else begin : g_b
        assign gold_read  = gold.u_side_b.g_lanes.g_lane[i].u_lane.rd_ptr_q;
        assign gold_write = gold.u_side_b.g_lanes.g_lane[i].u_lane.wr_ptr_q;
        assign gold_count = gold.u_side_b.g_lanes.g_lane[i].u_lane.count_q;
        assign gate_read  = gate.u_side_b.g_lanes.g_lane[i].u_lane.rd_ptr_q;
        assign gate_write = gate.u_side_b.g_lanes.g_lane[i].u_lane.wr_ptr_q;
        assign gate_count = gate.u_side_b.g_lanes.g_lane[i].u_lane.count_q;
        for (genvar j = 0; j < LaneDepth; j++) begin : g_word
          assign gold_words[j] = gold.u_side_b.g_lanes.g_lane[i].u_lane.mem_q[j];
          assign gate_words[j] = gate.u_side_b.g_lanes.g_lane[i].u_lane.mem_q[j];
        end
      end

      assign gold_end = gold_read + gold_count;

      always_comb begin
        logic [LanePtrW:0] word_offset;

        assert (gold_read == gate_read);
        assert (gold_write == gate_write);
        assert (gold_count == gate_count);
        assert (int'(gold_read) < LaneDepth);
        assert (int'(gold_count) <= LaneDepth);
        assert (gold_write == ((gold_end >= LaneDepth) ? LanePtrW'(gold_end - LaneDepth) :
            LanePtrW'(gold_end)));
        for (int j = 0; j < LaneDepth; j++) begin
          word_offset = (LanePtrW + 1)'(j) - gold_read;
          if (j < int'(gold_read)) word_offset += (LanePtrW + 1)'(LaneDepth);
          if (word_offset < gold_count) assert (gold_words[j] == gate_words[j]);
        end
      end
    end
  end

endmodule
