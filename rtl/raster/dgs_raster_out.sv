// Output buffer: lane shift chains drained into tile RAMs, even and odd sums joined, rows to the writer.
`include "dgs_assert.svh"

module dgs_raster_out
  import dgs_pkg::*;
  import dgs_raster_pkg::*;
#(
    parameter  int unsigned Lanes  = 256,
    localparam int unsigned Groups = TilePixels / Lanes
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    input  logic                    capture_i,       // a tile ends and takes a place
    input  tile_t                   capture_tile_i,
    input  ctl_t                    ctl_trans_i,     // slot at stage StT
    input  ctl_t                    ctl_acc_i,       // slot at stage StAcc
    input  fp32_t     [TileDim-1:0] trans_row_i,     // bottom row of the transmittance chain
    input  acc_pair_t [TileDim-1:0] sum_row_i,       // bottom row of the sum chain
    output logic                    shift_trans_o,
    output logic                    shift_sum_o,
    output logic                    space_o,         // a tile place is free
    output logic                    idle_o,
    output logic                    pix_valid_o,
    input  logic                    pix_ready_i,
    output pix_row_t                pix_o
);

  localparam int unsigned SlotW = $clog2(OutTiles);
  localparam int unsigned CountW = $clog2(OutTiles + 1);
  localparam int unsigned Depth = OutTiles * TileDim;
  localparam int unsigned RamAddrW = $clog2(Depth);
  localparam int unsigned PhaseLast = Groups - 1;

  function automatic logic [SlotW-1:0] next_slot(input logic [SlotW-1:0] slot);
    return (slot == SlotW'(OutTiles - 1)) ? '0 : slot + 1'b1;
  endfunction

  // TILE PLACES
  // A place is taken when the controller ends a tile and returned when its
  // last row is read, so every drain below finds its place free.
  logic [CountW-1:0] free_q;
  logic [SlotW-1:0] cap_slot_q;
  tile_t tile_q[OutTiles];
  logic read, read_last;
  logic  [RamAddrW-1:0] read_addr;
  fp32_t [ TileDim-1:0] trans_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q     <= CountW'(OutTiles);
      cap_slot_q <= '0;
    end else if (flush_i) begin
      free_q     <= CountW'(OutTiles);
      cap_slot_q <= '0;
    end else begin
      free_q <= free_q - CountW'(capture_i) + CountW'(read_last);
      if (capture_i) begin
        cap_slot_q <= next_slot(cap_slot_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      tile_q[cap_slot_q] <= capture_tile_i;
    end
  end

  assign space_o = free_q != '0;

  // TRANSMITTANCE DRAIN
  // Markers still in the pipeline after a flush find no tile due and are ignored.
  logic [CountW-1:0] trans_due_q, sum_due_q;
  logic trans_start, trans_busy_q;
  logic [3:0] trans_row_q;
  logic [SlotW-1:0] trans_slot_q;

  assign trans_start = ctl_trans_i.marker && ctl_trans_i.capture &&
      (32'(ctl_trans_i.phase) == PhaseLast) && (trans_due_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trans_due_q  <= '0;
      trans_busy_q <= 1'b0;
      trans_row_q  <= '0;
      trans_slot_q <= '0;
    end else if (flush_i) begin
      trans_due_q  <= '0;
      trans_busy_q <= 1'b0;
      trans_row_q  <= '0;
      trans_slot_q <= '0;
    end else begin
      trans_due_q <= trans_due_q + CountW'(capture_i) - CountW'(trans_start);
      if (trans_busy_q) begin
        trans_row_q <= trans_row_q + 1'b1;
      end
      if (trans_busy_q && (trans_row_q == 4'd15)) begin
        trans_busy_q <= 1'b0;
        trans_slot_q <= next_slot(trans_slot_q);
      end
      if (trans_start) begin
        trans_busy_q <= 1'b1;
        trans_row_q  <= '0;
      end
    end
  end

  assign shift_trans_o = trans_busy_q;

  dgs_ram_1r1w #(
      .Width(32 * TileDim),
      .Depth(Depth)
  ) u_trans_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (trans_busy_q),
      .waddr_i(RamAddrW'({trans_slot_q, trans_row_q})),
      .wdata_i(trans_row_i),
      .re_i   (read),
      .raddr_i(read_addr),
      .rdata_o(trans_rdata)
  );

  // SUM DRAIN AND JOIN
  logic sum_start, sum_busy_q;
  logic [3:0] sum_row_q;
  logic [SlotW-1:0] sum_slot_q;

  assign sum_start = ctl_acc_i.marker && ctl_acc_i.capture &&
      (32'(ctl_acc_i.phase) == PhaseLast) && (sum_due_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_due_q  <= '0;
      sum_busy_q <= 1'b0;
      sum_row_q  <= '0;
      sum_slot_q <= '0;
    end else if (flush_i) begin
      sum_due_q  <= '0;
      sum_busy_q <= 1'b0;
      sum_row_q  <= '0;
      sum_slot_q <= '0;
    end else begin
      sum_due_q <= sum_due_q + CountW'(trans_start) - CountW'(sum_start);
      if (sum_busy_q) begin
        sum_row_q <= sum_row_q + 1'b1;
      end
      if (sum_busy_q && (sum_row_q == 4'd15)) begin
        sum_busy_q <= 1'b0;
        sum_slot_q <= next_slot(sum_slot_q);
      end
      if (sum_start) begin
        sum_busy_q <= 1'b1;
        sum_row_q  <= '0;
      end
    end
  end

  assign shift_sum_o = sum_busy_q;

  fp32_t [TileDim-1:0][3:0] joined;

  for (genvar c = 0; c < TileDim; c++) begin : g_col
    for (genvar ch = 0; ch < 4; ch++) begin : g_ch
      dgs_fp32_add u_join (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (sum_row_i[c].even[ch]),
          .b_i   (sum_row_i[c].odd[ch]),
          .y_o   (joined[c][ch])
      );
    end
  end

  logic [FpAddLat-1:0] join_valid_q;
  logic [RamAddrW-1:0] join_addr;
  logic join_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_valid_q <= '0;
    end else if (flush_i) begin
      join_valid_q <= '0;
    end else begin
      join_valid_q <= {join_valid_q[FpAddLat-2:0], sum_busy_q};
    end
  end

  dgs_delay #(
      .Width(RamAddrW),
      .Depth(FpAddLat)
  ) u_join_addr (
      .clk_i(clk_i),
      .d_i  (RamAddrW'({sum_slot_q, sum_row_q})),
      .q_o  (join_addr)
  );

  assign join_last = join_valid_q[FpAddLat-1] && (join_addr[3:0] == 4'd15);

  logic [TileDim-1:0][3:0][31:0] sum_rdata;

  dgs_ram_1r1w #(
      .Width(128 * TileDim),
      .Depth(Depth)
  ) u_sum_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (join_valid_q[FpAddLat-1]),
      .waddr_i(join_addr),
      .wdata_i(joined),
      .re_i   (read),
      .raddr_i(read_addr),
      .rdata_o(sum_rdata)
  );

  // ROW READ
  // The RAM outputs hold between reads and serve as the output register.
  logic [CountW-1:0] ready_q;
  logic [SlotW-1:0] rd_slot_q;
  logic [3:0] rd_row_q;
  logic valid_q;
  tile_t out_tile_q;
  logic [3:0] out_row_q;

  assign read = (ready_q != '0) && (!valid_q || pix_ready_i) && !flush_i;
  assign read_addr = RamAddrW'({rd_slot_q, rd_row_q});
  assign read_last = read && (rd_row_q == 4'd15);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= '0;
      rd_slot_q <= '0;
      rd_row_q  <= '0;
      valid_q   <= 1'b0;
    end else if (flush_i) begin
      ready_q   <= '0;
      rd_slot_q <= '0;
      rd_row_q  <= '0;
      valid_q   <= 1'b0;
    end else begin
      ready_q <= ready_q + CountW'(join_last) - CountW'(read_last);
      if (read) begin
        rd_row_q <= rd_row_q + 1'b1;
        valid_q  <= 1'b1;
      end else if (pix_ready_i) begin
        valid_q <= 1'b0;
      end
      if (read_last) begin
        rd_slot_q <= next_slot(rd_slot_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      out_tile_q <= tile_q[rd_slot_q];
      out_row_q  <= rd_row_q;
    end
  end

  always_comb begin
    pix_o.tile = out_tile_q;
    pix_o.row  = out_row_q;
    for (int unsigned c = 0; c < TileDim; c++) begin
      pix_o.pix[c].red       = sum_rdata[c][0];
      pix_o.pix[c].green     = sum_rdata[c][1];
      pix_o.pix[c].blue      = sum_rdata[c][2];
      pix_o.pix[c].depth_sum = sum_rdata[c][3];
      pix_o.pix[c].trans     = trans_rdata[c];
    end
  end

  assign pix_valid_o = valid_q;
  assign idle_o = (free_q == CountW'(OutTiles)) && !valid_q && !trans_busy_q && !sum_busy_q &&
      (join_valid_q == '0);

  logic unused_ctl;
  assign unused_ctl = ^{ctl_trans_i, ctl_acc_i};

  // ASSERTIONS
  `DGS_ASSERT(PixHold,
              (pix_valid_o && !pix_ready_i && !flush_i) |=> (flush_i || (pix_valid_o && $stable
              (pix_o))), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(CaptureWithoutSpace, capture_i && (free_q == '0), clk_i, rst_ni)
  `DGS_ASSERT(FreeInRange, free_q <= CountW'(OutTiles), clk_i, rst_ni)
  `DGS_ASSERT(TilesAccounted,
              (5'(trans_due_q) + 5'(sum_due_q) + 5'(ready_q) + 5'(free_q)) <= 5'(OutTiles), clk_i,
              rst_ni)
  `DGS_ASSERT_NEVER(TransOverrun, trans_start && trans_busy_q && (trans_row_q != 4'd15), clk_i,
                    rst_ni)
  `DGS_ASSERT_NEVER(SumOverrun, sum_start && sum_busy_q && (sum_row_q != 4'd15), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(
      CaptureIntoTransDrain,
      ctl_trans_i.marker && ctl_trans_i.capture && (trans_due_q != '0) && trans_busy_q && (trans_row_q != 4'd15),
      clk_i, rst_ni)
  `DGS_ASSERT_NEVER(
      CaptureIntoSumDrain,
      ctl_acc_i.marker && ctl_acc_i.capture && (sum_due_q != '0) && sum_busy_q && (sum_row_q != 4'd15),
      clk_i, rst_ni)
  `DGS_ASSERT_NEVER(ReadBeforeWritten, read && (ready_q == '0), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(
      ReadSlotInDrain,
      read && ((sum_busy_q && (rd_slot_q == sum_slot_q)) || (trans_busy_q && (rd_slot_q == trans_slot_q))),
      clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(PixValidKnown, pix_valid_o, clk_i, rst_ni)

endmodule
