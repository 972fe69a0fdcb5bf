module sorter_merge4_empty
  import dgs_pkg::*;
#(
    parameter int unsigned Groups = 1,
    parameter bit BufferInRam = (2 * Groups * 4 * KeyW > dgs_ram_pkg::RamFlopBits),
    parameter int unsigned ValueW = 1,  // low key bits drawn by the solver, the rest zero
    localparam int unsigned CntW = $clog2(Groups + 1)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   clear_i,
    input logic                   in_valid_i,
    input logic [3:0][ValueW-1:0] in_value_i,
    input logic                   in_last_i,
    input logic                   out_ready_i
);

  localparam int unsigned PairDepth = 2 * Groups + 8;
  localparam int unsigned PairPtrW = $clog2(PairDepth);
  localparam int unsigned SumW = $clog2((PairDepth + 4) * Groups + 4) + 1;  // no sum wraps

  logic in_ready, out_valid, out_last;
  logic [3:0][KeyW-1:0] in_group, out_group;

  for (genvar j = 0; j < 4; j++) begin : g_key
    assign in_group[j] = KeyW'(in_value_i[j]);
  end

  // The keys, the handshakes, clear and reset are free. No key order is assumed, because
  // the counts below hold for any keys.
  dgs_sorter_merge4 #(
      .Groups     (Groups),
      .BufferInRam(BufferInRam)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_group_i (in_group),
      .in_last_i  (in_last_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_group_o(out_group),
      .out_last_o (out_last)
  );

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // PROPERTY
  // With no pair queued the stage holds no key and the core's counts are zero
  logic stage_empty;

  assign stage_empty = (dut.a_valid == '0) && (dut.b_valid == '0) &&
      (dut.u_core.a_head_valid_q == '0) && (dut.u_core.b_head_valid_q == '0) &&
      (dut.u_core.a_count_q == '0) && (dut.u_core.b_count_q == '0);

  always_comb begin
    if (dut.pairs_q == '0) assert (stage_empty);
  end

  // PAIR QUEUE ACCOUNTING
  // Every queued pair is listed with the groups written so far on each side. The pair still
  // being written is the last one, and its entry holds full counts.
  typedef struct packed {
    logic lone;
    logic [CntW-1:0] groups;
    logic last;
  } pair_t;

  logic writing, entries_ok;
  logic [PairPtrW:0] pairs_written;
  logic [SumW-1:0] sum_a, sum_b, head_a, head_b;

  always_comb begin
    logic live, last;
    logic [SumW-1:0] side_a, side_b;

    writing = dut.in_side_b_q || (dut.in_groups_q != '0);
    entries_ok = 1'b1;
    sum_a = '0;
    sum_b = '0;
    for (int k = 0; k < PairDepth; k++) begin
      // Entries from the read pointer up to the write pointer, and the one being written
      if (dut.pair_read_ptr_q <= dut.pair_write_ptr_q) begin
        live = (k >= int'(dut.pair_read_ptr_q)) && (k < int'(dut.pair_write_ptr_q));
      end else begin
        live = (k >= int'(dut.pair_read_ptr_q)) || (k < int'(dut.pair_write_ptr_q));
      end
      last = writing && (k == int'(dut.pair_write_ptr_q));
      if (last) begin
        side_a = dut.in_side_b_q ? SumW'(Groups) : SumW'(dut.in_groups_q);
        side_b = dut.in_side_b_q ? SumW'(dut.in_groups_q) : '0;
        entries_ok &= !dut.pair_q[k].lone && (dut.pair_q[k].groups == CntW'(Groups)) &&
            !dut.pair_q[k].last;
      end else begin
        side_a = dut.pair_q[k].lone ? SumW'(dut.pair_q[k].groups) : SumW'(Groups);
        side_b = dut.pair_q[k].lone ? '0 : SumW'(dut.pair_q[k].groups);
        if (live) begin
          entries_ok &= (dut.pair_q[k].groups != '0) && (dut.pair_q[k].groups <= CntW'(Groups));
        end
      end
      if (live || last) begin
        sum_a += side_a;
        sum_b += side_b;
      end
    end
  end

  // Share of the head pair
  always_comb begin
    pair_t head;

    head = dut.pair_q[dut.pair_read_ptr_q];
    if ((dut.pairs_q == (PairPtrW + 1)'(1)) && writing) begin
      head_a = dut.in_side_b_q ? SumW'(Groups) : SumW'(dut.in_groups_q);
      head_b = dut.in_side_b_q ? SumW'(dut.in_groups_q) : '0;
    end else begin
      head_a = head.lone ? SumW'(head.groups) : SumW'(Groups);
      head_b = head.lone ? '0 : SumW'(head.groups);
    end
  end

  assign pairs_written = (dut.pair_write_ptr_q >= dut.pair_read_ptr_q) ?
      (PairPtrW + 1)'(dut.pair_write_ptr_q - dut.pair_read_ptr_q) :
      (PairPtrW + 1)'(PairDepth) + dut.pair_write_ptr_q - dut.pair_read_ptr_q;

  always_comb begin
    assert (entries_ok);
    assert (int'(dut.pairs_q) >= int'(writing));
    assert (int'(dut.pairs_q) < PairDepth);
    assert (int'(dut.in_groups_q) < Groups);
    assert (pairs_written == dut.pairs_q - (PairPtrW + 1)'(writing));
    assert (int'(dut.pair_write_ptr_q) < PairDepth);
    assert (int'(dut.pair_read_ptr_q) < PairDepth);
  end

  // RUN BUFFER OCCUPANCY, keys per lane
  localparam int unsigned LaneDepth = (2 * Groups < 3) ? 3 : 2 * Groups;

  logic [3:0][SumW-1:0] a_stored, b_stored;

  // The counts below describe the lane FIFOs, so the RAM wrapper builds are refused
  if (BufferInRam) begin : g_ram_refused
    $error("sorter_merge4_empty covers the run buffers in flops only");
  end

  for (genvar i = 0; i < 4; i++) begin : g_stored
    assign a_stored[i] = SumW'(dut.u_side_a.g_lanes.g_lane[i].u_lane.count_q);
    assign b_stored[i] = SumW'(dut.u_side_b.g_lanes.g_lane[i].u_lane.count_q);

    always_comb begin
      assert (a_stored[i] <= SumW'(LaneDepth));
      assert (b_stored[i] <= SumW'(LaneDepth));
    end
  end

  // LANE ACCOUNTING
  // The keys of a lane in its run buffer, its head register and taken from the head pair add
  // up to the lane's share of every queued pair. Every fire takes one key from each pair of
  // compared lanes, so all four end together.
  logic [SumW-1:0] fires;

  assign fires = SumW'(dut.u_core.a_count_q[0]) + SumW'(dut.u_core.b_count_q[3]);

  always_comb begin
    if (dut.pairs_q != '0) assert (fires < SumW'(dut.a_groups) + SumW'(dut.b_groups));
  end

  for (genvar i = 0; i < 4; i++) begin : g_lane
    always_comb begin
      assert (a_stored[i] + SumW'(dut.u_core.a_head_valid_q[i]) +
              SumW'(dut.u_core.a_count_q[i]) == sum_a);
      assert (b_stored[i] + SumW'(dut.u_core.b_head_valid_q[i]) +
              SumW'(dut.u_core.b_count_q[i]) == sum_b);
      assert (SumW'(dut.u_core.a_count_q[i]) <= head_a);
      assert (SumW'(dut.u_core.b_count_q[i]) <= head_b);
      assert (SumW'(dut.u_core.a_count_q[i]) + SumW'(dut.u_core.b_count_q[3-i]) == fires);
    end
  end

endmodule
