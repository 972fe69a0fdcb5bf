// One output chain drained a row per clock into its tile RAM.
`include "dgs_assert.svh"

module dgs_raster_drain
  import dgs_pkg::*;
  import dgs_raster_pkg::*;
#(
    parameter  int unsigned Lanes    = 256,
    parameter  int unsigned Width    = 32 * TileDim,
    parameter  int unsigned Latency  = 0,                          // clocks from a shift to its row
    parameter  int unsigned Slices   = 1,                          // RAMs side by side
    localparam int unsigned Groups   = TilePixels / Lanes,
    localparam int unsigned SlotW    = $clog2(OutTiles),
    localparam int unsigned CountW   = $clog2(OutTiles + 1),
    localparam int unsigned RamAddrW = $clog2(OutTiles * TileDim)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,  // the shell's flush register
    input logic due_i,  // one more tile will be captured into the chain
    input ctl_t ctl_i,  // slot at the chain's capture stage
    output logic start_o,
    output logic shift_o,
    input logic [Width-1:0] wdata_i,  // row, Latency clocks after its shift
    output logic last_o,  // last row of a tile written
    output logic busy_o,
    output logic [CountW-1:0] due_o,
    output logic [SlotW-1:0] slot_o,  // place being written
    input logic [Slices-1:0] re_i,  // equal copies, one per RAM
    input logic [Slices-1:0][RamAddrW-1:0] raddr_i,  // equal copies, one per RAM
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned PhaseLast = Groups - 1;
  localparam int unsigned GroupBits = $clog2(Groups);  // 0, 1 or 2
  localparam int unsigned SliceW = Width / Slices;

  // Drained row n of a tile is pixel group n mod Groups of lane row n / Groups,
  // which is n rotated right by the group bits
  function automatic logic [3:0] pixel_row(input logic [3:0] n);
    return 4'({n, n} >> GroupBits);
  endfunction

  // FLUSH COPIES
  // Clear a clock after the shell's flush register, with the central slot control
  logic [1:0] clear_q;  // counters, write valid

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      clear_q <= {2{flush_i}};
    end
  end

  // DRAIN CONTROL
  // Markers still in the pipeline after a flush find no tile due and are ignored.
  logic [CountW-1:0] due_q;
  logic busy_q;
  logic [3:0] row_q;
  logic [SlotW-1:0] slot_q;

  assign start_o = ctl_i.marker && ctl_i.capture && (32'(ctl_i.phase) == PhaseLast) &&
      (due_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q  <= '0;
      busy_q <= 1'b0;
      row_q  <= '0;
      slot_q <= '0;
    end else if (clear_q[0]) begin
      due_q  <= '0;
      busy_q <= 1'b0;
      row_q  <= '0;
      slot_q <= '0;
    end else begin
      due_q <= due_q + CountW'(due_i) - CountW'(start_o);
      if (busy_q) begin
        row_q <= row_q + 1'b1;
      end
      if (busy_q && (row_q == 4'd15)) begin
        busy_q <= 1'b0;
        slot_q <= (slot_q == SlotW'(OutTiles - 1)) ? '0 : slot_q + 1'b1;
      end
      if (start_o) begin
        busy_q <= 1'b1;
        row_q  <= '0;
      end
    end
  end

  // The rows' feeds take a copy of the busy flag, so that its register drives
  // them alone. It follows the busy flag rather than itself, which keeps its
  // own hold off its net.
  logic shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= 1'b0;
    end else if (clear_q[0]) begin
      shift_q <= 1'b0;
    end else if (start_o) begin
      shift_q <= 1'b1;
    end else if (busy_q && (row_q == 4'd15)) begin
      shift_q <= 1'b0;
    end else begin
      shift_q <= busy_q;
    end
  end

  assign shift_o = shift_q;
  assign busy_o  = busy_q;
  assign due_o   = due_q;
  assign slot_o  = slot_q;

  // WRITE
  logic write;
  logic [RamAddrW-1:0] write_addr;

  dgs_valid_delay #(
      .Depth(Latency)
  ) u_write_valid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_q[1]),
      .valid_i(busy_q),
      .valid_o(write)
  );

  dgs_delay #(
      .Width(RamAddrW),
      .Depth(Latency)
  ) u_write_addr (
      .clk_i(clk_i),
      .d_i  (RamAddrW'({slot_q, pixel_row(row_q)})),
      .q_o  (write_addr)
  );

  // Pixel row 15 is always drained last.
  assign last_o = write && (write_addr[3:0] == 4'd15);

  // A place is read only after its last row is written, so no read meets a
  // held write and the RAM needs no forward, whose select would take every data bit.
  // The word is split over RAMs of their own, so that the write register and
  // each read address copy of a RAM drive a few macros only.
  for (genvar s = 0; s < Slices; s++) begin : g_slice
    dgs_ram_1r1w #(
        .Width  (SliceW),
        .Depth  (OutTiles * TileDim),
        .Forward(1'b0)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (write),
        .waddr_i(write_addr),
        .wdata_i(wdata_i[s*SliceW+:SliceW]),
        .re_i   (re_i[s]),
        .raddr_i(raddr_i[s]),
        .rdata_o(rdata_o[s*SliceW+:SliceW])
    );
  end

  logic unused_ctl;
  assign unused_ctl = ^ctl_i;

  // ASSERTIONS
  `DGS_ASSERT(ShiftCopy, shift_q == busy_q, clk_i, rst_ni)
  `DGS_ASSERT(SlicesDivide, (Width % Slices) == 0, clk_i, rst_ni)
  for (genvar s = 1; s < Slices; s++) begin : g_addr_checks
    `DGS_ASSERT(ReadAddrCopy, re_i[0] |-> (raddr_i[s] == raddr_i[0]), clk_i, rst_ni)
    `DGS_ASSERT(ReadEnableCopy, re_i[s] == re_i[0], clk_i, rst_ni)
  end
  `DGS_ASSERT(FlushEmpties, flush_i |=> ##1 ((due_q == '0) && !busy_q && !shift_q && !write),
              clk_i, rst_ni)
  `DGS_ASSERT_NEVER(Overrun, start_o && busy_q && (row_q != 4'd15), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(CaptureIntoDrain,
                    ctl_i.marker && ctl_i.capture && (due_q != '0) && busy_q && (row_q != 4'd15),
                    clk_i, rst_ni)
  `DGS_ASSERT_NEVER(DueOverflow, due_i && (due_q == CountW'(OutTiles)), clk_i, rst_ni)

endmodule
