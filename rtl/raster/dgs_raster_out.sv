// Output buffer: the two chain drains, the even-odd join, tile places and the row read.
`include "dgs_assert.svh"

module dgs_raster_out
  import dgs_pkg::*;
  import dgs_raster_pkg::*;
#(
    parameter int unsigned Lanes = 256
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,         // the shell's flush register
    input  logic                    capture_i,       // a tile ends and takes a place
    input  tile_t                   capture_tile_i,
    input  ctl_t                    ctl_trans_i,     // slot that the rows see at stage StT - 1
    input  ctl_t                    ctl_acc_i,       // slot that the rows see at stage StAcc - 1
    input  fp32_t     [TileDim-1:0] trans_row_i,     // row 0's end of the transmittance chain
    input  acc_pair_t [TileDim-1:0] sum_row_i,       // row 0's end of the sum chain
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
  // Each copy of the read address drives a RAM of eight macros.
  localparam int unsigned TransSlices = 1;
  localparam int unsigned SumSlices = 4;
  localparam int unsigned AddrCopies = TransSlices + SumSlices;

  function automatic logic [SlotW-1:0] next_slot(input logic [SlotW-1:0] slot);
    return (slot == SlotW'(OutTiles - 1)) ? '0 : slot + 1'b1;
  endfunction

  // FLUSH COPIES
  // The places and the read clear a clock after the shell's flush register,
  // with the central slot control. The port's valid is masked meanwhile, so the
  // tile writer, which is flushed in the port's clock, sees no row after it.
  logic [1:0] clear_q;  // places, read state
  logic hide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      clear_q <= {2{flush_i}};
    end
  end

  assign hide = flush_i || clear_q[1];

  // TILE PLACES
  // A place is taken when the controller ends a tile and returned when its
  // last row is read, so every drain below finds its place free.
  logic [CountW-1:0] free_q;
  logic [SlotW-1:0] cap_slot_q;
  tile_t tile_q[OutTiles];
  logic read, read_last;
  logic [AddrCopies-1:0] read_ram;
  logic [AddrCopies-1:0][RamAddrW-1:0] read_addr_q;
  fp32_t [TileDim-1:0] trans_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q     <= CountW'(OutTiles);
      cap_slot_q <= '0;
    end else if (clear_q[0]) begin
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
  logic trans_start, trans_busy, trans_last;
  logic [CountW-1:0] trans_due;
  logic [ SlotW-1:0] trans_slot;

  dgs_raster_drain #(
      .Lanes  (Lanes),
      .Width  (32 * TileDim),
      .Latency(TreeLat + 1),
      .Slices (TransSlices)
  ) u_trans (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .due_i  (capture_i),
      .ctl_i  (ctl_trans_i),
      .start_o(trans_start),
      .shift_o(shift_trans_o),
      .wdata_i(trans_row_i),
      .last_o (trans_last),
      .busy_o (trans_busy),
      .due_o  (trans_due),
      .slot_o (trans_slot),
      .re_i   (read_ram[0+:TransSlices]),
      .raddr_i(read_addr_q[0+:TransSlices]),
      .rdata_o(trans_rdata)
  );

  // SUM DRAIN AND JOIN
  fp32_t [TileDim-1:0][3:0] joined;
  logic [TileDim-1:0][3:0][31:0] sum_rdata;
  logic sum_start, sum_busy, sum_last;
  logic [CountW-1:0] sum_due;
  logic [ SlotW-1:0] sum_slot;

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

  dgs_raster_drain #(
      .Lanes  (Lanes),
      .Width  (128 * TileDim),
      .Latency(TreeLat + 1 + FpAddLat),
      .Slices (SumSlices)
  ) u_sum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .due_i  (trans_start),
      .ctl_i  (ctl_acc_i),
      .start_o(sum_start),
      .shift_o(shift_sum_o),
      .wdata_i(joined),
      .last_o (sum_last),
      .busy_o (sum_busy),
      .due_o  (sum_due),
      .slot_o (sum_slot),
      .re_i   (read_ram[TransSlices+:SumSlices]),
      .raddr_i(read_addr_q[TransSlices+:SumSlices]),
      .rdata_o(sum_rdata)
  );

  // ROW READ
  // The RAM outputs hold between reads and serve as the output register.
  // Each RAM takes a read enable of its own, made from copies of the state
  // that the enable reads, so that its gate sits beside the RAM and the
  // port's ready reaches each gate over part of the band only.
  logic [CountW-1:0] ready_q, ready_d;
  logic [SlotW-1:0] rd_slot_q;
  logic [3:0] rd_row_q;
  logic valid_q, valid_d;
  logic [AddrCopies-1:0] ready_copy_q, valid_copy_q, clear_copy_q;
  tile_t out_tile_q;
  logic [3:0] out_row_q;

  assign read = (ready_q != '0) && (!valid_q || pix_ready_i) && !hide;
  assign read_last = read && (rd_row_q == 4'd15);

  for (genvar c = 0; c < AddrCopies; c++) begin : g_read
    assign read_ram[c] = ready_copy_q[c] && (!valid_copy_q[c] || pix_ready_i) && !hide;
  end

  always_comb begin
    ready_d = ready_q + CountW'(sum_last) - CountW'(read_last);
    valid_d = valid_q;
    if (read) begin
      valid_d = 1'b1;
    end else if (pix_ready_i) begin
      valid_d = 1'b0;
    end
    if (clear_q[1]) begin
      ready_d = '0;
      valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= '0;
      rd_slot_q    <= '0;
      rd_row_q     <= '0;
      valid_q      <= 1'b0;
      ready_copy_q <= '0;
      valid_copy_q <= '0;
    end else begin
      ready_q      <= ready_d;
      valid_q      <= valid_d;
      ready_copy_q <= {AddrCopies{ready_d != '0}};
      valid_copy_q <= {AddrCopies{valid_d}};
      if (clear_q[1]) begin
        rd_slot_q <= '0;
        rd_row_q  <= '0;
      end else begin
        if (read) begin
          rd_row_q <= rd_row_q + 1'b1;
        end
        if (read_last) begin
          rd_slot_q <= next_slot(rd_slot_q);
        end
      end
    end
  end

  // Copies of the place and row, one per RAM, each updated as the counters are,
  // and cleared by a copy of the read state's flush register of its own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_copy_q <= '0;
    end else begin
      clear_copy_q <= {AddrCopies{flush_i}};
    end
  end

  for (genvar c = 0; c < AddrCopies; c++) begin : g_addr
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_addr_q[c] <= '0;
      end else if (clear_copy_q[c]) begin
        read_addr_q[c] <= '0;
      end else if (read_ram[c]) begin
        read_addr_q[c] <= RamAddrW'({
          read_last ? next_slot(rd_slot_q) : rd_slot_q, rd_row_q + 1'b1
        });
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

  assign pix_valid_o = valid_q && !hide;
  // A row in the join adders always belongs to a held place, so free places cover it.
  assign idle_o = (free_q == CountW'(OutTiles)) && !valid_q && !trans_busy && !sum_busy;

  logic unused_drain;
  assign unused_drain = trans_last ^ sum_start;

  // ASSERTIONS
  `DGS_ASSERT(PixHold, (pix_valid_o && !pix_ready_i) |=> (flush_i || (pix_valid_o && $stable(pix_o)
                       )), clk_i, rst_ni)
  `DGS_ASSERT(FlushHidesRows, flush_i |-> !pix_valid_o ##1 !pix_valid_o, clk_i, rst_ni)
  `DGS_ASSERT(
      FlushEmpties,
      flush_i |=> ##1 ((free_q == CountW'(OutTiles)) && (ready_q == '0) && !valid_q && (trans_due == '0) && (sum_due == '0) && !trans_busy && !sum_busy),
      clk_i, rst_ni)
  `DGS_ASSERT_NEVER(CaptureWithoutSpace, capture_i && (free_q == '0), clk_i, rst_ni)
  `DGS_ASSERT(FreeInRange, free_q <= CountW'(OutTiles), clk_i, rst_ni)
  `DGS_ASSERT(TilesAccounted,
              (5'(trans_due) + 5'(sum_due) + 5'(ready_q) + 5'(free_q)) <= 5'(OutTiles), clk_i,
              rst_ni)
  `DGS_ASSERT_NEVER(ReadBeforeWritten, read && (ready_q == '0), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(
      ReadSlotInDrain,
      read && ((sum_busy && (rd_slot_q == sum_slot)) || (trans_busy && (rd_slot_q == trans_slot))),
      clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(PixValidKnown, pix_valid_o, clk_i, rst_ni)
  for (genvar c = 0; c < AddrCopies; c++) begin : g_addr_checks
    `DGS_ASSERT(ReadAddrCopy, read_addr_q[c] == RamAddrW'({rd_slot_q, rd_row_q}), clk_i, rst_ni)
    `DGS_ASSERT(ReadCopy, read_ram[c] == read, clk_i, rst_ni)
    `DGS_ASSERT(ClearCopy, clear_copy_q[c] == clear_q[1], clk_i, rst_ni)
  end

endmodule
