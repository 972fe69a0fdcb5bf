// Tile writer: background compositing, format conversion and row bursts.
`include "dgs_assert.svh"

module dgs_tile_writer (
    input logic clk_i,
    input logic rst_ni,
    input dgs_pkg::job_t job_i,
    input logic job_start_i,
    input logic job_flush_i,
    output logic idle_o,
    input logic pix_valid_i,
    output logic pix_ready_o,
    input dgs_pkg::pix_row_t pix_i,
    // memory port client, writes
    output logic mem_wr_req_valid_o,
    input logic mem_wr_req_ready_i,
    output dgs_pkg::wr_req_t mem_wr_req_o,
    output logic mem_wr_valid_o,
    input logic mem_wr_ready_i,
    output dgs_pkg::wr_beat_t mem_wr_beat_o,
    input logic mem_wr_resp_valid_i,
    input logic mem_wr_resp_err_i,
    input logic [dgs_pkg::WrOutstandingW-1:0] mem_wr_outstanding_i,
    output logic job_done_o,
    output logic perf_tile_o
);

  import dgs_pkg::*;

  localparam int unsigned FormatLat = FpAddAlignLat + FpRcpLat + FpMulSplitLat + 3;
  localparam int unsigned BeatDepth = 32;
  localparam int unsigned BeatPtrW = $clog2(BeatDepth);
  localparam int unsigned CountW = BeatPtrW + 1;
  localparam int unsigned ReqDepth = 32;
  localparam int unsigned BeatW = $bits(wr_beat_t);
  localparam int unsigned MaxRowBeats = 4;
  localparam int unsigned OutDepth = 4;

  // JOB FIELDS
  // The control unit holds the job from the clock before the start pulse to
  // the end of the job, so the job is registered at the port in every clock
  // and the copies below are taken from that register. The background feeds
  // a multiplier in every pixel, so it is kept in one copy per four pixels,
  // and keep stops synthesis from merging the equal copies.
  localparam int unsigned BackgroundCopies = 4;

  job_t job_q;
  (* keep *) fp32_t [BackgroundCopies-1:0][3:0] background_q;
  logic fp16_q;
  logic [2:0] color_beats_q, row_beats_q, gap_q, pos_trans_q;

  always_ff @(posedge clk_i) begin
    job_q <= job_i;
  end

  always_ff @(posedge clk_i) begin
    background_q  <= {BackgroundCopies{job_q.background}};
    fp16_q        <= job_q.out_fmt == OutFp16;
    color_beats_q <= !job_q.color_en ? 3'd0 : ((job_q.out_fmt == OutFp16) ? 3'd2 : 3'd1);
  end

  // ROW SHAPE PER JOB
  logic [2:0] row_beats;

  assign row_beats = color_beats_q + 3'(job_q.depth_en) + 3'(job_q.trans_en);

  always_ff @(posedge clk_i) begin
    row_beats_q <= row_beats;
    gap_q       <= (row_beats == 3'd0) ? 3'd1 : row_beats;
    pos_trans_q <= color_beats_q + 3'(job_q.depth_en);
  end

  // Intake waits two clocks after job_start_i for the copies above
  logic [1:0] start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[0], job_start_i};
    end
  end

  // INTAKE
  // A row takes as many clocks as it has beats, and space for its beats is
  // reserved at intake because the format pipeline cannot stall. A beat
  // keeps its place until the port takes it, which also bounds the queued
  // requests by the buffer size.
  logic [2:0] spacing_q;
  logic [CountW-1:0] committed_q;
  logic room, accept, ram_read, clear_queues, beat_fire;
  logic [TileCoordW+3:0] row_y;
  logic in_view;

  assign row_y = {pix_i.tile.ty, pix_i.row};
  assign in_view = row_y < job_q.height;
  assign room = (spacing_q == '0) && !job_start_i && (start_q == '0) &&
      ((committed_q + CountW'(row_beats_q)) <= CountW'(BeatDepth));
  assign accept = pix_valid_i && room && !job_flush_i;
  assign pix_ready_o = room || job_flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q   <= '0;
      committed_q <= '0;
    end else if (clear_queues) begin
      spacing_q   <= '0;
      committed_q <= '0;
    end else begin
      if (accept) begin
        spacing_q <= gap_q - 3'd1;
      end else if (spacing_q != '0) begin
        spacing_q <= spacing_q - 1'b1;
      end
      committed_q <= committed_q + ((accept && in_view) ? CountW'(row_beats_q) : '0) -
          CountW'(beat_fire);
    end
  end

  // ROW META AND ADDRESSES
  typedef struct packed {
    logic               valid;
    logic               in_view;
    logic               tile_end;    // row 15
    logic               job_end;     // row 15 of the final tile
    logic [TileDim-1:0] mask;        // pixel inside the viewport
    addr_t              color_addr;
    addr_t              depth_addr;
    addr_t              trans_addr;
  } meta_t;

  pix_row_t row_q;
  logic row_valid_q;
  logic [TileDim-1:0] mask_q;
  logic [TileCoordW+3:0] y_q;
  logic in_view_q;
  view_params_t view_q;
  logic [63:0] color_off_q, depth_off_q, trans_off_q;
  meta_t meta_d, meta_in, meta_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    row_q     <= pix_i;
    y_q       <= row_y;
    in_view_q <= in_view;
    view_q    <= job_q.view[pix_i.tile.view];
    for (int unsigned c = 0; c < TileDim; c++) begin
      mask_q[c] <= ({pix_i.tile.tx, 4'(c)} < (TileCoordW + 4)'(job_q.width));
    end
  end

  // The stride products take the clock after intake, the sums the one after.
  always_ff @(posedge clk_i) begin
    color_off_q <= 64'(y_q) * 64'(view_q.color_stride) +
        (fp16_q ? 64'({row_q.tile.tx, 7'b0}) : 64'({row_q.tile.tx, 6'b0}));
    depth_off_q <= 64'(y_q) * 64'(view_q.depth_stride) + 64'({row_q.tile.tx, 6'b0});
    trans_off_q <= 64'(y_q) * 64'(view_q.trans_stride) + 64'({row_q.tile.tx, 6'b0});
  end

  logic row_valid_q2;
  view_params_t view_q2;
  meta_t meta_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q2 <= 1'b0;
    end else begin
      row_valid_q2 <= row_valid_q && !job_flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    view_q2 <= view_q;
    meta_q1.valid <= 1'b0;
    meta_q1.in_view <= in_view_q;
    meta_q1.tile_end <= row_q.row == 4'd15;
    meta_q1.job_end <= (row_q.row == 4'd15) && row_q.tile.last;
    meta_q1.mask <= mask_q;
    meta_q1.color_addr <= '0;
    meta_q1.depth_addr <= '0;
    meta_q1.trans_addr <= '0;
  end

  // ADDRESS SUMS
  // Each base and offset add takes two clocks, the low half with its carry in
  // the first, because a 40-bit add behind the stride product's register sat
  // at the clock in the block's synthesis.
  localparam int unsigned AddrLoW = AddrW / 2;
  localparam int unsigned AddrHiW = AddrW - AddrLoW;

  typedef struct packed {
    logic [AddrLoW:0]   lo;       // low half and its carry
    logic [AddrHiW-1:0] base_hi;
    logic [AddrHiW-1:0] off_hi;
  } addr_part_t;

  function automatic addr_part_t addr_part(input addr_t base, input addr_t offset);
    addr_part_t part;
    part.lo      = (AddrLoW + 1)'(base[AddrLoW-1:0]) + (AddrLoW + 1)'(offset[AddrLoW-1:0]);
    part.base_hi = base[AddrW-1:AddrLoW];
    part.off_hi  = offset[AddrW-1:AddrLoW];
    return part;
  endfunction

  function automatic addr_t addr_join(input addr_part_t part);
    return {part.base_hi + part.off_hi + AddrHiW'(part.lo[AddrLoW]), part.lo[AddrLoW-1:0]};
  endfunction

  meta_t meta_q2;
  addr_part_t color_part_q, depth_part_q, trans_part_q;

  always_ff @(posedge clk_i) begin
    meta_q2 <= meta_q1;
    color_part_q <= addr_part(view_q2.color_base, addr_t'(color_off_q));
    depth_part_q <= addr_part(view_q2.depth_base, addr_t'(depth_off_q));
    trans_part_q <= addr_part(view_q2.trans_base, addr_t'(trans_off_q));
  end

  logic row_valid_q3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q3 <= 1'b0;
    end else begin
      row_valid_q3 <= row_valid_q2 && !job_flush_i;
    end
  end

  always_comb begin
    meta_d = meta_q2;
    meta_d.valid = row_valid_q3;
    meta_d.color_addr = addr_join(color_part_q);
    meta_d.depth_addr = addr_join(depth_part_q);
    meta_d.trans_addr = addr_join(trans_part_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_in <= '0;
    end else begin
      meta_in <= meta_d;
      if (job_flush_i) begin
        meta_in.valid <= 1'b0;
      end
    end
  end

  // meta_in is four clocks after intake, the format result FormatLat after row_q
  logic [FormatLat-4:0] meta_valid_q;
  meta_t meta_data;

  dgs_delay #(
      .Width($bits(meta_t)),
      .Depth(FormatLat - 3)
  ) u_meta_delay (
      .clk_i(clk_i),
      .d_i  (meta_in),
      .q_o  (meta_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= '0;
    end else if (job_flush_i) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[FormatLat-5:0], meta_in.valid};
    end
  end

  always_comb begin
    meta_out = meta_data;
    meta_out.valid = meta_valid_q[FormatLat-4];
  end

  // FORMAT
  fp32_t [TileDim-1:0][3:0] background;

  for (genvar c = 0; c < TileDim; c++) begin : g_background
    assign background[c] = background_q[c/(TileDim/BackgroundCopies)];
  end

  logic [TileDim-1:0][3:0][ 7:0] rgba8;
  logic [TileDim-1:0][3:0][15:0] half;
  fp32_t [TileDim-1:0] depth, trans;

  dgs_writer_format #(
      .PortLat(FormatLat)
  ) u_format (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pix_i       (row_q.pix),
      .background_i(background),
      .rgba8_o     (rgba8),
      .half_o      (half),
      .depth_o     (depth),
      .trans_o     (trans)
  );

  // BEATS OF A ROW
  logic [MaxRowBeats-1:0][AxiDataW-1:0] beat_data;
  logic [MaxRowBeats-1:0][AxiStrbW-1:0] beat_strb;
  logic [MaxRowBeats-1:0] beat_last;
  wr_req_t [MaxRowBeats-1:0] beat_req;
  logic [2:0] beat_count;

  logic [AxiDataW-1:0] d_color0, d_color1, d_depth, d_trans;
  logic [AxiStrbW-1:0] s_color0, s_color1, s_word;

  always_comb begin
    d_color0 = '0;
    d_color1 = '0;
    s_color0 = '0;
    s_color1 = '0;
    for (int unsigned c = 0; c < TileDim; c++) begin
      d_depth[32*c+:32] = depth[c];
      d_trans[32*c+:32] = trans[c];
      s_word[4*c+:4] = {4{meta_out.mask[c]}};
      if (fp16_q) begin
        if (c < 8) begin
          d_color0[64*c+:64] = {half[c][3], half[c][2], half[c][1], half[c][0]};
          s_color0[8*c+:8]   = {8{meta_out.mask[c]}};
        end else begin
          d_color1[64*(c-8)+:64] = {half[c][3], half[c][2], half[c][1], half[c][0]};
          s_color1[8*(c-8)+:8]   = {8{meta_out.mask[c]}};
        end
      end else begin
        d_color0[32*c+:32] = {rgba8[c][3], rgba8[c][2], rgba8[c][1], rgba8[c][0]};
        s_color0[4*c+:4]   = {4{meta_out.mask[c]}};
      end
    end
  end

  // Burst order in a row: colour, depth, transmittance
  always_comb begin
    for (int unsigned b = 0; b < MaxRowBeats; b++) begin
      if (3'(b) < color_beats_q) begin
        beat_data[b] = (b == 0) ? d_color0 : d_color1;
        beat_strb[b] = (b == 0) ? s_color0 : s_color1;
        beat_last[b] = 3'(b) == color_beats_q - 3'd1;
        beat_req[b]  = '{addr: meta_out.color_addr, len: BurstLenW'(color_beats_q - 3'd1)};
      end else if (job_q.depth_en && (3'(b) == color_beats_q)) begin
        beat_data[b] = d_depth;
        beat_strb[b] = s_word;
        beat_last[b] = 1'b1;
        beat_req[b]  = '{addr: meta_out.depth_addr, len: '0};
      end else if (job_q.trans_en && (3'(b) == pos_trans_q)) begin
        beat_data[b] = d_trans;
        beat_strb[b] = s_word;
        beat_last[b] = 1'b1;
        beat_req[b]  = '{addr: meta_out.trans_addr, len: '0};
      end else begin
        beat_data[b] = '0;
        beat_strb[b] = '0;
        beat_last[b] = 1'b0;
        beat_req[b]  = '0;
      end
    end
  end

  assign beat_count = meta_out.in_view ? row_beats_q : 3'd0;

  // SERIALIZER
  logic [MaxRowBeats-1:0][AxiDataW-1:0] ser_data_q;
  logic [MaxRowBeats-1:0][AxiStrbW-1:0] ser_strb_q;
  logic [MaxRowBeats-1:0] ser_last_q;
  wr_req_t [MaxRowBeats-1:0] ser_req_q;
  logic [2:0] ser_count_q, ser_idx_q;
  logic ser_busy, ser_write;
  logic job_end_seen_q;

  assign ser_busy  = ser_idx_q != ser_count_q;
  assign ser_write = ser_busy && !job_flush_i;

  always_ff @(posedge clk_i) begin
    if (meta_out.valid) begin
      ser_data_q <= beat_data;
      ser_strb_q <= beat_strb;
      ser_last_q <= beat_last;
      ser_req_q  <= beat_req;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ser_count_q <= '0;
      ser_idx_q <= '0;
      job_end_seen_q <= 1'b0;
    end else if (job_start_i) begin
      ser_count_q <= '0;
      ser_idx_q <= '0;
      job_end_seen_q <= 1'b0;
    end else if (job_flush_i) begin
      ser_count_q <= '0;
      ser_idx_q <= '0;
      job_end_seen_q <= 1'b0;
    end else if (meta_out.valid) begin
      ser_count_q <= beat_count;
      ser_idx_q   <= '0;
      if (meta_out.job_end) begin
        job_end_seen_q <= 1'b1;
      end
    end else if (ser_busy) begin
      ser_idx_q <= ser_idx_q + 1'b1;
    end
  end

  assign perf_tile_o = meta_out.valid && meta_out.tile_end;

  // BEAT BUFFER
  logic [BeatPtrW:0] wr_ptr_q, rd_ptr_q;
  logic [CountW-1:0] ram_count;
  wr_beat_t ram_wdata;
  logic [BeatW-1:0] ram_rdata;
  logic ram_read_q;

  assign ram_wdata = '{
          data: ser_data_q[ser_idx_q[1:0]],
          strb: ser_strb_q[ser_idx_q[1:0]],
          last: ser_last_q[ser_idx_q[1:0]]
      };
  assign ram_count = CountW'(wr_ptr_q - rd_ptr_q);

  dgs_ram_1r1w #(
      .Width(BeatW),
      .Depth(BeatDepth)
  ) u_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ser_write),
      .waddr_i(wr_ptr_q[BeatPtrW-1:0]),
      .wdata_i(ram_wdata),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q[BeatPtrW-1:0]),
      .rdata_o(ram_rdata)
  );

  // BEAT OUTPUT
  logic out_valid, out_ready, out_in_ready;
  wr_beat_t out_beat;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic [8:0] allowed_q;  // beats of accepted requests not yet sent

  // A read is counted against the entries free two clocks later, so a beat
  // per clock needs three entries. Four are used because the count check of
  // dgs_fifo is constant at a depth of three and fails lint.
  assign ram_read = (ram_count != '0) && !clear_queues &&
      ((4'(out_count) + 4'(ram_read_q)) < 4'(OutDepth));

  dgs_fifo #(
      .Width(BeatW),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_queues),
      .in_valid_i (ram_read_q && !clear_queues),
      .in_ready_o (out_in_ready),
      .in_data_i  (ram_rdata),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_beat),
      .count_o    (out_count)
  );

  assign mem_wr_valid_o = out_valid && (allowed_q != '0);
  assign mem_wr_beat_o = out_beat;
  assign out_ready = mem_wr_ready_i && (allowed_q != '0);

  // REQUEST QUEUE
  logic req_in_ready, req_valid, req_shown_q, req_open;
  wr_req_t req_head;
  logic [$clog2(ReqDepth+1)-1:0] req_count;

  dgs_fifo #(
      .Width($bits(wr_req_t)),
      .Depth(ReqDepth)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_queues),
      .in_valid_i (ser_write && ser_last_q[ser_idx_q[1:0]]),
      .in_ready_o (req_in_ready),
      .in_data_i  (ser_req_q[ser_idx_q[1:0]]),
      .out_valid_o(req_valid),
      .out_ready_i(mem_wr_req_ready_i && req_open),
      .out_data_o (req_head),
      .count_o    (req_count)
  );

  // A flush stops new requests, but a request already shown to the memory port
  // stays valid until it is taken, because a client request may not be withdrawn
  assign req_open = !job_flush_i || req_shown_q;
  assign mem_wr_req_valid_o = req_valid && req_open;
  assign mem_wr_req_o = req_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_shown_q <= 1'b0;
    end else begin
      req_shown_q <= mem_wr_req_valid_o && !mem_wr_req_ready_i;
    end
  end

  // After a flush the beats of every accepted request still go out, then the
  // queues are cleared with the requests that were never issued.
  assign clear_queues = job_flush_i && !req_shown_q && (allowed_q == '0) && !ser_busy;

  logic req_fire;
  logic [WrOutstandingW-1:0] outstanding_q;

  assign req_fire  = mem_wr_req_valid_o && mem_wr_req_ready_i;
  assign beat_fire = mem_wr_valid_o && mem_wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      ram_read_q    <= 1'b0;
      allowed_q     <= '0;
      outstanding_q <= '0;
    end else begin
      if (clear_queues) begin
        wr_ptr_q   <= '0;
        rd_ptr_q   <= '0;
        ram_read_q <= 1'b0;
      end else begin
        if (ser_write) begin
          wr_ptr_q <= wr_ptr_q + 1'b1;
        end
        if (ram_read) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
        ram_read_q <= ram_read;
      end
      allowed_q <= allowed_q + (req_fire ? 9'(req_head.len) + 9'd1 : 9'd0) - 9'(beat_fire);
      outstanding_q <= outstanding_q + WrOutstandingW'(req_fire) -
          WrOutstandingW'(mem_wr_resp_valid_i);
    end
  end

  // JOB DONE
  logic queues_empty;

  assign queues_empty = (ram_count == '0) && !out_valid && !ram_read_q && !req_valid &&
      !ser_busy && (allowed_q == '0) && (committed_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_done_o <= 1'b0;
    end else if (job_start_i) begin
      job_done_o <= 1'b0;
    end else if (job_end_seen_q && queues_empty && (outstanding_q == '0) && !job_flush_i) begin
      job_done_o <= 1'b1;
    end
  end

  assign idle_o = queues_empty && (outstanding_q == '0) && !row_valid_q && !row_valid_q2 &&
      !row_valid_q3 && !meta_in.valid && (meta_valid_q == '0);

  // Job fields of other units, and stride products past the address width
  logic unused;
  assign unused = ^{mem_wr_resp_err_i, out_in_ready, req_in_ready, req_count, row_q.tile.seq, job_q,
                    color_off_q, depth_off_q, trans_off_q, view_q2};

  // ASSERTIONS
  `DGS_ASSERT_HANDSHAKE(Req, mem_wr_req_valid_o, mem_wr_req_ready_i, mem_wr_req_o, clk_i, rst_ni)
  `DGS_ASSERT_HANDSHAKE(Beat, mem_wr_valid_o, mem_wr_ready_i, mem_wr_beat_o, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(SerialOverrun, meta_out.valid && ser_busy && (ser_idx_q + 3'd1 != ser_count_q),
                    clk_i, rst_ni)
  `DGS_ASSERT_NEVER(BeatOverflow, ser_write && (ram_count == CountW'(BeatDepth)), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(ReqOverflow, ser_write && ser_last_q[ser_idx_q[1:0]] && !req_in_ready, clk_i,
                    rst_ni)
  `DGS_ASSERT(ReqWithinCommitted, 6'(req_count) <= 6'(committed_q), clk_i, rst_ni)
  `DGS_ASSERT(BeatsWithinCommitted,
              (6'(ram_count) + 6'(out_count) + 6'(ram_read_q)) <= 6'(committed_q), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(OutOverflow, ram_read_q && !out_in_ready && !clear_queues, clk_i, rst_ni)
  `DGS_ASSERT(OutstandingMatches, outstanding_q == mem_wr_outstanding_i, clk_i, rst_ni)
  `DGS_ASSERT(AlignedColor,
              (mem_wr_req_valid_o && (mem_wr_req_o.len == 8'd1)) |-> (mem_wr_req_o.addr[6:0] == '0),
              clk_i, rst_ni)
  `DGS_ASSERT(AlignedBeat, mem_wr_req_valid_o |-> (mem_wr_req_o.addr[5:0] == '0), clk_i, rst_ni)

endmodule
