// Streaming two-way merge of sorted runs, four keys per clock.
`include "dgs_assert.svh"

module dgs_sorter_merge4
  import dgs_pkg::*;
#(
    parameter int unsigned Groups = 1,  // four-key groups in a full input run
    parameter bit BufferInRam = (2 * Groups * 4 * KeyW > dgs_ram_pkg::RamFlopBits)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  logic [3:0][KeyW-1:0] in_group_i,
    input  logic                 in_last_i,    // last group of its tile
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output logic [3:0][KeyW-1:0] out_group_o,
    output logic                 out_last_o
);

  localparam int unsigned CntW = $clog2(Groups + 1);
  // Every pair waiting in the queue has a group on side A, in its buffer, its window or the
  // core's heads, so this depth never holds up the input
  localparam int unsigned PairDepth = 2 * Groups + 8;
  localparam int unsigned PairPtrW = $clog2(PairDepth);

  typedef logic [3:0][KeyW-1:0] group_t;

  // A lone run gives side A's count, any other pair side B's, with Groups groups on side A
  typedef struct packed {
    logic lone;
    logic [CntW-1:0] groups;
    logic last;
  } pair_t;

  // INPUT ROUTING
  // A tile's runs go to sides A and B in turn, Groups groups each, and a run ends early at
  // the tile's last group. A last run that lands on side A has no partner.
  logic in_side_b_q;
  logic [CntW-1:0] in_groups_q;
  logic a_space, b_space, pair_space, pair_start, run_end, pair_done, take;

  assign pair_start = !in_side_b_q && (in_groups_q == '0);
  assign in_ready_o = (in_side_b_q ? b_space : a_space) && (!pair_start || pair_space);
  assign take = in_valid_i && in_ready_o;
  assign run_end = in_last_i || (in_groups_q == CntW'(Groups - 1));
  assign pair_done = take && run_end && (in_side_b_q || in_last_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_side_b_q <= 1'b0;
      in_groups_q <= '0;
    end else if (clear_i) begin
      in_side_b_q <= 1'b0;
      in_groups_q <= '0;
    end else if (take) begin
      in_side_b_q <= run_end ? (!in_side_b_q && !in_last_i) : in_side_b_q;
      in_groups_q <= run_end ? '0 : in_groups_q + 1'b1;
    end
  end

  // PAIR QUEUE
  // An entry opens with the pair's first group and holds full counts until the pair's last
  // group arrives. The merge may start on the open entry because a count falls only to the
  // groups already written, which reach the core a clock after the entry at the earliest.
  pair_t pair_q[PairDepth], pair_view[2**PairPtrW];
  pair_t pair_write, pair_head;
  logic [CntW-1:0] a_groups, b_groups;
  logic [PairPtrW-1:0] pair_write_ptr_q, pair_read_ptr_q;
  logic [PairPtrW:0] pairs_q;
  logic pair_end;

  assign pair_space = (pairs_q != (PairPtrW + 1)'(PairDepth));

  always_comb begin
    pair_write.lone = !in_side_b_q && in_last_i;
    pair_write.groups = (run_end && (in_side_b_q || in_last_i)) ? in_groups_q + 1'b1 :
        CntW'(Groups);
    pair_write.last = in_last_i;
  end

  always_ff @(posedge clk_i) begin
    if (take && (pair_start || run_end)) begin
      pair_q[pair_write_ptr_q] <= pair_write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_write_ptr_q <= '0;
      pair_read_ptr_q <= '0;
      pairs_q <= '0;
    end else if (clear_i) begin
      pair_write_ptr_q <= '0;
      pair_read_ptr_q <= '0;
      pairs_q <= '0;
    end else begin
      if (pair_done) begin
        pair_write_ptr_q <= (pair_write_ptr_q == PairPtrW'(PairDepth - 1)) ? '0 :
            pair_write_ptr_q + 1'b1;
      end
      if (pair_end) begin
        pair_read_ptr_q <= (pair_read_ptr_q == PairPtrW'(PairDepth - 1)) ? '0 :
            pair_read_ptr_q + 1'b1;
      end
      pairs_q <= pairs_q + (PairPtrW + 1)'(take && pair_start) - (PairPtrW + 1)'(pair_end);
    end
  end

  // Full counts with no pair open, so that the core's counts never meet them
  always_comb begin
    pair_head = pair_view[pair_read_ptr_q];
    if (pairs_q == '0) begin
      pair_head = '{lone: 1'b0, groups: CntW'(Groups), last: 1'b0};
    end
  end

  // The read sees the queue padded with constant entries to a power of two, so that its
  // index cannot pass the end. The pointers wrap at the depth and never select a pad entry.
  for (genvar k = 0; k < 2 ** PairPtrW; k++) begin : g_pair_view
    if (k < PairDepth) begin : g_entry
      assign pair_view[k] = pair_q[k];
    end else begin : g_pad
      assign pair_view[k] = '0;
    end
  end

  assign a_groups = pair_head.lone ? pair_head.groups : CntW'(Groups);
  assign b_groups = pair_head.lone ? '0 : pair_head.groups;

  // RUN BUFFERS
  logic [3:0] a_valid, b_valid, a_pop, b_pop;
  group_t a_head, b_head;

  dgs_sorter_run_buffer #(
      .Groups(Groups),
      .InRam (BufferInRam)
  ) u_side_a (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i && !in_side_b_q && (!pair_start || pair_space)),
      .in_ready_o (a_space),
      .in_group_i (in_group_i),
      .out_valid_o(a_valid),
      .out_pop_i  (a_pop),
      .out_key_o  (a_head)
  );

  dgs_sorter_run_buffer #(
      .Groups(Groups),
      .InRam (BufferInRam)
  ) u_side_b (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i && in_side_b_q),
      .in_ready_o (b_space),
      .in_group_i (in_group_i),
      .out_valid_o(b_valid),
      .out_pop_i  (b_pop),
      .out_key_o  (b_head)
  );

  // MERGE CORE
  dgs_sorter_merge_core #(
      .MaxGroups(Groups)
  ) u_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .a_groups_i (a_groups),
      .b_groups_i (b_groups),
      .last_i     (pair_head.last),
      .a_valid_i  (a_valid),
      .a_key_i    (a_head),
      .a_pop_o    (a_pop),
      .b_valid_i  (b_valid),
      .b_key_i    (b_head),
      .b_pop_o    (b_pop),
      .pair_end_o (pair_end),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_group_o(out_group_o),
      .out_last_o (out_last_o)
  );

  // ASSERTIONS
  logic in_ordered;

  assign in_ordered = (in_group_i[0] <= in_group_i[1]) && (in_group_i[1] <= in_group_i[2]) &&
      (in_group_i[2] <= in_group_i[3]);

  `DGS_ASSERT(in_hold,
              (in_valid_i && !in_ready_o && !clear_i) |=> (clear_i || (in_valid_i && $stable
              (in_group_i) && $stable(in_last_i))), clk_i, rst_ni)
  `DGS_ASSERT(in_sorted, in_valid_i |-> in_ordered, clk_i, rst_ni)
  `DGS_ASSERT(out_hold,
              (out_valid_o && !out_ready_i && !clear_i) |=> (clear_i || (out_valid_o && $stable
              (out_group_o) && $stable(out_last_o))), clk_i, rst_ni)
  `DGS_ASSERT(pairs_in_range, pairs_q <= (PairPtrW + 1)'(PairDepth), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(pair_end_without_pair, pair_end && (pairs_q == '0), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(pair_queue_overflow, take && pair_start && !pair_space, clk_i, rst_ni)

  // The pair-queue head is read only while a pair is queued. With none queued, the run
  // buffers and the core's heads hold no key and the core's counts are zero, so the core
  // can neither fire nor end a pair whatever counts the head gives.
`ifndef SYNTHESIS
  logic stage_empty;

  assign stage_empty = (a_valid == '0) && (b_valid == '0) && (u_core.a_head_valid_q == '0) &&
      (u_core.b_head_valid_q == '0) && (u_core.a_count_q == '0) && (u_core.b_count_q == '0);

  `DGS_ASSERT(empty_without_pair, (pairs_q == '0) |-> stage_empty, clk_i, rst_ni)
`endif

endmodule
