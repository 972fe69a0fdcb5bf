// Single-port RAM tiled from the platform's single-port RAM macros.
`include "dgs_assert.svh"

module dgs_ram_macro_1rw #(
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

  import dgs_ram_pkg::*;

  // TILING
  // The macros have no write mask, so words are never packed into one row
  localparam int unsigned Macro = pick_sram(Width, Depth);
  localparam int unsigned MacroW = sram_width(Macro);
  localparam int unsigned MacroD = sram_depth(Macro);
  localparam int unsigned MacroAW = $clog2(MacroD);
  localparam int unsigned Columns = tile_columns(Width, 1, MacroW);
  localparam int unsigned Banks = tile_banks(Depth, 1, MacroD);
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned ExtW = MacroAW + BankW;
  localparam int unsigned RowW = Columns * MacroW;

  // ADDRESS SPLIT
  logic [ExtW-1:0] addr_ext;
  logic [MacroAW-1:0] row;
  logic [BankW-1:0] bank;
  logic [RowW-1:0] wdata_row;

  assign addr_ext = ExtW'(addr_i);
  assign row = MacroAW'(addr_ext);
  assign bank = (Banks > 1) ? BankW'(addr_ext >> MacroAW) : '0;
  assign wdata_row = RowW'(wdata_i);

  // MACRO ARRAY
  logic [Banks-1:0] bank_ce;
  logic [ RowW-1:0] bank_rdata[Banks];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    assign bank_ce[b] = req_i && (bank == BankW'(b));

    for (genvar c = 0; c < Columns; c++) begin : g_column
      logic [MacroW-1:0] rdata;

      if (Macro == SramD256W256) begin : g_d256w256
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (bank_ce[b]),
            .we_in  (we_i),
            .addr_in(row),
            .wd_in  (wdata_row[c*MacroW+:MacroW]),
            .rd_out (rdata)
        );
      end else if (Macro == SramD64W256) begin : g_d64w256
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (bank_ce[b]),
            .we_in  (we_i),
            .addr_in(row),
            .wd_in  (wdata_row[c*MacroW+:MacroW]),
            .rd_out (rdata)
        );
      end else if (Macro == SramD128W64) begin : g_d128w64
        fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (bank_ce[b]),
            .we_in  (we_i),
            .addr_in(row),
            .wd_in  (wdata_row[c*MacroW+:MacroW]),
            .rd_out (rdata)
        );
      end else begin : g_d2048w39
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (bank_ce[b]),
            .we_in  (we_i),
            .addr_in(row),
            .wd_in  (wdata_row[c*MacroW+:MacroW]),
            .rd_out (rdata)
        );
      end

      assign bank_rdata[b][c*MacroW+:MacroW] = rdata;
    end
  end

  // READ SELECT
  logic [RowW-1:0] rdata_row;

  if (Banks > 1) begin : g_bank_select
    logic [BankW-1:0] bank_q;
    logic [ RowW-1:0] bank_pad[2**BankW];

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        bank_q <= bank;
      end
    end

    // Bank numbers past the last bank read zeros and are never addressed
    for (genvar b = 0; b < 2 ** BankW; b++) begin : g_pad
      if (b < Banks) begin : g_used
        assign bank_pad[b] = bank_rdata[b];
      end else begin : g_unused
        assign bank_pad[b] = '0;
      end
    end

    assign rdata_row = bank_pad[bank_q];
  end else begin : g_one_bank
    assign rdata_row = bank_rdata[0];
  end

  if (RowW > Width) begin : g_spare_bits
    logic unused_pad;
    assign unused_pad = ^rdata_row[RowW-1:Width];
  end

  // READ HOLD
  // The macros' files do not say what the read data does during a write, so
  // the word is taken in the clock after its read and kept here until the next.
  logic             read_q;
  logic [Width-1:0] hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= req_i && !we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      hold_q <= rdata_row[Width-1:0];
    end
  end

  assign rdata_o = read_q ? rdata_row[Width-1:0] : hold_q;

  `DGS_ASSERT(addr_in_range, req_i |-> (int'(addr_i) < Depth), clk_i, rst_ni)
  `DGS_ASSERT(one_bank_enabled, $onehot0(bank_ce), clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(req_known, req_i, clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(we_known, req_i && we_i, clk_i, rst_ni)

endmodule
