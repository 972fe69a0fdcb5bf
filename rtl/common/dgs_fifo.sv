// Flop-based valid/ready FIFO with occupancy count.
`include "dgs_assert.svh"

module dgs_fifo #(
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ Width-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned Slots = 2 ** PtrW;

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] rd_ptr_d, rd_ptr_q, wr_ptr_d, wr_ptr_q;
  logic [CountW-1:0] count_d, count_q;
  logic push, pop;

  assign in_ready_o = (count_q != CountW'(Depth));
  assign out_valid_o = (count_q != '0);
  assign count_o = count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Entry read at a pointer value. A value past the last entry drops each bit
  // that leads only to missing entries.
  function automatic int unsigned slot_entry(int unsigned slot);
    int unsigned entry;
    entry = 0;
    for (int bit_index = int'(PtrW) - 1; bit_index >= 0; bit_index--) begin
      if (((slot >> bit_index) & 1) != 0 && (entry + (1 << bit_index)) < Depth) begin
        entry += 1 << bit_index;
      end
    end
    return entry;
  endfunction

  // READ
  // At a depth that is not a power of two, the pointer values past the last
  // entry read copies of entries. No pointer takes them, and the copies leave
  // the read mux as small as it is without them while the read is never x.
  if (Slots == Depth) begin : g_read_direct
    assign out_data_o = mem_q[rd_ptr_q];
  end else begin : g_read_folded
    logic [Width-1:0] read_slot[Slots];

    for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
      localparam int unsigned Entry = slot_entry(slot);
      assign read_slot[slot] = mem_q[Entry];
    end

    assign out_data_o = read_slot[rd_ptr_q];

    `DGS_ASSERT(pointers_in_range, (rd_ptr_q < PtrW'(Depth)) && (wr_ptr_q < PtrW'(Depth)), clk_i,
                rst_ni)
  end

  // POINTERS
  always_comb begin
    rd_ptr_d = rd_ptr_q;
    wr_ptr_d = wr_ptr_q;
    count_d  = count_q;
    if (push) begin
      wr_ptr_d = (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
    end
    if (pop) begin
      rd_ptr_d = (rd_ptr_q == PtrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
    if (flush_i) begin
      rd_ptr_d = '0;
      wr_ptr_d = '0;
      count_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      wr_ptr_q <= wr_ptr_d;
      count_q  <= count_d;
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // At a depth of 2^n - 1 the count cannot pass the depth, and the check would be constant
  if (((1 << CountW) - 1) > Depth) begin : g_count_range
    `DGS_ASSERT(count_in_range, count_q <= CountW'(Depth), clk_i, rst_ni)
  end
  `DGS_ASSERT_NEVER(push_when_full, in_valid_i && (count_q == CountW'(Depth)) && push, clk_i,
                    rst_ni)
  `DGS_ASSERT_NEVER(pop_when_empty, out_ready_i && pop && (count_q == '0), clk_i, rst_ni)
  `DGS_ASSERT(out_hold,
              (out_valid_o && !out_ready_i && !flush_i) |=> (flush_i || (out_valid_o && $stable
              (out_data_o))), clk_i, rst_ni)

endmodule
