// Single-port RAM wrapper with one-cycle read latency, in flops or macros by size.
`include "dgs_assert.svh"

module dgs_ram_1rw #(
    parameter  int unsigned Width = 64,
    parameter  int unsigned Depth = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // The macro tiling keeps the read word in a register of its own, so the
  // read data holds through a write here too
  if (Width * Depth > dgs_ram_pkg::RamFlopBits) begin : g_macro
    dgs_ram_macro_1rw #(
        .Width(Width),
        .Depth(Depth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

  `DGS_ASSERT(addr_in_range, req_i |-> (int'(addr_i) < Depth), clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(req_known, req_i, clk_i, rst_ni)

endmodule
