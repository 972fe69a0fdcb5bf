// Two-port RAM wrapper, one read and one write port, one-cycle read latency.
`include "dgs_assert.svh"

module dgs_ram_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 256,
    parameter bit Forward = 1'b1,  // clear where no word is read in the clock after its write
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // The macro tiling registers the write and forwards from that register, so
  // a read of the word being written returns the old word here too
  if (Width * Depth > dgs_ram_pkg::RamFlopBits) begin : g_macro
    dgs_ram_macro_1r1w #(
        .Width  (Width),
        .Depth  (Depth),
        .Forward(Forward)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // A read of the address being written returns the old word
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `DGS_ASSERT(waddr_in_range, we_i |-> (int'(waddr_i) < Depth), clk_i, rst_ni)
  `DGS_ASSERT(raddr_in_range, re_i |-> (int'(raddr_i) < Depth), clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(we_known, we_i, clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(re_known, re_i, clk_i, rst_ni)

endmodule
