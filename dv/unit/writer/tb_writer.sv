// Tile writer testbench: formats, planes, clipping, backpressure, rate, error responses and flush.
module tb_writer;
  import dgs_pkg::*;

  localparam int unsigned Watchdog = 30000;
  localparam int unsigned NumTiles = 8;
  localparam int unsigned NumRows = NumTiles * 16;

  // PORT BEHAVIOUR PER JOB
  typedef struct {
    int unsigned req_ready_pct;
    int unsigned beat_ready_pct;
    int unsigned resp_min;
    int unsigned resp_max;
    int unsigned max_in_flight;   // accepted requests without a response
    int unsigned err_pct;
    int unsigned pix_valid_pct;
  } port_cfg_t;

  port_cfg_t cfg;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  job_t job;
  logic job_start = 1'b0, job_flush = 1'b0;
  logic idle, pix_valid, pix_ready, job_done, perf_tile;
  pix_row_t pix;
  logic req_valid, req_ready, beat_valid, beat_ready, resp_valid, resp_err;
  wr_req_t req;
  wr_beat_t beat;
  logic [WrOutstandingW-1:0] outstanding;

  dgs_tile_writer u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .job_i               (job),
      .job_start_i         (job_start),
      .job_flush_i         (job_flush),
      .idle_o              (idle),
      .pix_valid_i         (pix_valid),
      .pix_ready_o         (pix_ready),
      .pix_i               (pix),
      .mem_wr_req_valid_o  (req_valid),
      .mem_wr_req_ready_i  (req_ready),
      .mem_wr_req_o        (req),
      .mem_wr_valid_o      (beat_valid),
      .mem_wr_ready_i      (beat_ready),
      .mem_wr_beat_o       (beat),
      .mem_wr_resp_valid_i (resp_valid),
      .mem_wr_resp_err_i   (resp_err),
      .mem_wr_outstanding_i(outstanding),
      .job_done_o          (job_done),
      .perf_tile_o         (perf_tile)
  );

  int unsigned errors;

  // binary32 conversions by bit manipulation, since not every simulator keeps shortreal
  function automatic logic [31:0] f32(input real x);
    logic [63:0] d;
    logic [28:0] rest;
    logic [31:0] b;
    int e;
    d = $realtobits(x);
    e = int'(d[62:52]) - 1023 + 127;
    if (d[62:52] == 11'd0 || e <= 0) return {d[63], 31'b0};
    if (e >= 255) return {d[63], 8'hff, 23'b0};
    b = {d[63], 8'(e), d[51:29]};
    rest = d[28:0];
    if (rest[28] && ((rest[27:0] != 0) || b[0])) b = b + 1;
    return b;
  endfunction

  function automatic real from32(input logic [31:0] b);
    if (b[30:23] == 8'd0) return 0.0;
    return $bitstoreal({b[31], 11'(int'(b[30:23]) - 127 + 1023), b[22:0], 29'b0});
  endfunction

  function automatic real urand();
    return real'($urandom) / 4294967296.0;
  endfunction

  // MEMORY MODEL: bytes written, with a count per byte to catch double writes
  byte unsigned mem[longint unsigned];
  int unsigned writes[longint unsigned];
  wr_req_t pending[$];
  int unsigned resp_due[$];
  int unsigned beats_left;
  longint unsigned beat_addr;
  int unsigned accepted, responded, err_responses;
  int unsigned flush_reqs, flush_beats;
  int unsigned cycle_count;

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready) begin
        if (req.addr % ((req.len + 1) * 64) != 0) begin
          $error("burst at %h of %0d beats is not aligned to its size", req.addr, req.len + 1);
          errors++;
        end
        if ((req.addr / 4096) != ((req.addr + (req.len + 1) * 64 - 1) / 4096)) begin
          $error("burst at %h crosses 4 KB", req.addr);
          errors++;
        end
        pending.push_back(req);
        accepted++;
        if (job_flush) flush_reqs++;
      end
      if (beat_valid && beat_ready) begin
        if (job_flush) flush_beats++;
        if (beats_left == 0) begin
          if (pending.size() == 0) begin
            $error("beat without an accepted request");
            errors++;
          end else begin
            beats_left = pending[0].len + 1;
            beat_addr  = pending[0].addr;
          end
        end
        for (int k = 0; k < 64; k++) begin
          if (beat.strb[k]) begin
            mem[beat_addr+k] = beat.data[8*k+:8];
            writes[beat_addr+k]++;
          end
        end
        beat_addr += 64;
        beats_left--;
        if ((beats_left == 0) != beat.last) begin
          $error("last flag wrong at %h", beat_addr - 64);
          errors++;
        end
        if (beats_left == 0) begin
          void'(pending.pop_front());
          // in order, each burst answered its own delay after its last beat
          resp_due.push_back(cycle_count + $urandom_range(cfg.resp_max, cfg.resp_min));
        end
      end
      if (resp_valid) responded++;
      if (resp_valid && resp_err) err_responses++;
      resp_valid <= 1'b0;
      resp_err   <= 1'b0;
      if ((resp_due.size() != 0) && (resp_due[0] <= cycle_count)) begin
        void'(resp_due.pop_front());
        resp_valid <= 1'b1;
        resp_err   <= ($urandom_range(99, 0) < cfg.err_pct);
      end
      req_ready <= ($urandom_range(
          99, 0
      ) < cfg.req_ready_pct) && ((accepted - responded) < cfg.max_in_flight);
      beat_ready <= ($urandom_range(99, 0) < cfg.beat_ready_pct);
    end
  end

  assign outstanding = WrOutstandingW'(accepted - responded);

  // STIMULUS
  pix_row_t rows[NumTiles*16];
  real bg[4];

  function automatic int rgba8(input real x);
    if (x < 0.0) x = 0.0;
    if (x > 1.0) x = 1.0;
    return int'($floor(x * 255.0 + 0.5));
  endfunction

  // Full tiles, tiles clipped on the right, at the bottom and both, in both views
  localparam int unsigned TileX[NumTiles] = '{0, 2, 1, 1, 0, 2, 1, 0};
  localparam int unsigned TileY[NumTiles] = '{0, 0, 1, 0, 0, 1, 0, 1};
  localparam bit TileView[NumTiles] = '{0, 1, 0, 0, 1, 0, 1, 0};
  int unsigned tile_x[NumTiles] = TileX;
  int unsigned tile_y[NumTiles] = TileY;
  bit tile_view[NumTiles] = TileView;

  task automatic make_rows();
    tile_t tile;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      tile = '0;
      tile.tx = 7'(tile_x[t]);
      tile.ty = 7'(tile_y[t]);
      tile.view = tile_view[t];
      tile.seq = tile_seq_t'(t);
      tile.last = (t == NumTiles - 1);
      for (int unsigned r = 0; r < 16; r++) begin
        rows[t*16+r].tile = tile;
        rows[t*16+r].row  = 4'(r);
        for (int unsigned c = 0; c < 16; c++) begin
          real tr;
          tr = (c == 3) ? 1.0 : urand();
          rows[t*16+r].pix[c].trans = f32(tr);
          rows[t*16+r].pix[c].red = f32(urand() * 1.2 * (1.0 - tr));
          rows[t*16+r].pix[c].green = f32(urand() * (1.0 - tr) - ((c == 5) ? 0.3 : 0.0));
          rows[t*16+r].pix[c].blue = f32((c == 3) ? 0.0 : urand() * (1.0 - tr));
          rows[t*16+r].pix[c].depth_sum = f32((c == 3) ? 0.0 : (2.0 + 8.0 * urand()) * (1.0 - tr));
        end
      end
    end
  endtask

  task automatic start_job(input bit fp16, input bit color_en, input bit depth_en,
                           input bit trans_en);
    mem.delete();
    writes.delete();
    job = '0;
    job.out_fmt = fp16 ? OutFp16 : OutRgba8;
    job.color_en = color_en;
    job.depth_en = depth_en;
    job.trans_en = trans_en;
    job.width = 11'd40;
    job.height = 11'd20;
    for (int ch = 0; ch < 4; ch++) begin
      bg[ch] = urand();
      job.background[ch] = f32(bg[ch]);
    end
    for (int v = 0; v < 2; v++) begin
      job.view[v].color_base   = 40'h10_0000 + 40'(v) * 40'h10_0000;
      job.view[v].color_stride = 32'd512;
      job.view[v].depth_base   = 40'h40_0000 + 40'(v) * 40'h10_0000;
      job.view[v].depth_stride = 32'd256;
      job.view[v].trans_base   = 40'h80_0000 + 40'(v) * 40'h10_0000;
      job.view[v].trans_stride = 32'd256;
    end
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
  endtask

  // Rows go in with random gaps. Accepted rows are counted, and the clocks
  // between the first and the last accepted row give the intake rate.
  int unsigned sent, first_accept, last_accept, jobs_done;

  bit rate_armed;

  always @(posedge clk) begin
    cycle_count++;
    if (pix_valid && pix_ready && !job_flush) begin
      if (rate_armed) first_accept = cycle_count;
      rate_armed  = 1'b0;
      last_accept = cycle_count;
    end
  end

  task automatic feed_rows(input int unsigned stop_at, output int unsigned cycles);
    cycles = 0;
    pix_valid <= 1'b0;
    while ((!job_done || sent < NumRows) && cycles < Watchdog &&
           (sent < stop_at || stop_at >= NumRows)) begin
      @(posedge clk);
      cycles++;
      if (pix_valid && pix_ready) sent++;
      if (sent < NumRows && (!pix_valid || pix_ready)) begin
        pix_valid <= ($urandom_range(
            99, 0
        ) < cfg.pix_valid_pct) && (sent + (pix_valid && pix_ready) < NumRows);
        pix <= rows[sent];
      end else if (sent >= NumRows) begin
        pix_valid <= 1'b0;
      end
    end
  endtask

  task automatic finish_job(input string name, input int unsigned cycles, input bit fp16,
                            input bit color_en, input bit depth_en, input bit trans_en);
    if (cycles >= Watchdog) begin
      $error("%s: watchdog, %0d rows sent, job_done %b", name, sent, job_done);
      errors++;
    end
    check(name, fp16, color_en, depth_en, trans_en);
    repeat (5) @(posedge clk);
    if (!idle) begin
      $error("%s: writer not idle after the job", name);
      errors++;
    end
  endtask

  task automatic run_job(input string name, input bit fp16, input bit color_en, input bit depth_en,
                         input bit trans_en);
    int unsigned cycles;
    start_job(fp16, color_en, depth_en, trans_en);
    sent = 0;
    feed_rows(NumRows, cycles);
    finish_job(name, cycles, fp16, color_en, depth_en, trans_en);
    jobs_done++;
  endtask

  // Intake rate with a port that never stalls: one row per beat of the row
  task automatic run_rate(input string name, input bit fp16, input bit color_en, input bit depth_en,
                          input bit trans_en, input int unsigned clocks_per_row);
    int unsigned span;
    rate_armed = 1'b1;
    run_job(name, fp16, color_en, depth_en, trans_en);
    span = last_accept - first_accept;
    $display("%s: %0d rows in %0d clocks, %0d clocks per row expected", name, NumRows, span + 1,
             clocks_per_row);
    if (span > (NumRows - 1) * clocks_per_row + 1) begin
      $error("%s: %0d clocks for %0d rows, expected %0d", name, span + 1, NumRows,
             (NumRows - 1) * clocks_per_row + 1);
      errors++;
    end
  endtask

  // Flush with write requests accepted and unanswered, requests queued and
  // rows in the format pipeline. Every accepted burst must be completed, no
  // request may be raised under the flush but the one already shown to the
  // memory port, which must not be withdrawn, idle must wait for the last
  // response, and job_done must stay low.
  task automatic run_flush(input string name, input int unsigned rows_before);
    int unsigned cycles;
    bit idle_early;
    start_job(1'b1, 1'b1, 1'b1, 1'b1);
    sent = 0;
    feed_rows(rows_before, cycles);
    while (!(req_valid && (pending.size() != 0) && (accepted != responded + pending.size())) &&
           cycles < Watchdog) begin
      @(posedge clk);
      cycles++;
    end
    flush_reqs  = 0;
    flush_beats = 0;
    job_flush <= 1'b1;
    pix_valid <= 1'b1;
    pix <= rows[sent];
    idle_early = 1'b0;
    cycles = 0;
    @(posedge clk);
    if (accepted == responded) begin
      $error("%s: no request outstanding at the flush", name);
      errors++;
    end
    while (!(idle && (accepted == responded) && (beats_left == 0) && (pending.size() == 0)) &&
           cycles < Watchdog) begin
      @(posedge clk);
      cycles++;
      if (idle && ((accepted != responded) || (pending.size() != 0))) begin
        if (!idle_early)
          $display(
              "%s: idle at %0t with %0d accepted, %0d responded, %0d pending",
              name,
              $time,
              accepted,
              responded,
              pending.size()
          );
        idle_early = 1'b1;
      end
      if (pix_valid && !pix_ready) begin
        $error("%s: row held under the flush", name);
        errors++;
      end
      if (job_done) begin
        $error("%s: job_done under the flush", name);
        errors++;
      end
    end
    pix_valid <= 1'b0;
    repeat (10) @(posedge clk);
    if (cycles >= Watchdog || !idle || idle_early || flush_reqs > 1 || beats_left != 0) begin
      $error("%s: idle %b (early %b), %0d requests under the flush, %0d beats of a burst missing",
             name, idle, idle_early, flush_reqs, beats_left);
      errors++;
    end
    $display("%s: flush after %0d rows, %0d beats sent under the flush, idle after %0d clocks",
             name, rows_before, flush_beats, cycles);
    job_flush <= 1'b0;
    @(posedge clk);
  endtask

  // Expected planes from real arithmetic on the row values
  task automatic check(input string name, input bit fp16, input bit color_en, input bit depth_en,
                       input bit trans_en);
    int unsigned checked, far;
    checked = 0;
    far = 0;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      for (int unsigned r = 0; r < 16; r++) begin
        for (int unsigned c = 0; c < 16; c++) begin
          pix_t p;
          int unsigned x, y, v;
          longint unsigned a;
          real tr, val[4];
          p = rows[t*16+r].pix[c];
          x = 16 * rows[t*16+r].tile.tx + c;
          y = 16 * rows[t*16+r].tile.ty + r;
          v = rows[t*16+r].tile.view;
          tr = from32(p.trans);
          val[0] = from32(p.red) + tr * bg[0];
          val[1] = from32(p.green) + tr * bg[1];
          val[2] = from32(p.blue) + tr * bg[2];
          val[3] = (1.0 - tr) + tr * bg[3];
          a = job.view[v].color_base + y * job.view[v].color_stride + x * (fp16 ? 8 : 4);
          if (x >= 40 || y >= 20 || !color_en) begin
            for (int k = 0; k < (fp16 ? 8 : 4); k++) begin
              if (writes.exists(a + k)) begin
                $error("%s: pixel %0d,%0d of a disabled plane or outside the viewport was written",
                       name, x, y);
                errors++;
                break;
              end
            end
            if (x >= 40 || y >= 20) continue;
          end
          checked++;
          for (int ch = 0; ch < (color_en ? 4 : 0); ch++) begin
            if (fp16) begin
              logic [15:0] h;
              real got, tol;
              h   = {mem[a+2*ch+1], mem[a+2*ch]};
              got = from32({h[15], h[14:10] == 0 ? 8'd0 : 8'(h[14:10] + 112), h[9:0], 13'b0});
              // two binary16 ulps, or the flush threshold near zero
              tol = 0.002 * ((val[ch] < 0.0) ? -val[ch] : val[ch]) + 1.3e-4;
              if ((got - val[ch] > tol) || (val[ch] - got > tol)) far++;
            end else begin
              int e, g;
              e = rgba8(val[ch]);
              g = mem[a+ch];
              if (g - e > 1 || e - g > 1) far++;
            end
            if (!writes.exists(a + (fp16 ? 2 * ch : ch)) || writes[a+(fp16?2*ch : ch)] != 1) far++;
          end
          if (trans_en) begin
            a = job.view[v].trans_base + y * job.view[v].trans_stride + x * 4;
            if ({mem[a+3], mem[a+2], mem[a+1], mem[a]} != p.trans) far++;
          end
          if (depth_en) begin
            real exp_depth, got;
            a = job.view[v].depth_base + y * job.view[v].depth_stride + x * 4;
            exp_depth = (tr == 1.0) ? 0.0 : from32(p.depth_sum) / (1.0 - tr);
            got = from32({mem[a+3], mem[a+2], mem[a+1], mem[a]});
            if ((got - exp_depth > 1e-5 * exp_depth + 1e-9) || (exp_depth - got > 1e-5 * exp_depth + 1e-9)) begin
              far++;
              if (far < 5)
                $display("depth at %0d,%0d: got %g expected %g, T %g", x, y, got, exp_depth, tr);
            end
          end
        end
      end
    end
    $display("%s: fp16=%0d color=%0d depth=%0d trans=%0d, %0d pixels checked, %0d mismatches",
             name, fp16, color_en, depth_en, trans_en, checked, far);
    if (far != 0) errors++;
  endtask

  int unsigned tiles_counted;
  always @(posedge clk) if (perf_tile) tiles_counted++;

  localparam port_cfg_t Random = '{60, 70, 5, 40, MaxWritesInFlight, 0, 80};
  // Few writes in flight and slow responses hold requests back for long stretches
  localparam port_cfg_t Stall = '{100, 50, 20, 80, 4, 0, 90};
  localparam port_cfg_t Errors = '{60, 70, 5, 40, MaxWritesInFlight, 30, 80};
  localparam port_cfg_t Open = '{100, 100, 5, 10, MaxWritesInFlight, 0, 100};

  initial begin
    errors = 0;
    accepted = 0;
    responded = 0;
    err_responses = 0;
    beats_left = 0;
    tiles_counted = 0;
    jobs_done = 0;
    cycle_count = 0;
    pix_valid = 1'b0;
    pix = '0;
    req_ready = 1'b0;
    beat_ready = 1'b0;
    resp_valid = 1'b0;
    resp_err = 1'b0;
    job = '0;
    cfg = Random;
    make_rows();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // FORMATS AND PLANES
    run_job("rgba8 all planes", 1'b0, 1'b1, 1'b1, 1'b1);
    run_job("fp16 all planes", 1'b1, 1'b1, 1'b1, 1'b1);
    run_job("rgba8 colour", 1'b0, 1'b1, 1'b0, 1'b0);
    run_job("fp16 colour trans", 1'b1, 1'b1, 1'b0, 1'b1);

    // BACKPRESSURE ON SEVERAL PLANES
    cfg = Stall;
    run_job("stall rgba8 all planes", 1'b0, 1'b1, 1'b1, 1'b1);
    run_job("stall fp16 all planes", 1'b1, 1'b1, 1'b1, 1'b1);
    run_job("stall depth trans", 1'b0, 1'b0, 1'b1, 1'b1);

    // ERROR RESPONSES
    cfg = Errors;
    run_job("error responses", 1'b0, 1'b1, 1'b1, 1'b1);
    if (err_responses == 0) begin
      $error("no response carried the error flag");
      errors++;
    end

    // INTAKE RATE
    cfg = Open;
    run_rate("rate rgba8 colour", 1'b0, 1'b1, 1'b0, 1'b0, 1);
    run_rate("rate fp16 colour", 1'b1, 1'b1, 1'b0, 1'b0, 2);
    run_rate("rate rgba8 all planes", 1'b0, 1'b1, 1'b1, 1'b1, 3);
    run_rate("rate fp16 all planes", 1'b1, 1'b1, 1'b1, 1'b1, 4);
    if (tiles_counted != jobs_done * NumTiles) begin
      $error("perf_tile counted %0d tiles in %0d jobs", tiles_counted, jobs_done);
      errors++;
    end

    // FLUSH
    cfg = Stall;
    run_flush("flush early", 12);
    run_flush("flush late", 70);
    cfg = Errors;
    run_flush("flush with error responses", 40);
    cfg = Random;
    run_job("after flush", 1'b0, 1'b1, 1'b1, 1'b1);

    if (errors == 0) $display("tb_writer: PASS, %0d clocks", cycle_count);
    else $fatal(1, "tb_writer: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
