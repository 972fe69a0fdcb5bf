// Run buffer of one merge side, groups in and one key per lane out.
`include "dgs_assert.svh"

module dgs_sorter_run_buffer
  import dgs_pkg::*;
#(
    parameter int unsigned Groups = 1,  // four-key groups per input run
    parameter bit InRam = 1'b0  // groups in the RAM wrapper behind a two-group window
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  logic [3:0][KeyW-1:0] in_group_i,
    // key k of the stream sits in lane k mod 4
    output logic [3:0]           out_valid_o,
    input  logic [3:0]           out_pop_i,
    output logic [3:0][KeyW-1:0] out_key_o
);

  localparam int unsigned Depth = 2 * Groups;
  // One group per run takes a third key per lane, or the input loses clocks behind lone runs
  localparam int unsigned LaneDepth = (Depth < 3) ? 3 : Depth;

  typedef logic [3:0][KeyW-1:0] group_t;

  if (!InRam) begin : g_lanes
    // LANE FIFOS
    logic [3:0] lane_space;
    logic [3:0][$clog2(LaneDepth+1)-1:0] lane_count_unused;

    assign in_ready_o = (lane_space == '1);

    for (genvar i = 0; i < 4; i++) begin : g_lane
      dgs_fifo #(
          .Width(KeyW),
          .Depth(LaneDepth)
      ) u_lane (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (clear_i),
          .in_valid_i (in_valid_i && in_ready_o),
          .in_ready_o (lane_space[i]),
          .in_data_i  (in_group_i[i]),
          .out_valid_o(out_valid_o[i]),
          .out_ready_i(out_pop_i[i]),
          .out_data_o (out_key_o[i]),
          .count_o    (lane_count_unused[i])
      );
    end
  end else begin : g_ram
    localparam int unsigned RamAddrW = (Depth > 1) ? $clog2(Depth) : 1;
    localparam int unsigned CountW = $clog2(Depth + 1);
    localparam int unsigned Slots = 4;  // two window slots and two landing slots
    localparam int unsigned SlotCountW = $clog2(Slots + 1);

    // INPUT REGISTER
    // A group is registered before its write, because the merge core's output
    // network into the wrapper's write register sat at the clock in synthesis.
    // A registered group holds its place in the count of groups taken.
    logic [CountW-1:0] held_q;  // groups taken and not yet read
    logic take, staged_q;
    group_t staged_group_q;

    assign in_ready_o = (held_q != CountW'(Depth));
    assign take = in_valid_i && in_ready_o;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        staged_q <= 1'b0;
      end else if (clear_i) begin
        staged_q <= 1'b0;
      end else begin
        staged_q <= take;
      end
    end

    always_ff @(posedge clk_i) begin
      if (take) begin
        staged_group_q <= in_group_i;
      end
    end

    // RAM FIFO
    logic [RamAddrW-1:0] write_addr_q, read_addr_q;
    logic [CountW-1:0] stored_q;  // groups in the RAM not yet read
    logic write, read;
    group_t read_data;

    assign write = staged_q;

    dgs_ram_1r1w #(
        .Width(4 * KeyW),
        .Depth(Depth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (write),
        .waddr_i(write_addr_q),
        .wdata_i(staged_group_q),
        .re_i   (read),
        .raddr_i(read_addr_q),
        .rdata_o(read_data)
    );

    // SLOTS
    // The read is issued from registered counts alone, so the lane pops of the merge loop
    // never reach the RAM pins. Four slots keep the window full at one group per clock
    // across the clock of read latency.
    group_t slot_q[Slots];
    logic [SlotCountW-1:0] filled_q, kept;
    logic reading_q, shift;
    logic [3:0] ahead_q, ahead_d, passed, pop_head, pop_next;

    assign read = (stored_q != '0) && ((32'(filled_q) + 32'(reading_q)) < Slots);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_addr_q <= '0;
        read_addr_q <= '0;
        stored_q <= '0;
        held_q <= '0;
        reading_q <= 1'b0;
      end else if (clear_i) begin
        write_addr_q <= '0;
        read_addr_q <= '0;
        stored_q <= '0;
        held_q <= '0;
        reading_q <= 1'b0;
      end else begin
        if (write) begin
          write_addr_q <= (write_addr_q == RamAddrW'(Depth - 1)) ? '0 : write_addr_q + 1'b1;
        end
        if (read) begin
          read_addr_q <= (read_addr_q == RamAddrW'(Depth - 1)) ? '0 : read_addr_q + 1'b1;
        end
        stored_q  <= stored_q + CountW'(write) - CountW'(read);
        held_q    <= held_q + CountW'(take) - CountW'(read);
        reading_q <= read;
      end
    end

    // WINDOW
    // Within a run the lanes are at most one key apart, so each lane reads the head group
    // or, once it has given its key of the head group, the next one. The window moves on
    // when every lane has passed the head group.
    for (genvar i = 0; i < 4; i++) begin : g_lane
      assign out_valid_o[i] = ahead_q[i] ? (filled_q > SlotCountW'(1)) : (filled_q != '0);
      assign out_key_o[i] = ahead_q[i] ? slot_q[1][i] : slot_q[0][i];
      assign pop_head[i] = out_pop_i[i] && !ahead_q[i];
      assign pop_next[i] = out_pop_i[i] && ahead_q[i];
    end

    assign passed = ahead_q | pop_head;
    assign shift = (passed == '1);
    assign ahead_d = shift ? pop_next : passed;
    assign kept = filled_q - SlotCountW'(shift);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        filled_q <= '0;
        ahead_q  <= '0;
      end else if (clear_i) begin
        filled_q <= '0;
        ahead_q  <= '0;
      end else begin
        filled_q <= kept + SlotCountW'(reading_q);
        ahead_q  <= ahead_d;
      end
    end

    for (genvar s = 0; s < Slots; s++) begin : g_slot
      group_t behind;

      if (s + 1 < Slots) begin : g_behind
        assign behind = slot_q[s+1];
      end else begin : g_last
        assign behind = slot_q[s];
      end

      always_ff @(posedge clk_i) begin
        if (reading_q && (kept == SlotCountW'(s))) begin
          slot_q[s] <= read_data;
        end else if (shift) begin
          slot_q[s] <= behind;
        end
      end
    end

    `DGS_ASSERT_NEVER(slot_overflow, reading_q && (kept == SlotCountW'(Slots)), clk_i, rst_ni)
    `DGS_ASSERT_NEVER(lane_too_far, (pop_next != '0) && !shift, clk_i, rst_ni)
    `DGS_ASSERT(stored_in_range, stored_q <= CountW'(Depth), clk_i, rst_ni)
    `DGS_ASSERT(held_counts_staged, held_q == (stored_q + CountW'(staged_q)), clk_i, rst_ni)
  end

  `DGS_ASSERT_NEVER(pop_when_empty, (out_pop_i & ~out_valid_o) != '0, clk_i, rst_ni)

endmodule
