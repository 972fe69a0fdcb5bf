// Run writer: merged keys to 64-byte beats and aligned write bursts into the spill area.
`include "dgs_assert.svh"

module dgs_sorter_run_writer
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic                      clear_i,              // drops the burst being filled
    // one descriptor per run, in merge order
    input  logic                      run_valid_i,
    output logic                      run_ready_o,
    input  addr_t                     run_addr_i,
    input  logic     [LongCountW-1:0] run_keys_i,
    // merged keys
    input  logic                      key_valid_i,
    output logic                      key_ready_o,
    input  logic     [      KeyW-1:0] key_i,
    input  logic                      key_last_i,
    // memory port client, writes
    output logic                      mem_wr_req_valid_o,
    input  logic                      mem_wr_req_ready_i,
    output wr_req_t                   mem_wr_req_o,
    output logic                      mem_wr_valid_o,
    input  logic                      mem_wr_ready_i,
    output wr_beat_t                  mem_wr_beat_o,
    input  logic                      mem_wr_resp_valid_i,
    input  logic                      mem_wr_resp_err_i,
    // status
    output logic                      run_done_o,           // last beat of a run is buffered
    output logic                      fault_o,              // a write response returned an error
    output logic                      idle_o
);

  localparam int unsigned RingBeats = 32;  // two bursts of 16
  localparam int unsigned PtrW = $clog2(RingBeats) + 1;
  localparam int unsigned BurstQueueDepth = 4;
  localparam int unsigned PendingW = WrOutstandingW + 1;
  localparam int unsigned BeatAddrW = AddrW - 6;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic                last;
  } ring_beat_t;

  // RUN AND BURST PLAN
  logic run_open_q;
  logic [BeatAddrW-1:0] next_addr_q, burst_addr_q;
  logic [LongCountW-3:0] beats_left_q;
  logic [4:0] burst_size_q, burst_fill_q, plan_size, size;
  logic [2:0] pack_n_q;
  logic [7:0][KeyW-1:0] pack_q;
  logic key_fire, beat_done, burst_close;
  logic [PtrW-1:0] wr_ptr_q, rd_ptr_q, close_ptr_q, grant_ptr_q;
  logic [PtrW-1:0] ring_count;
  logic bq_space, bq_valid, bq_shown_q, bq_open, bq_drop;
  wr_req_t bq_in, bq_head;
  logic [$clog2(BurstQueueDepth+1)-1:0] bq_count_unused;
  ring_beat_t beat_in;

  assign run_ready_o = !run_open_q && !clear_i;

  // Largest burst of 1 to 16 beats that is aligned and stays inside the run
  always_comb begin
    plan_size = 5'd1;
    for (int k = 1; k <= 4; k++) begin
      if (((next_addr_q[3:0] & 4'((1 << k) - 1)) == '0) &&
          (beats_left_q >= (LongCountW - 2)'(1 << k))) begin
        plan_size = 5'(1 << k);
      end
    end
  end

  assign size = (burst_fill_q == '0) ? plan_size : burst_size_q;
  assign ring_count = wr_ptr_q - rd_ptr_q;
  assign key_ready_o = run_open_q && !clear_i && (ring_count < PtrW'(RingBeats)) && bq_space;
  assign key_fire = key_valid_i && key_ready_o;
  assign beat_done = key_fire && ((pack_n_q == 3'd7) || key_last_i);
  assign burst_close = beat_done && (burst_fill_q + 1'b1 == size);

  // The keys after the last one of a run are pad keys
  always_comb begin
    beat_in.data = pack_q;
    for (int k = 0; k < 8; k++) begin
      if (3'(k) == pack_n_q) begin
        beat_in.data[KeyW*k+:KeyW] = key_i;
      end else if ((3'(k) > pack_n_q) && key_last_i) begin
        beat_in.data[KeyW*k+:KeyW] = PadKey;
      end
    end
    beat_in.last = burst_close;
  end

  always_comb begin
    bq_in.addr = {(burst_fill_q == '0) ? next_addr_q : burst_addr_q, 6'b0};
    bq_in.len  = BurstLenW'(size - 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_open_q <= 1'b0;
      pack_n_q <= '0;
      burst_fill_q <= '0;
      wr_ptr_q <= '0;
      close_ptr_q <= '0;
    end else if (bq_drop) begin
      run_open_q <= 1'b0;
      pack_n_q <= '0;
      burst_fill_q <= '0;
      wr_ptr_q <= grant_ptr_q;
      close_ptr_q <= grant_ptr_q;
    end else if (clear_i) begin
      run_open_q <= 1'b0;
      pack_n_q <= '0;
      burst_fill_q <= '0;
      wr_ptr_q <= close_ptr_q;
    end else begin
      if (run_valid_i && run_ready_o) begin
        run_open_q <= 1'b1;
        pack_n_q <= '0;
        burst_fill_q <= '0;
      end
      if (key_fire) begin
        pack_n_q <= pack_n_q + 1'b1;
      end
      if (beat_done) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
        pack_n_q <= '0;
        burst_fill_q <= burst_close ? '0 : burst_fill_q + 1'b1;
        if (burst_close) begin
          close_ptr_q <= wr_ptr_q + 1'b1;
        end
        if (key_last_i) begin
          run_open_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_valid_i && run_ready_o) begin
      next_addr_q  <= run_addr_i[AddrW-1:6];
      beats_left_q <= (LongCountW - 2)'((run_keys_i + LongCountW'(7)) >> 3);
    end
    if (key_fire) begin
      pack_q[pack_n_q] <= key_i;
    end
    if (beat_done) begin
      next_addr_q  <= next_addr_q + 1'b1;
      beats_left_q <= beats_left_q - 1'b1;
      if (burst_fill_q == '0) begin
        burst_addr_q <= next_addr_q;
        burst_size_q <= plan_size;
      end
    end
  end

  assign run_done_o = beat_done && key_last_i && !clear_i;

  // BEAT RING
  logic ring_read, read_pending_q, out_space, out_valid;
  logic [PtrW-1:0] granted_left;
  ring_beat_t ring_data, out_head;
  logic [1:0] out_count;

  dgs_ram_1r1w #(
      .Width($bits(ring_beat_t)),
      .Depth(RingBeats)
  ) u_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (beat_done && !clear_i),
      .waddr_i(wr_ptr_q[PtrW-2:0]),
      .wdata_i(beat_in),
      .re_i   (ring_read),
      .raddr_i(rd_ptr_q[PtrW-2:0]),
      .rdata_o(ring_data)
  );

  // BURST REQUESTS, raised with the whole burst in the ring
  // A clear drops the bursts not yet requested with their beats, so that a
  // flushed job starts no further writes. A request already shown to the
  // memory port stays valid until it is taken, and the drop waits for it.
  assign bq_open = !clear_i || bq_shown_q;
  assign bq_drop = clear_i && !bq_shown_q;

  dgs_fifo #(
      .Width($bits(wr_req_t)),
      .Depth(BurstQueueDepth)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (bq_drop),
      .in_valid_i (burst_close && !clear_i),
      .in_ready_o (bq_space),
      .in_data_i  (bq_in),
      .out_valid_o(bq_valid),
      .out_ready_i(mem_wr_req_ready_i),
      .out_data_o (bq_head),
      .count_o    (bq_count_unused)
  );

  assign mem_wr_req_valid_o = bq_valid && bq_open;
  assign mem_wr_req_o = bq_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_shown_q <= 1'b0;
    end else begin
      bq_shown_q <= mem_wr_req_valid_o && !mem_wr_req_ready_i;
    end
  end

  // W BEATS, only of granted bursts, so a flush never strands a granted burst
  assign granted_left = grant_ptr_q - rd_ptr_q;
  assign ring_read = (granted_left != '0) && ((out_count + 2'(read_pending_q)) < 2'd2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      grant_ptr_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= ring_read;
      if (ring_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (mem_wr_req_valid_o && mem_wr_req_ready_i) begin
        grant_ptr_q <= grant_ptr_q + PtrW'(bq_head.len) + 1'b1;
      end
    end
  end

  dgs_fifo #(
      .Width($bits(ring_beat_t)),
      .Depth(2)
  ) u_w (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_pending_q),
      .in_ready_o (out_space),
      .in_data_i  (ring_data),
      .out_valid_o(out_valid),
      .out_ready_i(mem_wr_ready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign mem_wr_valid_o = out_valid;
  assign mem_wr_beat_o.data = out_head.data;
  assign mem_wr_beat_o.strb = '1;
  assign mem_wr_beat_o.last = out_head.last;

  // RESPONSES
  logic [PendingW-1:0] pending_q;
  logic fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      fault_q   <= 1'b0;
    end else begin
      pending_q <= pending_q + PendingW'(mem_wr_req_valid_o && mem_wr_req_ready_i) -
          PendingW'(mem_wr_resp_valid_i);
      if (start_i) begin
        fault_q <= 1'b0;
      end else if (mem_wr_resp_valid_i && mem_wr_resp_err_i) begin
        fault_q <= 1'b1;
      end
    end
  end

  assign fault_o = fault_q;
  assign idle_o = !run_open_q && (pack_n_q == '0) && (wr_ptr_q == rd_ptr_q) && !read_pending_q &&
      !out_valid && !bq_valid && (pending_q == '0);

  logic unused_bits;
  assign unused_bits = ^{bq_count_unused, out_space, run_addr_i[5:0]};

  // ASSERTIONS
  `DGS_ASSERT(req_hold,
              (mem_wr_req_valid_o && !mem_wr_req_ready_i) |=> (mem_wr_req_valid_o && $stable
              (mem_wr_req_o)), clk_i, rst_ni)
  `DGS_ASSERT(beat_hold, (mem_wr_valid_o && !mem_wr_ready_i) |=> (mem_wr_valid_o && $stable
                         (mem_wr_beat_o)), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(response_unexpected, mem_wr_resp_valid_i && (pending_q == '0), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(too_many_writes, pending_q > PendingW'(MaxWritesInFlight), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(key_without_run, key_valid_i && key_ready_o && !run_open_q, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(run_end_mismatch, beat_done && (key_last_i != (beats_left_q == 'd1)), clk_i,
                    rst_ni)
  `DGS_ASSERT_NEVER(
      burst_past_run,
      beat_done && (burst_fill_q == '0) && ((LongCountW - 2)'(plan_size) > beats_left_q), clk_i,
      rst_ni)
  `DGS_ASSERT_NEVER(ring_overflow, ring_count > PtrW'(RingBeats), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(read_past_grant, ring_read && (grant_ptr_q == rd_ptr_q), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(grant_past_ring, (PtrW'(grant_ptr_q - rd_ptr_q) > ring_count), clk_i, rst_ni)
  `DGS_ASSERT(drop_empties, $past(bq_drop) |-> (!bq_valid && (wr_ptr_q == grant_ptr_q)), clk_i,
              rst_ni)

endmodule
