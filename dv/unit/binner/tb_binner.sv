// Binner unit testbench: memory model, splat streams, band checks against the float64 reference.
// Testbench arithmetic mixes int, longint and field widths, and the models update
// their queues with blocking assignments at the clock edge.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off VARHIDDEN */
module tb_binner;
  import dgs_pkg::*;
  import binner_ref_pkg::*;
  import splat_gen_pkg::*;

  longint watchdog_cycles = 1_000_000;
  localparam longint PageBytes = 4096;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = !clk;

  // DUT PORTS
  job_t job;
  logic job_start, job_flush, idle;
  logic proj_valid, proj_ready, color_valid, color_ready;
  proj_t  proj;
  color_t color;
  logic rd_req_valid, rd_req_ready, rd_valid, rd_ready;
  rd_req_t  rd_req;
  rd_beat_t rd_beat;
  logic wr_req_valid, wr_req_ready, wr_valid, wr_ready, wr_resp_valid, wr_resp_err;
  wr_req_t wr_req;
  wr_beat_t wr_beat;
  logic [WrOutstandingW-1:0] wr_outstanding;
  logic band_valid, band_ready, release_valid, release_half;
  band_t band;
  logic mem_err_seen, err_keybuf, err_internal, perf_pass1, perf_band;
  logic [3:0] perf_keys;

  // Write-combining sets per bank, overridden only for the buffer-size runs at full size
`ifndef TB_WCB_SETS
  `define TB_WCB_SETS 16
`endif

  dgs_binner #(
      .WcbSets(`TB_WCB_SETS)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .job_i               (job),
      .job_start_i         (job_start),
      .job_flush_i         (job_flush),
      .idle_o              (idle),
      .proj_valid_i        (proj_valid),
      .proj_ready_o        (proj_ready),
      .proj_i              (proj),
      .color_valid_i       (color_valid),
      .color_ready_o       (color_ready),
      .color_i             (color),
      .mem_rd_req_valid_o  (rd_req_valid),
      .mem_rd_req_ready_i  (rd_req_ready),
      .mem_rd_req_o        (rd_req),
      .mem_rd_valid_i      (rd_valid),
      .mem_rd_ready_o      (rd_ready),
      .mem_rd_beat_i       (rd_beat),
      .mem_wr_req_valid_o  (wr_req_valid),
      .mem_wr_req_ready_i  (wr_req_ready),
      .mem_wr_req_o        (wr_req),
      .mem_wr_valid_o      (wr_valid),
      .mem_wr_ready_i      (wr_ready),
      .mem_wr_beat_o       (wr_beat),
      .mem_wr_resp_valid_i (wr_resp_valid),
      .mem_wr_resp_err_i   (wr_resp_err),
      .mem_wr_outstanding_i(wr_outstanding),
      .band_valid_o        (band_valid),
      .band_ready_i        (band_ready),
      .band_o              (band),
      .release_valid_i     (release_valid),
      .release_half_i      (release_half),
      .mem_err_seen_i      (mem_err_seen),
      .err_keybuf_o        (err_keybuf),
      .err_internal_o      (err_internal),
      .perf_pass1_o        (perf_pass1),
      .perf_keys_o         (perf_keys),
      .perf_band_o         (perf_band)
  );

  int errors = 0;
  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR t=%0t: %s", $time, msg);
  endtask

  // MEMORY MODEL: random latency and backpressure, in-order return
  bit [511:0] mem[longint];
  int lat_min = 20, lat_max = 150;
  int stall_pct = 20;
  bit fixed_latency = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit aligned_burst(input longint addr, input int beats);
    if (!(beats == 1 || beats == 2 || beats == 4 || beats == 8 || beats == 16)) return 0;
    if (addr % (64 * beats) != 0) return 0;
    if ((addr / PageBytes) != ((addr + 64 * beats - 1) / PageBytes)) return 0;
    return 1;
  endfunction

  // writes
  typedef struct {
    longint addr;
    int beats;
  } wreq_t;
  wreq_t wq[$];
  longint resp_due[$];
  longint last_resp_due = 0;
  int wr_beat_idx = 0;
  int writes_in_keybuf = 0;
  longint keybuf_lo, keybuf_hi;
  int burst_hist[17];

  // The memory port lets 32 writes of the whole block be in flight; wr_limit models that bound
  int wr_limit = 0;
  int wr_in_flight = 0;
  always @(posedge clk) begin
    wr_in_flight = wr_in_flight + ((wr_req_valid && wr_req_ready) ? 1 : 0) - (wr_resp_valid ? 1 : 0);
    wr_req_ready <= rst_n && ($urandom_range(
        0, 99
    ) >= stall_pct) && (wr_limit == 0 || wr_in_flight < wr_limit);
    wr_ready <= rst_n && ($urandom_range(0, 99) >= stall_pct);
  end

  always @(posedge clk) begin
    if (rst_n && wr_req_valid && wr_req_ready) begin
      wreq_t w;
      w.addr  = longint'(wr_req.addr);
      w.beats = int'(wr_req.len) + 1;
      if (!aligned_burst(w.addr, w.beats))
        fail($sformatf("write burst addr %h beats %0d not aligned to its size", w.addr, w.beats));
      if (w.addr >= keybuf_lo && w.addr < keybuf_hi) writes_in_keybuf++;
      burst_hist[w.beats]++;
      wq.push_back(w);
    end
    if (rst_n && wr_valid && wr_ready) begin
      longint line;
      if (wq.size() == 0) begin
        fail("write beat without request");
      end else begin
        line = wq[0].addr / 64 + wr_beat_idx;
        for (int b = 0; b < 64; b++) begin
          if (wr_beat.strb[b]) mem[line][b*8+:8] = wr_beat.data[b*8+:8];
        end
        if (wr_beat.last != (wr_beat_idx == wq[0].beats - 1)) fail("write last flag misplaced");
        if (wr_beat_idx == wq[0].beats - 1) begin
          longint due;
          due = cycle + (fixed_latency ? 150 : $urandom_range(lat_min, lat_max));
          if (due <= last_resp_due) due = last_resp_due + 1;
          last_resp_due = due;
          resp_due.push_back(due);
          void'(wq.pop_front());
          wr_beat_idx = 0;
        end else begin
          wr_beat_idx++;
        end
      end
    end
  end

  int outstanding = 0;
  always @(posedge clk) begin
    wr_resp_valid <= 0;
    wr_resp_err   <= 0;
    if (resp_due.size() > 0 && resp_due[0] <= cycle) begin
      wr_resp_valid <= 1;
      void'(resp_due.pop_front());
    end
  end
  always @(posedge clk) begin
    outstanding = outstanding + ((wr_req_valid && wr_req_ready) ? 1 : 0) - (wr_resp_valid ? 1 : 0);
    wr_outstanding <= WrOutstandingW'(outstanding);
  end

  // reads
  typedef struct {
    longint addr;
    int beats;
    longint due;
  } rreq_t;
  rreq_t rq[$];
  int rd_beat_idx = 0;
  longint last_rd_due = 0;
  int read_err_at = -1;  // beat number to return with err, -1 for none
  int read_beats_seen = 0;
  int band_handshakes = 0;
  int beats_driven = 0;

  always @(posedge clk) rd_req_ready <= rst_n && ($urandom_range(0, 99) >= stall_pct);

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) begin
      rreq_t r;
      r.addr  = longint'(rd_req.addr);
      r.beats = int'(rd_req.len) + 1;
      r.due   = cycle + (fixed_latency ? 150 : $urandom_range(lat_min, lat_max));
      if (r.due <= last_rd_due) r.due = last_rd_due + 1;
      last_rd_due = r.due;
      if (rd_req.narrow) fail("binner issued a narrow read");
      if (!aligned_burst(r.addr, r.beats))
        fail($sformatf("read burst addr %h beats %0d not aligned to its size", r.addr, r.beats));
      rq.push_back(r);
    end
  end

  always @(posedge clk) begin
    if (rst_n && rd_valid && rd_ready) begin
      read_beats_seen++;
      if (rd_beat.last) begin
        void'(rq.pop_front());
        rd_beat_idx = 0;
      end else begin
        rd_beat_idx++;
      end
    end
    rd_valid <= 0;
    if (rq.size() > 0 && rq[0].due <= cycle && (fixed_latency || $urandom_range(
            0, 99
        ) >= stall_pct) && !(rd_valid && rd_ready && rd_beat.last && rq.size() == 1)) begin
      int idx;
      longint line;
      idx = (rd_valid && rd_ready) ? (rd_beat.last ? 0 : rd_beat_idx) : rd_beat_idx;
      if (!(rd_valid && rd_ready && rd_beat.last)) begin
        line = rq[0].addr / 64 + idx;
        rd_valid <= 1;
        rd_beat.data <= mem.exists(line) ? mem[line] : '0;
        rd_beat.last <= (idx == rq[0].beats - 1);
        rd_beat.err <= (beats_driven == read_err_at);
        if (beats_driven == read_err_at) mem_err_seen <= 1;
        beats_driven++;
      end
    end
  end

  // SORTER SIDE: takes bands with backpressure, checks them, releases halves
  int band_stall_pct = 30;
  always @(posedge clk) band_ready <= rst_n && ($urandom_range(0, 99) >= band_stall_pct);

  // SCENE
  int n_gauss, n_views, width, height;
  real k_sigma = 3.0;
  rec2d_t exp_rec[2][$];
  int req_tiles[2][$][$];
  bit allow_tiles[2][$][int];
  int exp_count[2][MaxTiles][MaxTiles];
  longint keys_required = 0;

  function automatic rec2d_t pack_rec(input proj_t p, input color_t c);
    rec2d_t r;
    r.mean_x = p.mean_x;
    r.mean_y = p.mean_y;
    r.depth = p.depth;
    r.conic_a = to_float24(p.conic_a);
    r.conic_r = to_float24(p.conic_r);
    r.conic_e = to_float24(p.conic_e);
    r.opacity = to_ufloat19(p.opacity);
    r.red = to_ufloat19(c.rgb[0]);
    r.green = to_ufloat19(c.rgb[1]);
    r.blue = to_ufloat19(c.rgb[2]);
    r.radius = p.radius;
    r.valid = (p.cull == CullNone);
    return r;
  endfunction

  proj_t  proj_q [$];
  color_t color_q[$];

  // kind 0: measured-like, 1: wild mix, 2: needle set, 3: stereo pair in random order,
  // 4: stereo pair in Morton order of the view-0 mean
  typedef struct {
    int code;
    splat_t s;
  } ordered_t;
  ordered_t pair_scene[$];

  function automatic int morton(input int x, input int y);
    int m;
    m = 0;
    for (int b = 0; b < 12; b++) m |= (((x >> b) & 1) << (2 * b)) | (((y >> b) & 1) << (2 * b + 1));
    return m;
  endfunction

  // View 1 sees the same splat shifted by the disparity of a 0.064 baseline at fx = width
  function automatic splat_t right_view(input splat_t s);
    splat_t r;
    r   = s;
    r.u = s.u - width * 0.064 / s.depth;
    return r;
  endfunction

  // Small splat centred on tile (tx, ty), so it keys that tile only
  function automatic splat_t tile_splat(input int tx, input int ty, input real radius);
    splat_t s;
    real l1;
    s   = scene_splat(width, height, k_sigma);
    s.u = 16.0 * tx + urand(6.0, 10.0);
    s.v = 16.0 * ty + urand(6.0, 10.0);
    l1  = (radius / k_sigma) * (radius / k_sigma);
    set_cov(s, l1, l1 / urand(1.0, 2.0), urand(0.0, 3.14159265358979));
    return s;
  endfunction

  // SHARED BLOCKS
  // Tiles (0, ty) and (16, ty) sit in one bank and one set, and with tiles 2 to 15 of
  // the row empty their lists lie in one 256-byte block. A key of (16, ty) comes first,
  // then the keys of both tiles in random order. Tiles (1, ty) and (17, ty) form a
  // second such pair in some rows.
  splat_t tile_q[$];

  task automatic make_shared_blocks();
    int tiles[$];
    for (int ty = 0; ty < (height + 15) / 16; ty++) begin
      tiles.delete();
      repeat (1 + ty % 3) tiles.push_back(0);
      repeat (2 + ty % 2) tiles.push_back(16);
      if (ty % 4 != 1) begin
        repeat (ty % 2 + 1) tiles.push_back(1);
        repeat (2) tiles.push_back(17);
      end
      tiles.shuffle();
      tile_q.push_back(tile_splat(16, ty, 3.0));
      foreach (tiles[i]) tile_q.push_back(tile_splat(tiles[i], ty, 3.0));
    end
  endtask

  // Short lists of 1 to 4 keys, mostly in the first and last three columns of a 19-tile row
  // so that pairs 16 apart often share a block, and the keys of the whole view in random order
  task automatic make_sparse_tiles();
    for (int ty = 0; ty < (height + 15) / 16; ty++) begin
      for (int tx = 0; tx < (width + 15) / 16; tx++) begin
        if ($urandom_range(0, 99) < ((tx % 16 < 3) ? 60 : 4)) begin
          repeat ($urandom_range(1, 4)) tile_q.push_back(tile_splat(tx, ty, urand(2.0, 4.0)));
        end
      end
    end
    tile_q.shuffle();
  endtask

  task automatic make_scene(input int kind);
    splat_t s;
    tile_map_t req, alw;
    int tx_n, ty_n;
    tx_n = (width + 15) / 16;
    ty_n = (height + 15) / 16;
    pair_scene.delete();
    if (kind == 5 || kind == 6) begin
      tile_q.delete();
      if (kind == 5) make_shared_blocks();
      else make_sparse_tiles();
      n_gauss = tile_q.size();
    end
    if (kind == 3 || kind == 4) begin
      // Both storage orders hold the same splats
      process::self().srandom(14);
      for (int g = 0; g < n_gauss; g++) begin
        ordered_t o;
        o.s = scene_splat(width, height, k_sigma);
        o.code = morton(int'(o.s.u), int'(o.s.v));
        pair_scene.push_back(o);
      end
      if (kind == 4) pair_scene.sort(x) with (x.code);
    end
    proj_q.delete();
    color_q.delete();
    keys_required = 0;
    for (int v = 0; v < 2; v++) begin
      exp_rec[v].delete();
      req_tiles[v].delete();
      allow_tiles[v].delete();
    end
    for (int g = 0; g < n_gauss; g++) begin
      for (int v = 0; v < n_views; v++) begin
        proj_t p;
        color_t c;
        rec2d_t r;
        int need[$];
        bit al[int];
        bit last;
        int r0, r1, c0, c1;
        if (kind == 3 || kind == 4) s = (v == 0) ? pair_scene[g].s : right_view(pair_scene[g].s);
        else if (kind >= 5) s = (v == 0) ? tile_q[g] : right_view(tile_q[g]);
        else if (kind == 0) s = scene_splat(width, height, k_sigma);
        else if (kind == 1) s = wild_splat(width, height);
        else begin
          s = scene_splat(width, height, k_sigma);
          set_cov(s, 90000.0, 0.5, (g % 4) * 3.14159265358979 / 4.0 + 0.01 * v);
        end
        last = (g == n_gauss - 1) && (v == n_views - 1);
        p = to_proj(s, g, v[0], last, k_sigma);
        c = to_color(s, g, v[0], last);
        r = pack_rec(p, c);
        proj_q.push_back(p);
        color_q.push_back(c);
        exp_rec[v].push_back(r);
        if (r.valid) begin
          required(f32_real(r.mean_x), f32_real(r.mean_y), f24_real(r.conic_a), f24_real(r.conic_r),
                   f24_real(r.conic_e), r.radius, k_sigma, tx_n, ty_n, req);
          allowed(f32_real(r.mean_x), f32_real(r.mean_y), f24_real(r.conic_a), f24_real(r.conic_r),
                  f24_real(r.conic_e), r.radius, k_sigma, tx_n, ty_n, alw);
          bbox(f32_real(r.mean_y), r.radius, ty_n, r0, r1);
          bbox(f32_real(r.mean_x), r.radius, tx_n, c0, c1);
          for (int y = r0; y <= r1; y++) begin
            for (int x = c0; x <= c1; x++) begin
              if (req[y][x]) begin
                need.push_back(y * 128 + x);
                keys_required++;
              end
              if (alw[y][x]) al[y*128+x] = 1;
            end
          end
        end
        req_tiles[v].push_back(need);
        allow_tiles[v].push_back(al);
      end
    end
  endtask

  // STREAM DRIVERS, independent random gaps on the two streams
  int in_gap_pct = 10;
  task automatic drive_proj();
    foreach (proj_q[i]) begin
      while ($urandom_range(
          0, 99
      ) < in_gap_pct) begin
        proj_valid <= 0;
        @(posedge clk);
      end
      proj_valid <= 1;
      proj <= proj_q[i];
      @(posedge clk);
      while (!proj_ready) @(posedge clk);
    end
    proj_valid <= 0;
  endtask

  task automatic drive_color();
    foreach (color_q[i]) begin
      while (in_gap_pct != 0 && $urandom_range(
          0, 99
      ) < in_gap_pct + 10) begin
        color_valid <= 0;
        @(posedge clk);
      end
      color_valid <= 1;
      color <= color_q[i];
      @(posedge clk);
      while (!color_ready) @(posedge clk);
    end
    color_valid <= 0;
  endtask

  // BAND CHECKS
  int bands_seen;
  int expect_view, expect_row;
  int band_rows_hist[$];
  longint keys_seen = 0;
  bit job_done;
  int band_cap;
  longint half_bytes;
  longint row_bytes[2][MaxTiles];
  int band_first[$], band_rows[$], band_view[$];

  function automatic bit [63:0] rd64(input longint addr);
    longint line;
    line = addr / 64;
    if (!mem.exists(line)) return '0;
    return mem[line][(addr%64)*8+:64];
  endfunction

  task automatic check_band(input band_t b);
    longint base, end_max, prev_end;
    int tx_n, tiles;
    bit got[longint];
    tx_n  = (width + 15) / 16;
    tiles = tx_n * b.rows;
    base  = longint'(job.keybuf_base) + (b.half ? half_bytes : 0);
    if (b.half != bands_seen[0]) fail($sformatf("band %0d in half %0d", bands_seen, b.half));
    if (b.view != expect_view[0] || b.first_row != expect_row)
      fail($sformatf(
           "band %0d starts at view %0d row %0d, expected view %0d row %0d",
           bands_seen,
           b.view,
           b.first_row,
           expect_view,
           expect_row
           ));
    if (band_cap != 0 && b.rows > band_cap)
      fail($sformatf("band of %0d rows over cap %0d", b.rows, band_cap));
    prev_end = ((tiles * 8 + 63) / 64) * 64;
    end_max  = prev_end;
    for (int r = 0; r < b.rows; r++) begin
      longint rb;
      rb = 0;
      for (int x = 0; x < tx_n; x++) begin
        bit [63:0] e;
        longint off, cnt;
        int ty;
        ty  = b.first_row + r;
        e   = rd64(base + 8 * (r * tx_n + x));
        off = e[31:0];
        cnt = e[63:32];
        rb += ((cnt + 7) / 8) * 64;
        if (off % 64 != 0) fail($sformatf("list offset %h not 64-byte aligned", off));
        if (off < prev_end) fail($sformatf("list of tile (%0d,%0d) at %h overlaps", x, ty, off));
        prev_end = off + cnt * 8;
        if (prev_end > end_max) end_max = prev_end;
        for (int k = 0; k < cnt; k++) begin
          bit [63:0] key;
          int idx;
          longint tag;
          key = rd64(base + off + 8 * k);
          idx = key[31:0];
          if (idx >= n_gauss || !exp_rec[b.view][idx].valid) begin
            fail($sformatf("tile (%0d,%0d) holds bad key %h", x, ty, key));
            continue;
          end
          if (key[63:32] != exp_rec[b.view][idx].depth)
            fail($sformatf("key %h has wrong depth", key));
          tag = longint'(idx) * 16384 + ty * 128 + x;
          if (got.exists(tag))
            fail($sformatf("key of splat %0d twice in tile (%0d,%0d)", idx, x, ty));
          got[tag] = 1;
          if (!allow_tiles[b.view][idx].exists(ty * 128 + x))
            fail($sformatf("splat %0d keyed into tile (%0d,%0d) past the margin", idx, x, ty));
          keys_seen++;
          keys_view[b.view]++;
        end
      end
      row_bytes[b.view][b.first_row+r] = rb;
    end
    if (end_max > half_bytes)
      fail($sformatf("band %0d needs %0d bytes, half is %0d", bands_seen, end_max, half_bytes));
    // every required tile of every splat in these rows
    for (int idx = 0; idx < n_gauss; idx++) begin
      foreach (req_tiles[b.view][idx][j]) begin
        int t, ty;
        t  = req_tiles[b.view][idx][j];
        ty = t / 128;
        if (ty >= b.first_row && ty < b.first_row + b.rows) begin
          if (!got.exists(longint'(idx) * 16384 + t))
            fail($sformatf("splat %0d misses tile (%0d,%0d) in view %0d", idx, t % 128, ty, b.view
                 ));
        end
      end
    end
    band_first.push_back(b.first_row);
    band_rows.push_back(b.rows);
    band_view.push_back(b.view);
    expect_row = b.first_row + b.rows;
    if (expect_row == (height + 15) / 16) begin
      expect_row = 0;
      expect_view++;
    end
    if (b.last != (expect_view == n_views)) fail("band last flag wrong");
    bands_seen++;
  endtask

  // Greedy cuts: a band ends only at a view end, at the cap, or where the next row would not fit
  task automatic check_cuts();
    int tx_n;
    tx_n = (width + 15) / 16;
    for (int i = 0; i + 1 < band_first.size(); i++) begin
      longint need;
      int rows;
      if (band_view[i+1] != band_view[i]) continue;
      rows = band_rows[i] + 1;
      if (band_cap != 0 && band_rows[i] == band_cap) continue;
      need = ((rows * tx_n * 8 + 63) / 64) * 64;
      for (int r = 0; r < rows; r++) need += row_bytes[band_view[i]][band_first[i]+r];
      if (need <= half_bytes)
        fail($sformatf("band %0d closed early: %0d bytes fit in %0d", i, need, half_bytes));
    end
  endtask

  logic [1:0] half_held;
  always @(posedge clk) begin
    release_valid <= 0;
    if (rst_n && band_valid && band_ready) begin
      band_handshakes++;
      if (check_bands) check_band(band);
      half_held[band.half] = 1;
      fork
        automatic bit h = band.half;
        begin
          repeat ($urandom_range(1, 400)) @(posedge clk);
          release_valid <= 1;
          release_half  <= h;
          half_held[h] = 0;
          @(posedge clk);
          release_valid <= 0;
        end
      join_none
    end
  end

  // COUNTERS
  longint pass1_cycles, keys_perf, scan_cycles;
  longint scan_view_cycles[2], keys_view[2];
  bit keybuf_seen, internal_seen;
  always @(posedge clk) begin
    if (rst_n) begin
      if (perf_pass1) pass1_cycles++;
      keys_perf += perf_keys;
      if (dut.state_q == dut.StBandScan) begin
        scan_cycles++;
        scan_view_cycles[dut.band_cur.view]++;
      end
      if (err_keybuf) keybuf_seen = 1;
      if (err_internal) internal_seen = 1;
    end
  end

  // RECORDS, bit by bit after pass one
  task automatic check_records();
    for (int v = 0; v < n_views; v++) begin
      for (int g = 0; g < n_gauss; g++) begin
        longint addr;
        bit [255:0] got;
        addr = longint'(job.view[v].rec2d_base) + 32 * g;
        got  = {rd64(addr + 24), rd64(addr + 16), rd64(addr + 8), rd64(addr)};
        if (!exp_rec[v][g].valid) begin
          if (got[255]) fail($sformatf("culled record %0d of view %0d has valid set", g, v));
        end else if (got != exp_rec[v][g]) begin
          fail($sformatf("record %0d of view %0d: got %h expected %h", g, v, got, exp_rec[v][g]));
        end
      end
    end
  endtask

  // JOB RUN
  // mode 0: normal, 1: KEYBUF expected, 2: read error in pass two, 3: abort in pass one
  bit check_bands = 1;
  int abort_at;
  task automatic run_job(input string name, input int kind, input int gauss, input int views,
                         input int w, input int h, input longint keybuf_size, input int cap,
                         input int mode);
    longint start_cycle, p1_start;
    job = '0;
    n_gauss = gauss;
    n_views = views;
    width = w;
    height = h;
    band_cap = cap;
    job.gauss_count = GaussCntW'(gauss);
    job.view_count = 2'(views);
    job.width = ViewDimW'(w);
    job.height = ViewDimW'(h);
    job.k_sigma = binner_ref_pkg::f32_bits(k_sigma);
    job.band_cap = 8'(cap);
    job.keybuf_base = addr_t'(64'h20_0000_0000 + 256 * $urandom_range(0, 15) + 4096 - 256);
    job.keybuf_size = 32'(keybuf_size);
    job.view[0].rec2d_base = addr_t'(64'h10_0000_0000);
    job.view[1].rec2d_base = addr_t'(64'h10_0800_0000 + 1024 * $urandom_range(0, 7));
    half_bytes = keybuf_size / 2;
    keybuf_lo = longint'(job.keybuf_base);
    keybuf_hi = keybuf_lo + keybuf_size;
    writes_in_keybuf = 0;
    make_scene(kind);
    job.gauss_count = GaussCntW'(n_gauss);
    check_bands = (mode == 0);
    mem_err_seen <= 0;
    read_err_at = (mode == 2) ? beats_driven + 40 : -1;
    bands_seen = 0;
    expect_view = 0;
    expect_row = 0;
    keys_seen = 0;
    keys_perf = 0;
    pass1_cycles = 0;
    scan_cycles = 0;
    scan_view_cycles = '{0, 0};
    keys_view = '{0, 0};
    keybuf_seen = 0;
    internal_seen = 0;
    band_first.delete();
    band_rows.delete();
    band_view.delete();
    @(posedge clk);
    job_start <= 1;
    @(posedge clk);
    job_start <= 0;
    start_cycle = cycle;
    if (mode == 3) begin
      fork
        drive_proj();
        drive_color();
        begin
          if (!$value$plusargs("abort_at=%d", abort_at)) abort_at = $urandom_range(200, 2000);
          repeat (abort_at) @(posedge clk);
          job_flush <= 1;
        end
      join
      @(posedge clk);
      while (!idle) @(posedge clk);
      job_flush <= 0;
      if (wq.size() != 0 || resp_due.size() != 0 || rq.size() != 0)
        fail("traffic left after the flush");
    end else if (mode == 2) begin
      fork
        drive_proj();
        drive_color();
      join
      // The band with the dropped beat must finish without an INTERNAL error
      begin
        int first_band;
        first_band = band_handshakes;
        while (!(mem_err_seen && band_handshakes > first_band) && cycle - start_cycle < watchdog_cycles)
        @(posedge clk);
      end
      repeat ($urandom_range(1, 300)) @(posedge clk);
      job_flush <= 1;
      @(posedge clk);
      while (!idle) @(posedge clk);
      job_flush <= 0;
      if (!mem_err_seen) fail("no read error was injected");
      if (wq.size() != 0 || resp_due.size() != 0 || rq.size() != 0)
        fail("traffic left after the flush");
    end else if (mode == 1) begin
      fork
        drive_proj();
        drive_color();
      join
      while (!keybuf_seen && cycle - start_cycle < watchdog_cycles) @(posedge clk);
      repeat (5) @(posedge clk);
      job_flush <= 1;
      @(posedge clk);
      while (!idle) @(posedge clk);
      job_flush <= 0;
      if (!keybuf_seen) fail("no KEYBUF error");
      if (writes_in_keybuf != 0)
        fail($sformatf("%0d writes into the key buffer after KEYBUF", writes_in_keybuf));
    end else begin
      fork
        drive_proj();
        drive_color();
      join
      while (!(bands_seen > 0 && expect_view == n_views && idle) && cycle - start_cycle < watchdog_cycles)
      @(posedge clk);
      if (cycle - start_cycle >= watchdog_cycles) $fatal(1, "watchdog in job %s", name);
      check_records();
      check_cuts();
      if (keys_perf != keys_seen)
        fail($sformatf("perf keys %0d, lists hold %0d", keys_perf, keys_seen));
      if (keybuf_seen) fail("unexpected KEYBUF");
    end
    if (internal_seen) fail("INTERNAL error raised");
    while (half_held != 0) @(posedge clk);
    $display(
        "job %-10s G=%0d pass1=%0d cycles (%.2f per splat) bands=%0d keys=%0d required=%0d (+%.1f%%) scan=%0d cycles %.2f keys/clk total=%0d cycles",
        name, n_gauss * views, pass1_cycles, real'(pass1_cycles) / (n_gauss * views), bands_seen,
        keys_seen, keys_required, 100.0 * (keys_seen - keys_required) / (keys_required + 1e-9),
        scan_cycles, real'(keys_seen) / (scan_cycles + 1e-9), cycle - start_cycle);
    if (mode == 0) begin
      for (int v = 0; v < n_views; v++) begin
        $display("job %-10s view %0d: scan=%0d cycles keys=%0d %.2f keys/clk", name, v,
                 scan_view_cycles[v], keys_view[v],
                 real'(keys_view[v]) / (scan_view_cycles[v] + 1e-9));
      end
    end
  endtask

  initial begin
    string scene;
    job_start = 0;
    job_flush = 0;
    proj_valid = 0;
    color_valid = 0;
    mem_err_seen = 0;
    half_held = 0;
    job = '0;
    repeat (5) @(posedge clk);
    rst_n = 1;
    repeat (5) @(posedge clk);
    if ($value$plusargs("scene=%s", scene)) begin
      fixed_latency = 1;
      stall_pct = 0;
      in_gap_pct = 0;
      band_stall_pct = 0;
      run_job("measured", 0, ($test$plusargs("small") ? 4000 : 20000), 2, 256, 256, 64'h100_0000, 0,
              0);
    end else if ($test$plusargs("full")) begin
      int gauss;
      if (!$value$plusargs("gauss=%d", gauss)) gauss = 524288;
      fixed_latency = 1;
      stall_pct = 0;
      in_gap_pct = 0;
      band_stall_pct = 0;
      wr_limit = 32;
      watchdog_cycles = 200_000_000;
      $display("write-combining sets per bank: %0d", `TB_WCB_SETS);
      if (!$test$plusargs("morton_only"))
        run_job("random", 3, gauss, 2, 1440, 1440, 64'h800_0000, 0, 0);
      if (!$test$plusargs("random_only"))
        run_job("morton", 4, gauss, 2, 1440, 1440, 64'h800_0000, 0, 0);
    end else if ($test$plusargs("tail")) begin
      run_job("abort", 0, 3000, 2, 256, 256, 64'h100_0000, 0, 3);
      run_job("after", 0, 777, 2, 160, 144, 64'h8000, 0, 0);
    end else begin
      run_job("scene", 0, 3000, 2, 256, 256, 64'h100_0000, 0, 0);
      run_job("wild", 1, 300, 2, 1440, 1000, 64'h400_0000, 0, 0);
      run_job("needles", 2, 64, 1, 700, 720, 64'h100_0000, 0, 0);
      run_job("shared", 5, 0, 2, 288, 256, 64'h100_0000, 0, 0);
      run_job("sparse", 6, 0, 2, 304, 256, 64'h100_0000, 0, 0);
      run_job("sparse2", 6, 0, 2, 304, 512, 64'h100_0000, 0, 0);
      run_job("smallkb", 0, 2500, 2, 320, 256, 64'h1_0000, 0, 0);
      run_job("cap3", 0, 1001, 2, 256, 200, 64'h100_0000, 3, 0);
      run_job("keybuf", 0, 500, 2, 256, 256, 64'h200, 0, 1);
      run_job("again", 0, 999, 1, 200, 130, 64'h100_0000, 1, 0);
      run_job("readerr", 0, 1500, 2, 256, 256, 64'h100_0000, 0, 2);
      run_job("abort", 0, 3000, 2, 256, 256, 64'h100_0000, 0, 3);
      run_job("after", 0, 777, 2, 160, 144, 64'h8000, 0, 0);
    end
    $display("tb_binner: %0d errors", errors);
    if (errors != 0) $fatal(1, "tb_binner FAILED");
    $finish;
  end

  initial begin
    wait (cycle > 2 * watchdog_cycles);
    $fatal(1, "tb_binner watchdog");
  end

  // Formats, bursts
  final begin
    $display("write bursts by beats: 1:%0d 2:%0d 4:%0d 8:%0d 16:%0d", burst_hist[1], burst_hist[2],
             burst_hist[4], burst_hist[8], burst_hist[16]);
  end

endmodule
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on MULTIDRIVEN */
/* verilator lint_on MULTIDRIVENPROC */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on VARHIDDEN */
