// Random traffic on one RAM wrapper against a plain array model.
/* verilator lint_off BLKSEQ */
module tb_ram_check #(
    parameter bit          SinglePort = 1'b0,
    parameter int unsigned Width      = 64,
    parameter int unsigned Depth      = 256,
    parameter int unsigned Cycles     = 4000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o,
    output int   checked_o
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned TailWords = (Depth > 64) ? 64 : Depth;

  logic req, we, re;
  logic [AddrW-1:0] addr, waddr, raddr, last_write;
  logic [Width-1:0] wdata, rdata;

  // DESIGN
  if (SinglePort) begin : g_1rw
    dgs_ram_1rw #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end else begin : g_1r1w
    dgs_ram_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );
  end

  // STIMULUS
  // Addresses are uniform, at the top of the array (the partly used last
  // bank), equal to the other port's address or to the last write's
  function automatic logic [AddrW-1:0] pick_addr(logic [AddrW-1:0] other,
                                                 logic [AddrW-1:0] last_write);
    int unsigned choice = $urandom % 8;
    if (choice == 0) return other;
    if (choice == 1) return AddrW'(Depth - 1 - ($urandom % TailWords));
    if (choice == 2) return last_write;
    return AddrW'($urandom % Depth);
  endfunction

  // Filled in whole words and cut to the width, because a part select past the
  // top bit leaves stray bits above it in Verilator
  localparam int unsigned WordBits = ((Width + 31) / 32) * 32;

  function automatic logic [Width-1:0] pick_data();
    logic [WordBits-1:0] data;
    for (int unsigned bit_idx = 0; bit_idx < Width; bit_idx += 32) begin
      data[bit_idx+:32] = $urandom;
    end
    return data[Width-1:0];
  endfunction

  // MODEL
  logic [Width-1:0] model[Depth];
  logic [Width-1:0] expect_rdata;
  bit read_seen;
  int errors, checked;

  initial begin
    done_o = 1'b0;
    errors = 0;
    checked = 0;
    read_seen = 1'b0;
    req = 1'b0;
    we = 1'b0;
    re = 1'b0;
    addr = '0;
    waddr = '0;
    raddr = '0;
    last_write = '0;
    wdata = '0;
    @(posedge rst_ni);
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      if (read_seen && !$isunknown(expect_rdata)) begin
        checked++;
        if (rdata !== expect_rdata) begin
          errors++;
          if (errors <= 5) begin
            $display("%m: %0d x %0d, cycle %0d: read data differs from the model", Width, Depth,
                     cycle);
          end
        end
      end

      we = ($urandom % 2) == 0;
      wdata = pick_data();
      if (SinglePort) begin
        req  = ($urandom % 5) != 0;
        addr = pick_addr(addr, last_write);
      end else begin
        re = ($urandom % 5) < 3;
        waddr = pick_addr(raddr, last_write);
        raddr = pick_addr(waddr, last_write);
      end

      @(posedge clk_i);
      if (SinglePort) begin
        if (req && we) begin
          model[addr] = wdata;
          last_write  = addr;
        end else if (req) begin
          expect_rdata = model[addr];
          read_seen = 1'b1;
        end
      end else begin
        if (re) begin
          expect_rdata = model[raddr];
          read_seen = 1'b1;
        end
        if (we) begin
          model[waddr] = wdata;
          last_write   = waddr;
        end
      end
    end
    @(negedge clk_i);
    req = 1'b0;
    we = 1'b0;
    re = 1'b0;
    done_o = 1'b1;
  end

  assign errors_o  = errors;
  assign checked_o = checked;

endmodule
