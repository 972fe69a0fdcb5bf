// Tile writer testbench: formats, planes, edge clipping, strobes and burst rules at the client port.
module tb_writer;
  import dgs_pkg::*;

  localparam int unsigned Watchdog = 200000;
  localparam int unsigned NumTiles = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  job_t job;
  logic job_start = 1'b0, job_flush = 1'b0;
  logic idle, pix_valid, pix_ready, job_done, perf_tile;
  pix_row_t pix;
  logic req_valid, req_ready, beat_valid, beat_ready, resp_valid;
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
      .mem_wr_resp_err_i   (1'b0),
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
  int unsigned resp_delay[$];
  int unsigned beats_left;
  longint unsigned beat_addr;
  int unsigned accepted, responded;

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
      end
      if (beat_valid && beat_ready) begin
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
          resp_delay.push_back($urandom_range(40, 5));
        end
      end
      if (resp_valid) responded++;
      resp_valid <= 1'b0;
      if (resp_delay.size() != 0) begin
        if (resp_delay[0] == 0) begin
          void'(resp_delay.pop_front());
          resp_valid <= 1'b1;
        end else begin
          resp_delay[0]--;
        end
      end
      req_ready  <= ($urandom_range(99, 0) < 60);
      beat_ready <= ($urandom_range(99, 0) < 70);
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

  task automatic make_rows();
    tile_t tile;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      tile = '0;
      case (t)
        0: begin
          tile.tx = 7'd0;
          tile.ty = 7'd0;
        end
        1: begin
          tile.tx = 7'd2;
          tile.ty = 7'd0;
        end
        default: begin
          tile.tx = 7'd1;
          tile.ty = 7'd1;
        end
      endcase
      tile.view = (t == 1);
      tile.seq  = tile_seq_t'(t);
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

  task automatic run_job(input bit fp16, input bit depth_en, input bit trans_en);
    int unsigned sent, cycles;
    mem.delete();
    writes.delete();
    job = '0;
    job.out_fmt = fp16 ? OutFp16 : OutRgba8;
    job.color_en = 1'b1;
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
    sent   = 0;
    cycles = 0;
    pix_valid <= 1'b0;
    while ((!job_done || sent < NumTiles * 16) && cycles < Watchdog) begin
      @(posedge clk);
      cycles++;
      if (pix_valid && pix_ready) sent++;
      if (sent < NumTiles * 16 && (!pix_valid || pix_ready)) begin
        pix_valid <= ($urandom_range(
            99, 0
        ) < 80) && (sent + (pix_valid && pix_ready) < NumTiles * 16);
        pix <= rows[sent];
      end else if (sent >= NumTiles * 16) begin
        pix_valid <= 1'b0;
      end
    end
    if (cycles >= Watchdog) begin
      $error("watchdog: %0d rows sent, job_done %b", sent, job_done);
      errors++;
    end
    check(fp16, depth_en, trans_en);
    repeat (5) @(posedge clk);
    if (!idle) begin
      $error("writer not idle after the job");
      errors++;
    end
  endtask

  // Expected planes from real arithmetic on the row values
  task automatic check(input bit fp16, input bit depth_en, input bit trans_en);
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
          if (x >= 40 || y >= 20) begin
            for (int k = 0; k < (fp16 ? 8 : 4); k++) begin
              if (writes.exists(a + k)) begin
                $error("pixel %0d,%0d outside the viewport was written", x, y);
                errors++;
                break;
              end
            end
            continue;
          end
          checked++;
          for (int ch = 0; ch < 4; ch++) begin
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
    $display("job fp16=%0d depth=%0d trans=%0d: %0d pixels checked, %0d mismatches", fp16,
             depth_en, trans_en, checked, far);
    if (far != 0) errors++;
  endtask

  int unsigned tiles_counted;
  always @(posedge clk) if (perf_tile) tiles_counted++;

  initial begin
    errors = 0;
    accepted = 0;
    responded = 0;
    beats_left = 0;
    tiles_counted = 0;
    pix_valid = 1'b0;
    pix = '0;
    req_ready = 1'b0;
    beat_ready = 1'b0;
    resp_valid = 1'b0;
    job = '0;
    make_rows();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    run_job(1'b0, 1'b1, 1'b1);
    run_job(1'b1, 1'b1, 1'b1);
    run_job(1'b0, 1'b0, 1'b0);
    run_job(1'b1, 1'b0, 1'b1);
    if (tiles_counted != 4 * NumTiles) begin
      $error("perf_tile counted %0d tiles", tiles_counted);
      errors++;
    end
    if (errors == 0) $display("tb_writer: PASS");
    else $fatal(1, "tb_writer: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
