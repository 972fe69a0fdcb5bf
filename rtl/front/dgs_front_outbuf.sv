// Output buffer of a non-stalling pipeline: a RAM queue with a small head FIFO.
`include "dgs_assert.svh"

module dgs_front_outbuf #(
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Depth  = 64,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    // pipeline side, never refused while the credit rule holds
    input  logic              push_i,
    input  logic [ Width-1:0] push_data_i,
    // stream side
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned HeadDepth = 4;
  localparam int unsigned HeadCountW = $clog2(HeadDepth + 1);

  // RAM QUEUE
  // A few bits past a whole number of register file columns go to a flop array
  // beside the main RAM, to avoid a column of macros that is nearly empty.
  localparam int unsigned ColumnW = dgs_ram_pkg::regfile_width(dgs_ram_pkg::RegfileD128W64);
  localparam int unsigned SideMaxW = 8;
  localparam int unsigned SideW = ((Width > ColumnW) && ((Width % ColumnW) <= SideMaxW)) ?
      (Width % ColumnW) : 0;
  localparam int unsigned MainW = Width - SideW;

  logic [AddrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [CountW-1:0] ram_count_q;
  logic read_issue;
  logic read_pending_q;
  logic [Width-1:0] ram_rdata;

  dgs_ram_1r1w #(
      .Width(MainW),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i[Width-1:SideW]),
      .re_i   (read_issue),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata[Width-1:SideW])
  );

  if (SideW > 0) begin : g_side
    dgs_ram_1r1w #(
        .Width(SideW),
        .Depth(Depth)
    ) u_side_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (push_i),
        .waddr_i(wr_ptr_q),
        .wdata_i(push_data_i[SideW-1:0]),
        .re_i   (read_issue),
        .raddr_i(rd_ptr_q),
        .rdata_o(ram_rdata[SideW-1:0])
    );
  end

  // HEAD FIFO
  logic head_ready;
  logic [HeadCountW-1:0] head_count;
  logic pop;

  // Reads are issued only while the head has room for every read in flight.
  assign read_issue = (ram_count_q != '0) &&
      ((head_count + HeadCountW'(read_pending_q)) < HeadCountW'(HeadDepth - 1)) && !flush_i;

  dgs_fifo #(
      .Width(Width),
      .Depth(HeadDepth)
  ) u_head (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (read_pending_q),
      .in_ready_o (head_ready),
      .in_data_i  (ram_rdata),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (head_count)
  );

  assign pop = out_valid_o && out_ready_i;

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_q + AddrW'(push_i);
      rd_ptr_q <= rd_ptr_q + AddrW'(read_issue);
      ram_count_q <= ram_count_q + CountW'(push_i) - CountW'(read_issue);
      read_pending_q <= read_issue;
    end
  end

  // OCCUPANCY
  logic [CountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountW'(push_i) - CountW'(pop);
    end
  end

  assign count_o = count_q;

  // ASSERTIONS
  `DGS_ASSERT(DepthPowerOfTwo, Depth == (1 << AddrW), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(Overflow, push_i && !flush_i && (ram_count_q == CountW'(Depth)), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(HeadOverflow, read_pending_q && !head_ready && !flush_i, clk_i, rst_ni)
  `DGS_ASSERT(CountInRange, count_q <= CountW'(Depth + HeadDepth), clk_i, rst_ni)
  `DGS_ASSERT_HANDSHAKE_STOP(OutStream, out_valid_o, out_ready_i, out_data_o, flush_i, clk_i, rst_ni)

endmodule
