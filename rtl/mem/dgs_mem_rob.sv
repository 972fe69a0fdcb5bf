// One client's share of the read reorder buffer, drained in request order.
`include "dgs_assert.svh"

module dgs_mem_rob
  import dgs_pkg::*;
#(
    parameter int unsigned Beats = 160,
    localparam int unsigned SlotW = $clog2(Beats),
    localparam int unsigned FreeW = $clog2(Beats + 1),
    localparam int unsigned BurstBeatsW = 5
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // reservation
    input  logic                       reserve_i,
    input  logic     [BurstBeatsW-1:0] reserve_beats_i,
    output logic     [      SlotW-1:0] alloc_slot_o,
    output logic     [      FreeW-1:0] free_o,
    // fill from the R channel
    input  logic                       fill_i,
    input  logic     [      SlotW-1:0] fill_slot_i,
    input  rd_beat_t                   fill_beat_i,
    // client side
    output logic                       rd_valid_o,
    input  logic                       rd_ready_i,
    output rd_beat_t                   rd_beat_o,
    output logic                       empty_o
);

  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  logic [SlotW-1:0] alloc_d, alloc_q, head_d, head_q;
  logic [FreeW-1:0] free_d, free_q;
  logic [Beats-1:0] filled_d, filled_q;
  logic drain;
  logic in_flight_q;
  logic out_pop;
  logic [OutCountW-1:0] out_count;
  rd_beat_t ram_beat;
  logic out_room;

  // RESERVATION AND DRAIN POINTERS
  always_comb begin
    int unsigned alloc_next;
    alloc_next = int'(alloc_q) + int'(reserve_beats_i);
    if (alloc_next >= Beats) begin
      alloc_next = alloc_next - Beats;
    end
    alloc_d  = alloc_q;
    head_d   = head_q;
    free_d   = free_q;
    filled_d = filled_q;
    if (reserve_i) begin
      alloc_d = SlotW'(alloc_next);
      free_d  = free_d - FreeW'(reserve_beats_i);
    end
    if (drain) begin
      head_d = (head_q == SlotW'(Beats - 1)) ? '0 : head_q + 1'b1;
      free_d = free_d + 1'b1;
      filled_d[head_q] = 1'b0;
    end
    if (fill_i) begin
      filled_d[fill_slot_i] = 1'b1;
    end
  end

  // Read the RAM only with room for the word in the output FIFO, counting a pop this cycle
  assign out_pop = rd_valid_o && rd_ready_i;
  // Padded to a power of two so that the head index never runs past the end
  logic [2**SlotW-1:0] filled_padded;
  assign filled_padded = (2 ** SlotW)'(filled_q);

  assign drain = filled_padded[head_q] &&
      ((int'(out_count) + int'(in_flight_q)) < (OutDepth + int'(out_pop)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= '0;
      head_q <= '0;
      free_q <= FreeW'(Beats);
      filled_q <= '0;
      in_flight_q <= 1'b0;
    end else begin
      alloc_q <= alloc_d;
      head_q <= head_d;
      free_q <= free_d;
      filled_q <= filled_d;
      in_flight_q <= drain;
    end
  end

  assign alloc_slot_o = alloc_q;
  assign free_o = free_q;

  // BEAT STORAGE
  // The status bits sit in an array of their own, so that the data RAM is
  // exactly 512 bits wide and fills whole register files.
  typedef struct packed {
    logic last;
    logic err;
  } beat_status_t;

  beat_status_t fill_status, ram_status;

  assign fill_status = '{last: fill_beat_i.last, err: fill_beat_i.err};

  dgs_ram_1r1w #(
      .Width(AxiDataW),
      .Depth(Beats)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (fill_i),
      .waddr_i(fill_slot_i),
      .wdata_i(fill_beat_i.data),
      .re_i   (drain),
      .raddr_i(head_q),
      .rdata_o(ram_beat.data)
  );

  dgs_ram_1r1w #(
      .Width($bits(beat_status_t)),
      .Depth(Beats)
  ) u_status_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (fill_i),
      .waddr_i(fill_slot_i),
      .wdata_i(fill_status),
      .re_i   (drain),
      .raddr_i(head_q),
      .rdata_o(ram_status)
  );

  assign ram_beat.last = ram_status.last;
  assign ram_beat.err  = ram_status.err;

  // OUTPUT FIFO
  dgs_fifo #(
      .Width($bits(rd_beat_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (in_flight_q),
      .in_ready_o (out_room),
      .in_data_i  (ram_beat),
      .out_valid_o(rd_valid_o),
      .out_ready_i(rd_ready_i),
      .out_data_o (rd_beat_o),
      .count_o    (out_count)
  );

  assign empty_o = (free_q == FreeW'(Beats)) && !in_flight_q && (out_count == '0);

  `DGS_ASSERT(reserve_fits, reserve_i |-> (free_q >= FreeW'(reserve_beats_i)), clk_i, rst_ni)
  `DGS_ASSERT(reserve_beats_legal,
              reserve_i |-> (reserve_beats_i inside {5'd1, 5'd2, 5'd4, 5'd8, 5'd16}), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(fill_twice, fill_i && filled_q[fill_slot_i], clk_i, rst_ni)
  `DGS_ASSERT(fill_slot_in_range, fill_i |-> (int'(fill_slot_i) < Beats), clk_i, rst_ni)
  `DGS_ASSERT(out_fifo_room, in_flight_q |-> out_room, clk_i, rst_ni)
  `DGS_ASSERT(free_in_range, free_q <= FreeW'(Beats), clk_i, rst_ni)
  `DGS_ASSERT_HANDSHAKE(client_beat, rd_valid_o, rd_ready_i, rd_beat_o, clk_i, rst_ni)

endmodule
