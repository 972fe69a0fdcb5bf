// One-read one-write RAM tiled from the platform's register file macros.
`include "dgs_assert.svh"

module dgs_ram_macro_1r1w #(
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

  import dgs_ram_pkg::*;

  // TILING
  localparam int unsigned Macro = pick_regfile(Width, Depth);
  localparam int unsigned MacroW = regfile_width(Macro);
  localparam int unsigned MacroD = regfile_depth(Macro);
  localparam int unsigned MacroAW = $clog2(MacroD);
  localparam int unsigned Pack = pack_words(Width, MacroW);
  localparam int unsigned Columns = tile_columns(Width, Pack, MacroW);
  localparam int unsigned Banks = tile_banks(Depth, Pack, MacroD);
  localparam int unsigned PackW = $clog2(Pack);
  localparam int unsigned SlotW = (Pack > 1) ? PackW : 1;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned ExtW = PackW + MacroAW + BankW;
  localparam int unsigned RowW = Columns * MacroW;

  // WRITE REGISTER
  // Writes reach the macros one clock late and straight from registers. The
  // macros' files do not say what a read of the word being written returns,
  // so a read of the word still held here takes its data from the register.
  // Address and data are taken on every clock, because they count only with
  // we_q, and an enable would put every data bit on the write valid's net.
  logic             we_q;
  logic [AddrW-1:0] waddr_q;
  logic [Width-1:0] wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      we_q <= 1'b0;
    end else begin
      we_q <= we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    waddr_q <= waddr_i;
    wdata_q <= wdata_i;
  end

  // ADDRESS SPLIT
  // Low bits pick the word within a shared row, then the macro row, then the bank
  logic [ExtW-1:0] waddr_ext, raddr_ext;
  logic [MacroAW-1:0] wrow, rrow;
  logic [BankW-1:0] wbank, rbank;
  logic [SlotW-1:0] wslot;

  assign waddr_ext = ExtW'(waddr_q);
  assign raddr_ext = ExtW'(raddr_i);
  assign wrow = MacroAW'(waddr_ext >> PackW);
  assign rrow = MacroAW'(raddr_ext >> PackW);
  assign wbank = (Banks > 1) ? BankW'(waddr_ext >> (PackW + MacroAW)) : '0;
  assign rbank = (Banks > 1) ? BankW'(raddr_ext >> (PackW + MacroAW)) : '0;
  assign wslot = (Pack > 1) ? SlotW'(waddr_ext) : '0;

  // WRITE ROW
  logic [RowW-1:0] wdata_row, wmask_row;

  always_comb begin
    wdata_row = '0;
    wmask_row = '0;
    for (int unsigned slot = 0; slot < Pack; slot++) begin
      wdata_row[slot*Width+:Width] = wdata_q;
      wmask_row[slot*Width+:Width] = {Width{(Pack == 1) || (wslot == SlotW'(slot))}};
    end
  end

  // MACRO ARRAY
  logic [Banks-1:0] bank_we, bank_re;
  logic [RowW-1:0] bank_rdata[Banks];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    assign bank_we[b] = we_q && (wbank == BankW'(b));
    assign bank_re[b] = re_i && (rbank == BankW'(b));

    for (genvar c = 0; c < Columns; c++) begin : g_column
      logic [MacroW-1:0] rdata;

      if (Macro == RegfileD128W64) begin : g_d128w64
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (bank_re[b]),
            .wen_in   (bank_we[b]),
            .raddr_in (rrow),
            .waddr_in (wrow),
            .wdata_in (wdata_row[c*MacroW+:MacroW]),
            .wmask_in (wmask_row[c*MacroW+:MacroW]),
            .rdata_out(rdata)
        );
      end else if (Macro == RegfileD64W64) begin : g_d64w64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (bank_re[b]),
            .wen_in   (bank_we[b]),
            .raddr_in (rrow),
            .waddr_in (wrow),
            .wdata_in (wdata_row[c*MacroW+:MacroW]),
            .wmask_in (wmask_row[c*MacroW+:MacroW]),
            .rdata_out(rdata)
        );
      end else begin : g_d32w46
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (bank_re[b]),
            .wen_in   (bank_we[b]),
            .raddr_in (rrow),
            .waddr_in (wrow),
            .wdata_in (wdata_row[c*MacroW+:MacroW]),
            .wmask_in (wmask_row[c*MacroW+:MacroW]),
            .rdata_out(rdata)
        );
      end

      assign bank_rdata[b][c*MacroW+:MacroW] = rdata;
    end
  end

  // READ SELECT
  // The bank and word of the last read choose the output, which holds with the
  // macros' read data until the next read
  logic [ RowW-1:0] rdata_row;
  logic [Width-1:0] rdata_word;

  if (Banks > 1) begin : g_bank_select
    logic [BankW-1:0] rbank_q;
    logic [ RowW-1:0] bank_pad[2**BankW];

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rbank_q <= rbank;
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

    assign rdata_row = bank_pad[rbank_q];
  end else begin : g_one_bank
    assign rdata_row = bank_rdata[0];
  end

  if (Pack > 1) begin : g_word_select
    logic [PackW-1:0] rslot_q;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rslot_q <= PackW'(raddr_ext);
      end
    end

    assign rdata_word = rdata_row[rslot_q*Width+:Width];
  end else begin : g_whole_row
    assign rdata_word = rdata_row[Width-1:0];

    if (RowW > Width) begin : g_spare_bits
      logic unused_pad;
      assign unused_pad = ^rdata_row[RowW-1:Width];
    end
  end

  // FORWARD
  logic forward;

  assign forward = we_q && (waddr_q == raddr_i);

  if (Forward) begin : g_forward
    logic             forward_q;
    logic [Width-1:0] forward_data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        forward_q <= 1'b0;
      end else if (re_i) begin
        forward_q <= forward;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i && forward) begin
        forward_data_q <= wdata_q;
      end
    end

    assign rdata_o = forward_q ? forward_data_q : rdata_word;
  end else begin : g_no_forward
    assign rdata_o = rdata_word;

    `DGS_ASSERT_NEVER(read_of_held_write, re_i && forward, clk_i, rst_ni)
  end

  `DGS_ASSERT(waddr_in_range, we_i |-> (int'(waddr_i) < Depth), clk_i, rst_ni)
  `DGS_ASSERT(raddr_in_range, re_i |-> (int'(raddr_i) < Depth), clk_i, rst_ni)
  `DGS_ASSERT(one_bank_written, $onehot0(bank_we), clk_i, rst_ni)
  `DGS_ASSERT(one_bank_read, $onehot0(bank_re), clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(we_known, we_i, clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(re_known, re_i, clk_i, rst_ni)

endmodule
