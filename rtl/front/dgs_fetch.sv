// Scene record reader and unpacker, one record per clock, issued once per view.
`include "dgs_assert.svh"

module dgs_fetch
  import dgs_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  dgs_pkg::job_t       job_i,
    input  logic                job_start_i,
    input  logic                job_flush_i,
    output logic                idle_o,
    // memory port client, reads
    output logic                mem_rd_req_valid_o,
    input  logic                mem_rd_req_ready_i,
    output dgs_pkg::rd_req_t    mem_rd_req_o,
    input  logic                mem_rd_valid_i,
    output logic                mem_rd_ready_o,
    input  dgs_pkg::rd_beat_t   mem_rd_beat_i,
    // unpacked Gaussian-views
    output logic                geo_valid_o,
    input  logic                geo_ready_i,
    output dgs_pkg::gauss_geo_t geo_o,
    output logic                sh_valid_o,
    input  logic                sh_ready_i,
    output dgs_pkg::gauss_sh_t  sh_o,
    output logic                perf_nonfinite_o
);

  localparam int unsigned BeatCountW = GaussCntW + 1;
  localparam int unsigned OutstandingW = $clog2(MaxReadsInFlight * 16 + 1);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned MaxBurst = 16;
  localparam int unsigned NumFields16 = 11 + ShCoeffs;
  localparam int unsigned NumFields32 = 11 + 12;
  localparam int unsigned RotField = 6;
  localparam int unsigned OutFifoDepth = 2;

  // JOB FIELDS
  // Taken in every clock, since the control unit holds the job from the clock
  // before the start pulse to the end of the job
  job_t job_q;

  always_ff @(posedge clk_i) begin
    job_q <= job_i;
  end

  // REQUESTS
  // Each burst is the longest of 16, 8, 4, 2 or 1 beats that is aligned to its own size and
  // does not pass the last record.
  addr_t req_addr_q;
  logic [BeatCountW-1:0] req_left_q;
  logic req_valid_q;
  rd_req_t req_q;
  logic req_load;
  logic [4:0] burst_beats;

  always_comb begin
    burst_beats = 5'd1;
    for (int b = MaxBurst; b > 1; b = b >> 1) begin
      if ((burst_beats == 5'd1) && ((req_addr_q[BeatShift+:4] & 4'(b - 1)) == '0) &&
          (req_left_q >= BeatCountW'(b))) begin
        burst_beats = 5'(b);
      end
    end
  end

  assign req_load = !req_valid_q || mem_rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_addr_q  <= '0;
      req_left_q  <= '0;
      req_valid_q <= 1'b0;
    end else if (job_start_i) begin
      req_addr_q  <= job_q.scene_base;
      req_left_q  <= {job_q.gauss_count, 1'b0};
      req_valid_q <= 1'b0;
    end else if (job_flush_i) begin
      // A request already offered stays up until the port takes it
      req_left_q  <= '0;
      req_valid_q <= req_valid_q && !mem_rd_req_ready_i;
    end else if (req_load) begin
      req_valid_q <= req_left_q != '0;
      if (req_left_q != '0) begin
        req_addr_q <= req_addr_q + (addr_t'(burst_beats) << BeatShift);
        req_left_q <= req_left_q - BeatCountW'(burst_beats);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_q.addr   <= req_addr_q;
      req_q.len    <= BurstLenW'(burst_beats - 5'd1);
      req_q.narrow <= 1'b0;
    end
  end

  assign mem_rd_req_valid_o = req_valid_q;
  assign mem_rd_req_o = req_q;

  // OUTSTANDING BEATS
  logic [OutstandingW-1:0] outstanding_q;
  logic req_fire, beat_fire;

  assign req_fire  = mem_rd_req_valid_o && mem_rd_req_ready_i;
  assign beat_fire = mem_rd_valid_i && mem_rd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + (req_fire ? OutstandingW'(req_q.len) + 1'b1 : '0) -
          OutstandingW'(beat_fire);
    end
  end

  // BEAT PAIRING
  // Beat parity counts every beat, error beats included, so records stay in step.
  logic half_q;
  logic [AxiDataW-1:0] beat0_q;
  logic err0_q;
  logic [2*AxiDataW-1:0] raw_q;
  logic raw_valid_q, raw_err_q;
  logic raw_take, raw_can_load, rec_can_load;

  assign raw_take = raw_valid_q && rec_can_load;
  assign raw_can_load = !raw_valid_q || raw_take;
  assign mem_rd_ready_o = job_flush_i || !half_q || raw_can_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q      <= 1'b0;
      raw_valid_q <= 1'b0;
    end else if (job_start_i) begin
      half_q      <= 1'b0;
      raw_valid_q <= 1'b0;
    end else if (job_flush_i) begin
      half_q      <= half_q ^ beat_fire;
      raw_valid_q <= 1'b0;
    end else begin
      half_q <= half_q ^ beat_fire;
      if (beat_fire && half_q) begin
        raw_valid_q <= 1'b1;
      end else if (raw_take) begin
        raw_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire && !half_q) begin
      beat0_q <= mem_rd_beat_i.data;
      err0_q  <= mem_rd_beat_i.err;
    end
    if (beat_fire && half_q) begin
      raw_q     <= {mem_rd_beat_i.data, beat0_q};
      raw_err_q <= err0_q || mem_rd_beat_i.err;
    end
  end

  // UNPACK
  fp32_t [NumFields16-1:0] field16, field;
  logic [NumFields16-1:0] field_used, field_bad;
  logic [4:0] used_count_sh;
  logic rot_zero, nonfinite;

  for (genvar f = 0; f < NumFields16; f++) begin : g_field
    dgs_fp16_to_fp32 u_cvt (
        .h_i(raw_q[16*f+:16]),
        .f_o(field16[f])
    );

    if (f < NumFields32) begin : g_fp32
      assign field[f] = (job_q.rec_fmt == RecFp32) ? raw_q[32*f+:32] : field16[f];
    end else begin : g_fp16_only
      assign field[f] = (job_q.rec_fmt == RecFp32) ? '0 : field16[f];
    end

    assign field_used[f] = f < (11 + 3 * int'(used_count_sh));
    assign field_bad[f]  = field_used[f] && (field[f][30:23] == 8'hFF);
  end

  always_comb begin
    unique case (job_q.sh_degree)
      2'd0: used_count_sh = 5'd1;
      2'd1: used_count_sh = 5'd4;
      2'd2: used_count_sh = 5'd9;
      default: used_count_sh = 5'd16;
    endcase
  end

  // Zero and subnormal components read as zero
  always_comb begin
    rot_zero = 1'b1;
    for (int i = 0; i < 4; i++) begin
      if (field[RotField+i][30:23] != 8'd0) begin
        rot_zero = 1'b0;
      end
    end
  end

  assign nonfinite = (|field_bad) || rot_zero;

  // RECORD STAGE
  logic rec_valid_q, rec_view_q, rec_nonfinite_q;
  gauss_idx_t rec_idx_q;
  fp32_t [NumFields16-1:0] rec_field_q;
  logic [GaussCntW-1:0] rec_count_q;
  logic rec_load, issue, rec_done, last_view;
  logic perf_nonfinite_q;

  assign rec_load = raw_take && !raw_err_q;
  assign last_view = (job_q.view_count != 2'd2) || rec_view_q;
  assign rec_done = issue && last_view;
  assign rec_can_load = !rec_valid_q || rec_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q      <= 1'b0;
      rec_view_q       <= 1'b0;
      rec_count_q      <= '0;
      perf_nonfinite_q <= 1'b0;
    end else if (job_start_i || job_flush_i) begin
      rec_valid_q      <= 1'b0;
      rec_view_q       <= 1'b0;
      rec_count_q      <= job_start_i ? '0 : rec_count_q;
      perf_nonfinite_q <= 1'b0;
    end else begin
      perf_nonfinite_q <= rec_load && nonfinite;
      if (rec_load) begin
        rec_valid_q <= 1'b1;
        rec_view_q  <= 1'b0;
        rec_count_q <= rec_count_q + 1'b1;
      end else if (rec_done) begin
        rec_valid_q <= 1'b0;
      end else if (issue) begin
        rec_view_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_load) begin
      rec_field_q     <= field;
      rec_nonfinite_q <= nonfinite;
      rec_idx_q       <= GaussIdxW'(rec_count_q);
    end
  end

  assign perf_nonfinite_o = perf_nonfinite_q;

  // FORK TO PROJECTION AND SH
  gauss_geo_t geo_d;
  gauss_sh_t  sh_d;
  logic geo_in_ready, sh_in_ready;
  logic geo_out_valid, sh_out_valid;
  logic last_item;
  logic [$clog2(OutFifoDepth+1)-1:0] geo_count, sh_count;

  assign last_item = last_view && ({1'b0, rec_idx_q} == GaussCntW'(job_q.gauss_count - 1'b1));
  assign issue = rec_valid_q && geo_in_ready && sh_in_ready && !job_flush_i;

  always_comb begin
    geo_d.idx       = rec_idx_q;
    geo_d.view      = rec_view_q;
    geo_d.last      = last_item;
    geo_d.nonfinite = rec_nonfinite_q;
    geo_d.pos       = rec_field_q[2:0];
    geo_d.scale     = rec_field_q[5:3];
    geo_d.rot       = rec_field_q[9:6];
    geo_d.opacity   = rec_field_q[10];
    sh_d.idx        = rec_idx_q;
    sh_d.view       = rec_view_q;
    sh_d.last       = last_item;
    sh_d.nonfinite  = rec_nonfinite_q;
    sh_d.pos        = rec_field_q[2:0];
    sh_d.sh         = rec_field_q[NumFields16-1:11];
  end

  dgs_fifo #(
      .Width($bits(gauss_geo_t)),
      .Depth(OutFifoDepth)
  ) u_geo_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (job_flush_i),
      .in_valid_i (issue),
      .in_ready_o (geo_in_ready),
      .in_data_i  (geo_d),
      .out_valid_o(geo_out_valid),
      .out_ready_i(geo_ready_i),
      .out_data_o (geo_o),
      .count_o    (geo_count)
  );

  dgs_fifo #(
      .Width($bits(gauss_sh_t)),
      .Depth(OutFifoDepth)
  ) u_sh_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (job_flush_i),
      .in_valid_i (issue),
      .in_ready_o (sh_in_ready),
      .in_data_i  (sh_d),
      .out_valid_o(sh_out_valid),
      .out_ready_i(sh_ready_i),
      .out_data_o (sh_o),
      .count_o    (sh_count)
  );

  assign geo_valid_o = geo_out_valid && !job_flush_i;
  assign sh_valid_o = sh_out_valid && !job_flush_i;

  // IDLE
  assign idle_o = !req_valid_q && (req_left_q == '0) && (outstanding_q == '0) && !raw_valid_q &&
      !rec_valid_q && (geo_count == '0) && (sh_count == '0);

  // Other job fields belong to other units
  logic unused_job;
  assign unused_job = ^job_q ^ (^raw_q[2*AxiDataW-1:16*NumFields16]) ^ mem_rd_beat_i.last;

  // ASSERTIONS
  // An offered read is held through a flush as well
  `DGS_ASSERT_HANDSHAKE(Req, mem_rd_req_valid_o, mem_rd_req_ready_i, mem_rd_req_o, clk_i, rst_ni)
  `DGS_ASSERT(
      ReqAligned,
      mem_rd_req_valid_o |-> ((mem_rd_req_o.addr[BeatShift+:4] & 4'(mem_rd_req_o.len)) == '0),
      clk_i, rst_ni)
  `DGS_ASSERT(ReqLength,
              mem_rd_req_valid_o |-> (mem_rd_req_o.len inside {8'd0, 8'd1, 8'd3, 8'd7, 8'd15}),
              clk_i, rst_ni)
  `DGS_ASSERT(ReqAddrBeatAligned, mem_rd_req_valid_o |-> (mem_rd_req_o.addr[BeatShift-1:0] == '0),
              clk_i, rst_ni)
  `DGS_ASSERT_NEVER(BeatUnrequested, beat_fire && (outstanding_q == '0), clk_i, rst_ni)
  `DGS_ASSERT(
      GeoHold,
      (geo_valid_o && !geo_ready_i && !job_flush_i) |=> (job_flush_i || (geo_valid_o && $stable
      (geo_o))), clk_i, rst_ni)
  `DGS_ASSERT(ShHold,
              (sh_valid_o && !sh_ready_i && !job_flush_i) |=> (job_flush_i || (sh_valid_o && $stable
              (sh_o))), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(RecordOverrun, rec_valid_q && (rec_count_q > job_q.gauss_count), clk_i, rst_ni)

endmodule
