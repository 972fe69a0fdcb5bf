module mem_rob_formal
  import dgs_pkg::*;
#(
    parameter  int unsigned Beats = 4,
    localparam int unsigned SlotW = $clog2(Beats),
    localparam int unsigned FreeW = $clog2(Beats + 1),
    localparam int unsigned SeqW  = 6
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             reserve_i,
    input logic [      2:0] reserve_log_i,  // burst of 2^n beats
    input logic             fill_i,
    input logic [SlotW-1:0] fill_slot_i,
    input logic             fill_last_i,
    input logic             fill_err_i,
    input logic             rd_ready_i
);

  logic [SlotW-1:0] alloc_slot;
  logic [FreeW-1:0] free;
  logic [4:0] reserve_beats;
  rd_beat_t fill_beat, rd_beat;
  logic rd_valid, empty;

  dgs_mem_rob #(
      .Beats(Beats)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reserve_i      (reserve_i),
      .reserve_beats_i(reserve_beats),
      .alloc_slot_o   (alloc_slot),
      .free_o         (free),
      .fill_i         (fill_i),
      .fill_slot_i    (fill_slot_i),
      .fill_beat_i    (fill_beat),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready_i),
      .rd_beat_o      (rd_beat),
      .empty_o        (empty)
  );

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assign reserve_beats = 5'(1) << reserve_log_i;

  // SLOT MODEL, reserved slots carry their beat's place in request order
  logic [Beats-1:0] reserved_q, filled_q;
  logic [Beats-1:0][SeqW-1:0] seq_q;
  logic [SeqW-1:0] next_seq_q, expect_q;

  // Reservations follow the port's rule, fills go to reserved slots once each
  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (reserve_log_i <= 3'(SlotW));
    if (reserve_i) assume (rst_ni && (int'(reserve_beats) <= int'(free)));
    if (fill_i) begin
      assume (rst_ni && (int'(fill_slot_i) < Beats));
      assume (reserved_q[fill_slot_i] && !filled_q[fill_slot_i]);
    end
  end

  always_comb begin
    fill_beat.data = AxiDataW'(seq_q[fill_slot_i]);
    fill_beat.last = fill_last_i;
    fill_beat.err  = fill_err_i;
  end

  logic drain_slot_ok, reserve_slots_ok;

  always_comb begin
    reserve_slots_ok = 1'b1;
    for (int k = 0; k < Beats; k++) begin
      if (k < int'(reserve_beats) && reserved_q[alloc_slot+SlotW'(k)]) reserve_slots_ok = 1'b0;
    end
    drain_slot_ok = reserved_q[dut.head_q] && filled_q[dut.head_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      filled_q   <= '0;
      next_seq_q <= '0;
      expect_q   <= '0;
    end else begin
      if (dut.drain) begin
        reserved_q[dut.head_q] <= 1'b0;
        filled_q[dut.head_q]   <= 1'b0;
      end
      if (fill_i) begin
        filled_q[fill_slot_i] <= 1'b1;
      end
      if (reserve_i) begin
        for (int k = 0; k < Beats; k++) begin
          if (k < int'(reserve_beats)) begin
            reserved_q[alloc_slot+SlotW'(k)] <= 1'b1;
            seq_q[alloc_slot+SlotW'(k)] <= next_seq_q + SeqW'(k);
          end
        end
        next_seq_q <= next_seq_q + SeqW'(reserve_beats);
      end
      if (rd_valid && rd_ready_i) begin
        expect_q <= expect_q + 1'b1;
      end
    end
  end

  // PROPERTIES
  // Beats is a power of two here, so slot arithmetic wraps by itself
  // A reserved slot is taken again only after its beat has left, a slot is read only once it
  // is filled, and the client gets the beats in request order.
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      if (reserve_i) assert (reserve_slots_ok);
      if (dut.drain) assert (drain_slot_ok);
      if (rd_valid) assert (rd_beat.data[SeqW-1:0] == expect_q);
      assert (free + FreeW'($countones(reserved_q)) <= FreeW'(Beats));
    end
  end

endmodule
