// One half of the splat queue, a RAM FIFO with a prefetched head.
`include "dgs_assert.svh"

module dgs_splat_queue #(
    parameter  int unsigned Width  = 64,
    parameter  int unsigned Depth  = 256,
    localparam int unsigned PtrW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  localparam int unsigned HeadDepth = 4;

  logic [PtrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [CountW-1:0] stored_q;
  logic push, read, read_pending_q;
  logic [2:0] head_count;
  logic head_ready_unused;

  assign in_ready_o = (stored_q != CountW'(Depth));
  assign push = in_valid_i && in_ready_o && !flush_i;
  assign read = (stored_q != '0) && ((32'(head_count) + 32'(read_pending_q)) < HeadDepth) &&
      !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read;
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + CountW'(push) - CountW'(read);
    end
  end

  logic [Width-1:0] ram_data;

  dgs_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push),
      .waddr_i(wr_ptr_q),
      .wdata_i(in_data_i),
      .re_i   (read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_data)
  );

  // HEAD ENTRIES
  dgs_fifo #(
      .Width(Width),
      .Depth(HeadDepth)
  ) u_head (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (read_pending_q),
      .in_ready_o (head_ready_unused),
      .in_data_i  (ram_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (head_count)
  );

  `DGS_ASSERT_NEVER(head_overflow, read_pending_q && (head_count == 3'(HeadDepth)), clk_i, rst_ni)

endmodule
