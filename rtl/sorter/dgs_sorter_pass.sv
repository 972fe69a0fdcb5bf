// Merge passes between the scratch banks for lists of more than sixteen runs.
`include "dgs_assert.svh"

module dgs_sorter_pass
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
#(
    parameter  int unsigned SortEntries = 4096,
    parameter  int unsigned RunGroups   = RunWords,
    localparam int unsigned BankAddrW   = $clog2(SortEntries / 4)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    // one tile at a time
    input  logic                      start_i,
    input  logic                      bank_i,         // bank that holds the loaded runs
    input  logic   [ScratchAddrW-1:0] base_i,
    input  logic   [ GroupCountW-1:0] groups_i,
    input  logic   [             1:0] passes_i,
    output logic                      done_o,
    output logic                      busy_o,
    // scratch reads, data one clock after the grant
    output logic                      read_valid_o,
    input  logic                      read_grant_i,
    output logic                      read_bank_o,
    output logic   [   BankAddrW-1:0] read_addr_o,
    input  group_t [             1:0] bank_data_i,
    // scratch writes
    output logic                      write_valid_o,
    input  logic                      write_grant_i,
    output logic                      write_bank_o,
    output logic   [   BankAddrW-1:0] write_addr_o,
    output group_t                    write_data_o
);

  localparam int unsigned SideDepth = 4;
  localparam int unsigned MaxRunGroups = RunGroups << 2;  // also the run length after the last pass
  localparam int unsigned RunCntW = $clog2(MaxRunGroups + 1);

  logic active_q, src_q;
  logic [1:0] pass_q, passes_q;
  logic [BankAddrW-1:0] base_q;
  logic [GroupCountW-1:0] groups_q, pair_base_q, written_q;
  logic [RunCntW-1:0] run_groups, a_read_q, b_read_q;
  logic reads_done_q;

  assign run_groups = RunCntW'(RunGroups) << pass_q;

  // SIDE BUFFERS, refilled from the source bank, key j of a word to lane j
  logic [1:0][3:0] side_valid, side_pop;
  logic [1:0] side_push;
  group_t [1:0] side_head;
  logic [1:0][3:0][$clog2(SideDepth+1)-1:0] lane_count;
  logic [1:0][3:0] side_space_unused;
  logic [1:0][$clog2(SideDepth+1)-1:0] side_count;
  logic read_pending_q, read_side_q, read_side;
  logic want_a, want_b;

  for (genvar k = 0; k < 2; k++) begin : g_side
    assign side_push[k] = read_pending_q && (read_side_q == 1'(k));

    // The fullest lane bounds what the side can take
    always_comb begin
      side_count[k] = '0;
      for (int j = 0; j < 4; j++) begin
        if (lane_count[k][j] > side_count[k]) begin
          side_count[k] = lane_count[k][j];
        end
      end
    end

    for (genvar j = 0; j < 4; j++) begin : g_lane
      dgs_fifo #(
          .Width(KeyW),
          .Depth(SideDepth)
      ) u_lane (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (clear_i),
          .in_valid_i (side_push[k]),
          .in_ready_o (side_space_unused[k][j]),
          .in_data_i  (bank_data_i[src_q][j]),
          .out_valid_o(side_valid[k][j]),
          .out_ready_i(side_pop[k][j]),
          .out_data_o (side_head[k][j]),
          .count_o    (lane_count[k][j])
      );
    end
  end

  assign want_a = active_q && !reads_done_q && (a_read_q != run_groups) &&
      ((32'(side_count[0]) + 32'(read_pending_q && !read_side_q)) < SideDepth - 1);
  assign want_b = active_q && !reads_done_q && (b_read_q != run_groups) &&
      ((32'(side_count[1]) + 32'(read_pending_q && read_side_q)) < SideDepth - 1);
  assign read_side = !want_a || (want_b && (side_count[1] < side_count[0]));

  assign read_valid_o = want_a || want_b;
  assign read_bank_o = src_q;
  assign read_addr_o = BankAddrW'(base_q) + BankAddrW'(pair_base_q) +
      (read_side ? BankAddrW'(run_groups) + BankAddrW'(b_read_q) : BankAddrW'(a_read_q));

  // MERGE
  logic   out_valid;
  group_t out_group;

  dgs_sorter_merge_core #(
      .MaxGroups(MaxRunGroups)
  ) u_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .groups_i   (run_groups),
      .a_valid_i  (side_valid[0]),
      .a_key_i    (side_head[0]),
      .a_pop_o    (side_pop[0]),
      .b_valid_i  (side_valid[1]),
      .b_key_i    (side_head[1]),
      .b_pop_o    (side_pop[1]),
      .out_valid_o(out_valid),
      .out_ready_i(write_grant_i),
      .out_group_o(out_group)
  );

  assign write_valid_o = out_valid;
  assign write_bank_o  = !src_q;
  assign write_addr_o  = BankAddrW'(base_q) + BankAddrW'(written_q);
  assign write_data_o  = out_group;

  // PASS SEQUENCE
  logic pair_read, pass_end;

  assign pair_read = read_valid_o && read_grant_i &&
      (read_side ? (a_read_q == run_groups) && (b_read_q == run_groups - 1'b1) :
                   (b_read_q == run_groups) && (a_read_q == run_groups - 1'b1));
  assign pass_end = write_valid_o && write_grant_i && (written_q == groups_q - 1'b1);
  assign done_o = pass_end && (pass_q == passes_q - 1'b1);
  assign busy_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      read_pending_q <= 1'b0;
      pass_q <= '0;
    end else if (clear_i) begin
      active_q <= 1'b0;
      read_pending_q <= 1'b0;
      pass_q <= '0;
    end else begin
      if (start_i) begin
        pass_q <= '0;
      end else if (pass_end) begin
        pass_q <= pass_q + 1'b1;
      end
      read_pending_q <= read_valid_o && read_grant_i;
      if (start_i) begin
        active_q <= 1'b1;
      end else if (done_o) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_o && read_grant_i) begin
      read_side_q <= read_side;
      if (read_side) begin
        b_read_q <= b_read_q + 1'b1;
      end else begin
        a_read_q <= a_read_q + 1'b1;
      end
    end
    if (pair_read) begin
      a_read_q <= '0;
      b_read_q <= '0;
      pair_base_q <= pair_base_q + GroupCountW'({run_groups, 1'b0});
      if (pair_base_q + GroupCountW'({run_groups, 1'b0}) == groups_q) begin
        reads_done_q <= 1'b1;
      end
    end
    if (write_valid_o && write_grant_i) begin
      written_q <= written_q + 1'b1;
    end
    if (pass_end) begin
      src_q <= !src_q;
      reads_done_q <= 1'b0;
      pair_base_q <= '0;
      written_q <= '0;
    end
    if (start_i) begin
      src_q <= bank_i;
      base_q <= BankAddrW'(base_i);
      groups_q <= groups_i;
      passes_q <= passes_i;
      a_read_q <= '0;
      b_read_q <= '0;
      pair_base_q <= '0;
      written_q <= '0;
      reads_done_q <= 1'b0;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^base_i;

  `DGS_ASSERT_NEVER(start_while_busy, start_i && active_q, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(start_without_pass, start_i && (passes_i == '0), clk_i, rst_ni)
  logic [1:0] push_full;
  assign push_full[0] = side_push[0] && (32'(side_count[0]) == SideDepth);
  assign push_full[1] = side_push[1] && (32'(side_count[1]) == SideDepth);
  `DGS_ASSERT_NEVER(side_overflow, push_full != '0, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(write_beyond, write_valid_o && (written_q >= groups_q), clk_i, rst_ni)
  `DGS_ASSERT(push_after_grant, (side_push != '0) |-> $past(read_valid_o && read_grant_i), clk_i,
              rst_ni)

endmodule
