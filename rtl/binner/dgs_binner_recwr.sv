// Gathers 2D records into 1 KB blocks per view and writes them in aligned bursts.
`include "dgs_assert.svh"

module dgs_binner_recwr
  import dgs_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       stop_i,         // no new requests
    input  logic       [GaussCntW-1:0] gauss_count_i,
    input  addr_t      [          1:0] rec2d_base_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  rec2d_t                     in_rec_i,
    input  gauss_idx_t                 in_idx_i,
    input  logic                       in_view_i,
    output logic                       req_valid_o,
    input  logic                       req_ready_i,
    output wr_req_t                    req_o,
    output logic                       beat_valid_o,
    input  logic                       beat_ready_i,
    output wr_beat_t                   beat_o,
    output logic                       busy_o
);

  localparam int unsigned BlockBeats = 16;
  localparam int unsigned BeatW = $clog2(BlockBeats);
  localparam int unsigned RamDepth = 2 * 2 * BlockBeats;  // view, buffer, beat
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned BlockW = GaussIdxW - 5;

  typedef struct packed {
    logic              view;
    logic              buffer;
    logic [BlockW-1:0] block;
    logic [5:0]        recs;    // 1 to 32
  } job_t;

  // STAGING
  logic job_ready, job_valid, job_pop;
  logic [1:0]      fill_buf_q;  // buffer being filled, per view
  logic [1:0][1:0] busy_q;  // view, buffer
  logic close_block, take;
  logic [RamAddrW-1:0] stage_addr;

  assign in_ready_o = !busy_q[in_view_i][fill_buf_q[in_view_i]] && job_ready;
  assign take = in_valid_i && in_ready_o;
  assign close_block = (in_idx_i[4:0] == 5'd31) || ({1'b0, in_idx_i} == gauss_count_i - 1'b1);
  assign stage_addr = {in_view_i, fill_buf_q[in_view_i], in_idx_i[4:1]};

  logic [Rec2dW-1:0] rdata_even, rdata_odd;
  logic ram_re;
  logic [RamAddrW-1:0] ram_raddr;

  dgs_ram_1r1w #(
      .Width(Rec2dW),
      .Depth(RamDepth)
  ) u_even (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (take && !in_idx_i[0]),
      .waddr_i(stage_addr),
      .wdata_i(in_rec_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(rdata_even)
  );

  dgs_ram_1r1w #(
      .Width(Rec2dW),
      .Depth(RamDepth)
  ) u_odd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (take && in_idx_i[0]),
      .waddr_i(stage_addr),
      .wdata_i(in_rec_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(rdata_odd)
  );

  // CLOSED BLOCKS
  job_t job_in, job_head;
  logic [2:0] job_count;

  assign job_in = '{
          view: in_view_i,
          buffer: fill_buf_q[in_view_i],
          block: in_idx_i[GaussIdxW-1:5],
          recs: {1'b0, in_idx_i[4:0]} + 6'd1
      };

  dgs_fifo #(
      .Width($bits(job_t)),
      .Depth(4)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (take && close_block),
      .in_ready_o (job_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job_head),
      .count_o    (job_count)
  );

  // BURST SPLIT, falling powers of two from the block start stay aligned
  logic [BeatW:0] beats_left_q, beat_next_q, burst_len;
  logic [BeatW:0] beats_total;
  logic           active_q;
  logic [BeatW:0] sent_q;  // beats of the current burst still to read
  logic           bursting_q;
  logic [BeatW:0] read_ptr_q;
  logic [    1:0] pending_reads_q;

  assign beats_total = (BeatW + 1)'((job_head.recs + 6'd1) >> 1);

  always_comb begin
    burst_len = '0;
    for (int i = 0; i <= BeatW; i++) begin
      if (beats_left_q[i]) burst_len = (BeatW + 1)'(1) << i;
    end
  end

  assign req_valid_o = active_q && !bursting_q && (beats_left_q != '0) && !stop_i;
  assign req_o.addr = rec2d_base_i[job_head.view] + (addr_t'(job_head.block) << 10) +
      (addr_t'(beat_next_q) << 6);
  assign req_o.len = BurstLenW'(burst_len - 1'b1);

  // BEAT READ-OUT through a four-entry output queue
  logic out_ready, out_valid, out_push;
  wr_beat_t out_beat;
  logic [2:0] out_count;
  logic read_last_q;
  logic read_partial_q;
  logic read_valid_q;

  assign ram_re = bursting_q && (sent_q != '0) && ({1'b0, out_count} + 4'(pending_reads_q) < 4'd4);
  assign ram_raddr = {job_head.view, job_head.buffer, read_ptr_q[BeatW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      bursting_q <= 1'b0;
      beats_left_q <= '0;
      beat_next_q <= '0;
      sent_q <= '0;
      read_ptr_q <= '0;
      read_valid_q <= 1'b0;
    end else if (clear_i) begin
      active_q <= 1'b0;
      bursting_q <= 1'b0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= ram_re;
      if (!active_q && job_valid) begin
        active_q <= 1'b1;
        beats_left_q <= beats_total;
        beat_next_q <= '0;
        read_ptr_q <= '0;
      end
      if (req_valid_o && req_ready_i) begin
        bursting_q <= 1'b1;
        sent_q <= burst_len;
        beats_left_q <= beats_left_q - burst_len;
        beat_next_q <= beat_next_q + burst_len;
      end
      if (ram_re) begin
        read_ptr_q <= read_ptr_q + 1'b1;
        sent_q <= sent_q - 1'b1;
        if (sent_q == (BeatW + 1)'(1)) begin
          bursting_q <= 1'b0;
        end
      end
      if (job_pop) begin
        active_q <= 1'b0;
      end
    end
  end

  // Each read's beat position within the burst and the block
  logic [BeatW:0] read_ptr_d1_q;
  logic read_burst_last_q;
  always_ff @(posedge clk_i) begin
    if (ram_re) begin
      read_ptr_d1_q <= read_ptr_q;
      read_burst_last_q <= (sent_q == (BeatW + 1)'(1));
    end
  end

  assign read_last_q = read_burst_last_q;
  assign read_partial_q = job_head.recs[0] && (read_ptr_d1_q == beats_total - 1'b1);

  always_comb begin
    out_beat.data = {rdata_odd, rdata_even};
    out_beat.strb = read_partial_q ? {{(AxiStrbW / 2) {1'b0}}, {(AxiStrbW / 2) {1'b1}}} : '1;
    out_beat.last = read_last_q;
  end
  assign out_push = read_valid_q;

  dgs_fifo #(
      .Width($bits(wr_beat_t)),
      .Depth(4)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_beat),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_o),
      .count_o    (out_count)
  );
  assign out_valid = beat_valid_o;

  // The block is done once its final beat has left
  logic [BeatW:0] beats_out_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_out_q <= '0;
    end else if (clear_i || job_pop) begin
      beats_out_q <= '0;
    end else if (beat_valid_o && beat_ready_i) begin
      beats_out_q <= beats_out_q + 1'b1;
    end
  end
  assign job_pop = active_q && (beats_out_q == beats_total) && (beats_left_q == '0) && !bursting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_reads_q <= '0;
    end else if (clear_i) begin
      pending_reads_q <= '0;
    end else begin
      pending_reads_q <= pending_reads_q + 2'(ram_re) - 2'(read_valid_q);
    end
  end

  // BUFFER STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_buf_q <= '0;
      busy_q <= '0;
    end else if (clear_i) begin
      fill_buf_q <= '0;
      busy_q <= '0;
    end else begin
      if (take && close_block) begin
        busy_q[in_view_i][fill_buf_q[in_view_i]] <= 1'b1;
        fill_buf_q[in_view_i] <= !fill_buf_q[in_view_i];
      end
      if (job_pop) begin
        busy_q[job_head.view][job_head.buffer] <= 1'b0;
      end
    end
  end

  assign busy_o = (busy_q != '0) || job_valid;

  `DGS_ASSERT(req_hold, (req_valid_o && !req_ready_i) |=> ((req_valid_o && $stable(req_o)
                        ) || stop_i || $past(clear_i)), clk_i, rst_ni)
  `DGS_ASSERT(beat_hold, (beat_valid_o && !beat_ready_i) |=> ((beat_valid_o && $stable(beat_o)
                         ) || $past(clear_i)), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(out_overflow, out_push && !out_ready, clk_i, rst_ni)
  `DGS_ASSERT(burst_aligned, req_valid_o |-> ((beat_next_q & (burst_len - 1'b1)) == '0), clk_i,
              rst_ni)
  `DGS_ASSERT_NEVER(job_count_range, job_count > 3'd4, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(out_valid_x, $isunknown(out_valid), clk_i, rst_ni)

endmodule
