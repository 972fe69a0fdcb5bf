// Testbench of the tile sorter with a client-port memory model and a stream checker.
`timescale 1ns / 1ps

module tb_sorter;
  import dgs_pkg::*;

  parameter int unsigned SortEntries = 4096;

  localparam int unsigned Watchdog = 400000;
  localparam longint unsigned KeybufBase = 64'h10_0000_0000;
  localparam longint unsigned KeybufSize = 64'h0040_0000;
  localparam int unsigned MaxSeq = 4096;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  job_t job;
  logic job_start = 1'b0, job_flush = 1'b0, idle;
  logic band_valid = 1'b0, band_ready;
  band_t band;
  logic release_valid, release_half;
  logic rd_req_valid, rd_req_ready = 1'b0;
  rd_req_t rd_req;
  logic rd_valid = 1'b0, rd_ready;
  rd_beat_t rd_beat;
  logic wr_req_valid, wr_valid;
  wr_req_t  wr_req;
  wr_beat_t wr_beat;
  logic [1:0] key_valid, key_ready = 2'b11;
  key_tok_t [1:0] key_tok;
  logic term_valid = 1'b0;
  tile_seq_t term_seq = '0;
  logic err_spill, err_listcap;

  always #1 clk = ~clk;

  dgs_sorter #(
      .SortEntries(SortEntries)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .job_i               (job),
      .job_start_i         (job_start),
      .job_flush_i         (job_flush),
      .idle_o              (idle),
      .band_valid_i        (band_valid),
      .band_ready_o        (band_ready),
      .band_i              (band),
      .release_valid_o     (release_valid),
      .release_half_o      (release_half),
      .mem_rd_req_valid_o  (rd_req_valid),
      .mem_rd_req_ready_i  (rd_req_ready),
      .mem_rd_req_o        (rd_req),
      .mem_rd_valid_i      (rd_valid),
      .mem_rd_ready_o      (rd_ready),
      .mem_rd_beat_i       (rd_beat),
      .mem_wr_req_valid_o  (wr_req_valid),
      .mem_wr_req_ready_i  (1'b1),
      .mem_wr_req_o        (wr_req),
      .mem_wr_valid_o      (wr_valid),
      .mem_wr_ready_i      (1'b1),
      .mem_wr_beat_o       (wr_beat),
      .mem_wr_resp_valid_i (1'b0),
      .mem_wr_resp_err_i   (1'b0),
      .mem_wr_outstanding_i('0),
      .key_valid_o         (key_valid),
      .key_ready_i         (key_ready),
      .key_tok_o           (key_tok),
      .term_valid_i        (term_valid),
      .term_seq_i          (term_seq),
      .err_spill_o         (err_spill)
  );

  // SETTINGS OF THE CURRENT PHASE
  int errors = 0;
  longint items_checked = 0;
  int tiles_ended = 0, tiles_dropped = 0;
  longint cycle = 0;
  int lat_min = 1, lat_max = 40;
  int req_ready_pct = 100, beat_gap_pct = 0, key_ready_pct = 100, term_pct = 0;

  always @(posedge clk) cycle <= cycle + 1;

  bit trace;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace) begin
      if (band_valid && band_ready) $display("%0d band %p", cycle, band);
      if (rd_req_valid && rd_req_ready)
        $display("%0d req %h len %0d", cycle, rd_req.addr, rd_req.len);
      if (rd_valid && rd_ready) $display("%0d beat last %0d", cycle, rd_beat.last);
      for (int p = 0; p < 2; p++)
      if (key_valid[p] && key_ready[p]) $display("%0d tok%0d %p", cycle, p, key_tok[p]);
      if (release_valid) $display("%0d release %0d", cycle, release_half);
    end
  end

  // MEMORY MODEL, in-order return per client
  logic [511:0] mem[longint unsigned];
  longint unsigned q_addr[$];
  int q_len[$];
  longint q_due[$];
  int beat_idx = 0;
  int outstanding_beats = 0;

  function automatic logic [511:0] mem_read(longint unsigned beat_addr);
    if (mem.exists(beat_addr)) return mem[beat_addr];
    return {8{64'hdead_beef_dead_beef}};
  endfunction

  function automatic void mem_write_key(longint unsigned byte_addr, logic [63:0] value);
    logic [511:0] line;
    line = mem_read(byte_addr >> 6);
    line[64*((byte_addr>>3)&7)+:64] = value;
    mem[byte_addr>>6] = line;
  endfunction

  always @(posedge clk) begin
    if (rd_req_valid && rd_req_ready) begin
      int beats;
      beats = int'(rd_req.len) + 1;
      if (rd_req.narrow || !(beats inside {1, 2, 4, 8, 16}) ||
          ((rd_req.addr & (40'(beats * 64) - 1)) != 0)) begin
        $error("bad read request addr %h len %0d narrow %0d", rd_req.addr, rd_req.len,
               rd_req.narrow);
        errors++;
      end
      for (int h = 0; h < 2; h++) begin
        if (half_free[h] && 64'(rd_req.addr) >= KeybufBase + longint'(h) * (KeybufSize / 2) &&
            64'(rd_req.addr) < KeybufBase + longint'(h + 1) * (KeybufSize / 2)) begin
          $error("read of half %0d after its release", h);
          errors++;
        end
      end
      q_addr.push_back(64'(rd_req.addr));
      q_len.push_back(beats);
      q_due.push_back(cycle + longint'($urandom_range(lat_max, lat_min)));
      outstanding_beats += beats;
    end
    if (rd_valid && rd_ready) begin
      outstanding_beats--;
      if (rd_beat.last) begin
        void'(q_addr.pop_front());
        void'(q_len.pop_front());
        void'(q_due.pop_front());
        beat_idx = 0;
      end else begin
        beat_idx++;
      end
    end
    rd_req_ready <= ($urandom_range(99) < req_ready_pct);
    if ((rd_valid && !rd_ready) || (q_addr.size() > 0 && q_due[0] <= cycle + 1 && $urandom_range(
            99
        ) >= beat_gap_pct)) begin
      rd_valid <= (q_addr.size() > 0);
      if (q_addr.size() > 0) begin
        rd_beat.data <= mem_read((q_addr[0] >> 6) + longint'(beat_idx));
        rd_beat.last <= (beat_idx == q_len[0] - 1);
        rd_beat.err  <= 1'b0;
      end
    end else begin
      rd_valid <= 1'b0;
    end
  end

  // JOB AND BAND DATA
  int n_bands;
  int band_first[16], band_rows[16], band_view[16];
  int next_band, next_seq, tiles_x, strip_h;
  bit half_free[2];
  int half_band[2];
  int band_tiles_first[16], band_tiles_count[16];

  tile_t exp_tile[MaxSeq];
  int exp_base[MaxSeq], exp_len[MaxSeq];
  longint unsigned exp_flat[$];
  bit tile_done[MaxSeq], tile_term[MaxSeq];
  int items_rx[MaxSeq], term_at[MaxSeq];
  longint t_start[MaxSeq], t_first[MaxSeq], t_end[MaxSeq];
  int gap_cycles[MaxSeq];
  longint t_band_taken[16];
  int list_mode = 0;
  bit pace = 0;
  int term_fixed = -1;
  int run_ahead = 192;
  longint idle_current = 0;
  int proc_count = 0;
  bit job_running = 0;
  int fixed_len = -1;
  int len_pool[$];

  function automatic longint unsigned make_key(int mode);
    logic [31:0] depth, index;
    index = 32'($urandom_range(MaxGaussians - 1));
    case (mode)
      0: depth = 32'($urandom_range(32'h7f7f_ffff, 32'h0080_0000));
      1: depth = 32'h4040_0000;
      2: begin
        depth = 32'h3f80_0000;
        index = 32'd77;
      end
      default: depth = 32'h4000_0000 + 32'($urandom_range(3));
    endcase
    return {depth, index};
  endfunction

  function automatic int pick_len();
    if (fixed_len >= 0) return fixed_len;
    if (len_pool.size() > 0 && $urandom_range(3) == 0) begin
      return len_pool[$urandom_range(len_pool.size()-1)];
    end
    return $urandom_range(200);
  endfunction

  // Writes table and lists of band b into its half and records the expected streams
  function automatic void build_band(int b);
    longint unsigned half_base, table_bytes, list_at;
    int rows, first, seq, ntiles, strip_top, strip_end, k;
    bit right;
    int order_x[$], order_y[$];
    half_base = KeybufBase + longint'(b % 2) * (KeybufSize / 2);
    rows = band_rows[b];
    first = band_first[b];
    ntiles = rows * tiles_x;
    table_bytes = ((longint'(ntiles) * 8 + 63) / 64) * 64;
    list_at = half_base + table_bytes;
    // visiting order
    right = 1;
    for (strip_top = first; strip_top < first + rows; strip_top += strip_h) begin
      strip_end = (strip_top + strip_h < first + rows) ? strip_top + strip_h : first + rows;
      for (k = 0; k < tiles_x; k++) begin
        int x;
        x = right ? k : tiles_x - 1 - k;
        if (k % 2 == 0) begin
          for (int y = strip_top; y < strip_end; y++) begin
            order_x.push_back(x);
            order_y.push_back(y);
          end
        end else begin
          for (int y = strip_end - 1; y >= strip_top; y--) begin
            order_x.push_back(x);
            order_y.push_back(y);
          end
        end
      end
      right = !right;
    end
    band_tiles_first[b] = next_seq;
    band_tiles_count[b] = ntiles;
    for (int i = 0; i < ntiles; i++) begin
      int t, len, mode;
      longint unsigned keys[$];
      seq = next_seq++;
      t = (order_y[i] - first) * tiles_x + order_x[i];
      len = pick_len();
      mode = (list_mode >= 0) ? list_mode : $urandom_range(3);
      for (int j = 0; j < len; j++) keys.push_back(make_key(mode));
      keys.shuffle();
      mem_write_key(half_base + longint'(t) * 8, {32'(len), 32'(list_at - half_base)});
      for (int j = 0; j < len; j++) mem_write_key(list_at + longint'(j) * 8, keys[j]);
      list_at += ((longint'(len) * 8 + 63) / 64) * 64;
      keys.sort();
      exp_base[seq] = exp_flat.size();
      exp_len[seq]  = len;
      foreach (keys[j]) exp_flat.push_back(keys[j]);
      exp_tile[seq].view = 1'(band_view[b]);
      exp_tile[seq].tx = 7'(order_x[i]);
      exp_tile[seq].ty = 7'(order_y[i]);
      exp_tile[seq].seq = 16'(seq);
      exp_tile[seq].last = (b == n_bands - 1) && (i == ntiles - 1);
      tile_done[seq] = 0;
      tile_term[seq] = 0;
      items_rx[seq] = 0;
      gap_cycles[seq] = 0;
      term_at[seq] = (len >= 2 && $urandom_range(99) < term_pct) ? $urandom_range(len - 1, 1) : -1;
      if (term_fixed > 0 && len > term_fixed) term_at[seq] = term_fixed;
    end
    if (list_at > half_base + KeybufSize / 2) $fatal(1, "testbench half overflow");
  endfunction

  // BINNER SIDE
  always @(posedge clk) begin
    if (band_valid && band_ready) begin
      t_band_taken[next_band] = cycle;
      next_band++;
      band_valid <= 1'b0;
    end else if (!band_valid && !job_flush && !job_start && job_running && next_band < n_bands &&
                 half_free[next_band%2]) begin
      build_band(next_band);
      half_free[next_band%2] = 0;
      half_band[next_band%2] = next_band;
      band.view <= 1'(band_view[next_band]);
      band.first_row <= 7'(band_first[next_band]);
      band.rows <= 7'(band_rows[next_band]);
      band.half <= 1'(next_band % 2);
      band.last <= (next_band == n_bands - 1);
      band_valid <= 1'b1;
    end
    if (release_valid) begin
      int b;
      b = half_band[release_half];
      if (half_free[release_half]) begin
        $error("release of half %0d that holds no band", release_half);
        errors++;
      end
      for (int s = band_tiles_first[b]; s < band_tiles_first[b] + band_tiles_count[b]; s++) begin
        if (!tile_done[s] && !tile_term[s]) begin
          $error("half %0d released before tile %0d finished", release_half, s);
          errors++;
          break;
        end
      end
      foreach (q_addr[i]) begin
        if (q_addr[i] >= KeybufBase + longint'(release_half) * (KeybufSize / 2) &&
            q_addr[i] < KeybufBase + longint'(release_half + 1) * (KeybufSize / 2)) begin
          $error("half %0d released with a read outstanding", release_half);
          errors++;
        end
      end
      half_free[release_half] = 1;
    end
  end

  // STREAM CHECKER AND RASTER SIDE
  int cur_tile;
  int last_seq[2];
  int in_tile[2];
  bit late_term_pending;
  int late_term_seq;

  always @(posedge clk) begin
    logic term_now;
    tile_seq_t term_s;
    term_now = 0;
    term_s   = '0;
    for (int p = 0; p < 2; p++) begin
      if (key_valid[p] && key_ready[p] && !job_flush) begin
        key_tok_t tk;
        int s;
        tk = key_tok[p];
        s  = int'(tk.tile.seq);
        if (s >= next_seq || int'(tk.tile.seq[0]) != p) begin
          $error("stream %0d token of unexpected tile %0d", p, s);
          errors++;
        end else begin
          case (tk.kind)
            TokStart: begin
              if (s != last_seq[p] + 2 || tk.tile != exp_tile[s]) begin
                $error("stream %0d start of tile %0d, expected seq %0d", p, s, last_seq[p] + 2);
                errors++;
              end
              if (last_seq[p] >= 0 && !tile_done[last_seq[p]] && !tile_term[last_seq[p]]) begin
                $error("tile %0d left unfinished on stream %0d", last_seq[p], p);
                errors++;
              end
              last_seq[p] = s;
              in_tile[p]  = s;
              t_start[s]  = cycle;
            end
            TokItem: begin
              if (in_tile[p] != s || items_rx[s] >= exp_len[s]) begin
                $error("stream %0d stray item of tile %0d", p, s);
                errors++;
              end else begin
                if (tk.key != exp_flat[exp_base[s]+items_rx[s]]) begin
                  $error("tile %0d item %0d is %h, expected %h", s, items_rx[s], tk.key,
                         exp_flat[exp_base[s]+items_rx[s]]);
                  errors++;
                end
                if (items_rx[s] == 0) t_first[s] = cycle;
                items_checked++;
                items_rx[s]++;
              end
            end
            default: begin
              if (in_tile[p] != s || items_rx[s] != exp_len[s] || tk.tile != exp_tile[s]) begin
                $error("stream %0d end of tile %0d after %0d of %0d items", p, s, items_rx[s],
                       exp_len[s]);
                errors++;
              end
              tile_done[s] = 1;
              tiles_ended++;
              t_end[s]   = cycle;
              in_tile[p] = -1;
              if (exp_len[s] >= 2) gap_cycles[s] = int'(t_end[s] - t_first[s]) - exp_len[s];
            end
          endcase
        end
      end
    end
    // raster cursor
    if (pace) begin
      // The raster takes one buffered key of the current tile per clock
      if (cur_tile < next_seq) begin
        if (proc_count < items_rx[cur_tile]) begin
          proc_count++;
        end else if (!tile_done[cur_tile] && (cur_tile > 0 || items_rx[0] > 0)) begin
          idle_current++;
        end
        if (term_at[cur_tile] >= 0 && proc_count >= term_at[cur_tile] && !tile_done[cur_tile]) begin
          term_now = 1;
          term_s = 16'(cur_tile);
          tile_term[cur_tile] = 1;
          tiles_dropped++;
          cur_tile++;
          proc_count = 0;
        end else if (tile_done[cur_tile] && proc_count == exp_len[cur_tile]) begin
          cur_tile++;
          proc_count = 0;
        end
      end
    end else begin
      while (cur_tile < next_seq && (tile_done[cur_tile] || tile_term[cur_tile])) cur_tile++;
      if (cur_tile < next_seq && term_at[cur_tile] >= 0 && items_rx[cur_tile] >= term_at[cur_tile]
          && !tile_done[cur_tile]) begin
        term_now = 1;
        term_s = 16'(cur_tile);
        tile_term[cur_tile] = 1;
        tiles_dropped++;
        if ($urandom_range(3) == 0) begin
          late_term_pending = 1;
          late_term_seq = cur_tile;
        end
      end else if (late_term_pending) begin
        term_now = 1;
        term_s = 16'(late_term_seq);
        late_term_pending = 0;
      end
    end
    term_valid <= term_now && !job_flush;
    term_seq   <= term_s;
    // With pacing the stream of the tile after the current one stops at the run-ahead cap
    for (int p = 0; p < 2; p++) begin
      int s_next;
      s_next = (in_tile[p] >= 0) ? in_tile[p] : last_seq[p] + 2;
      if (pace) begin
        key_ready[p] <= (s_next <= cur_tile) || (s_next < next_seq && items_rx[s_next] < run_ahead);
      end else begin
        key_ready[p] <= ($urandom_range(99) < key_ready_pct);
      end
    end

  end

  // WRITE PORT AND SPILL, unused in this build
  always @(posedge clk) begin
    if (rst_n && (wr_req_valid || wr_valid || err_spill)) begin
      $error("write request or spill error raised");
      errors++;
    end
  end

  // LISTCAP WATCH
  int listcap_seen = 0;
  always @(posedge clk) if (err_listcap) listcap_seen++;

  // JOB CONTROL
  task automatic start_job(int width, int height, int strip, int bands_wanted);
    int rows_left, first;
    job = '0;
    job.width = 11'(width);
    job.height = 11'(height);
    job.strip_height = 8'(strip);
    job.keybuf_base = 40'(KeybufBase);
    job.keybuf_size = 32'(KeybufSize);
    tiles_x = (width + 15) / 16;
    strip_h = strip;
    n_bands = 0;
    rows_left = (height + 15) / 16;
    first = 0;
    while (rows_left > 0) begin
      int r;
      r = (n_bands == bands_wanted - 1) ? rows_left : $urandom_range(rows_left, 1);
      band_first[n_bands] = first;
      band_rows[n_bands] = r;
      band_view[n_bands] = 0;
      first += r;
      rows_left -= r;
      n_bands++;
    end
    next_band = 0;
    next_seq = 0;
    cur_tile = 0;
    proc_count = 0;
    last_seq[0] = -2;
    last_seq[1] = -1;
    in_tile[0] = -1;
    in_tile[1] = -1;
    late_term_pending = 0;
    half_free[0] = 1;
    half_free[1] = 1;
    exp_flat.delete();
    listcap_seen = 0;
    job_running  = 0;
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    job_running = 1;
  endtask

  task automatic wait_job(string name, output bit ok);
    longint t0;
    t0 = cycle;
    ok = 0;
    forever begin
      @(posedge clk);
      if (next_band == n_bands && half_free[0] && half_free[1] && idle && !band_valid) begin
        ok = 1;
        break;
      end
      if (listcap_seen > 0) break;
      if (cycle - t0 > Watchdog) begin
        $error("%s: watchdog after %0d cycles", name, Watchdog);
        errors++;
        break;
      end
    end
    if (ok) begin
      for (int s = 0; s < next_seq; s++) begin
        if (!tile_done[s] && !tile_term[s]) begin
          $error("%s: tile %0d never finished", name, s);
          errors++;
          ok = 0;
        end
      end
      if (outstanding_beats != 0) begin
        $error("%s: %0d beats outstanding at idle", name, outstanding_beats);
        errors++;
      end
    end
  endtask

  task automatic flush_job(string name);
    longint t0;
    t0 = cycle;
    job_flush  <= 1'b1;
    band_valid <= 1'b0;
    key_ready  <= 2'b11;
    repeat (2) @(posedge clk);
    if (!band_ready) begin
      $error("%s: no band taken under the flush", name);
      errors++;
    end
    while (!(idle && q_addr.size() == 0)) begin
      @(posedge clk);
      if (cycle - t0 > Watchdog) begin
        $error("%s: flush did not reach idle", name);
        errors++;
        break;
      end
    end
    job_flush <= 1'b0;
    next_band = n_bands;
    @(posedge clk);
  endtask

  task automatic set_traffic(bit stress);
    if (stress) begin
      lat_min = 1;
      lat_max = 200;
      req_ready_pct = 70;
      beat_gap_pct = 30;
      key_ready_pct = 60;
    end else begin
      lat_min = 20;
      lat_max = 20;
      req_ready_pct = 100;
      beat_gap_pct = 0;
      key_ready_pct = 100;
    end
  endtask

  // PHASES
  int table_len[$];
  longint table_ready[$], table_stream[$];
  int gap_total;
  longint t_pace0, t_pace1;

  initial begin
    bit ok;
    int jobs_done;
    int build_cap;
    jobs_done = 0;
    gap_total = 0;
    build_cap = SortEntries;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Cycles per list length, one tile per job, memory latency 20, no backpressure
    set_traffic(0);
    term_pct  = 0;
    list_mode = 0;
    for (int i = 0; i < 12; i++) begin
      automatic int lens[12] = '{1, 63, 64, 65, 128, 256, 414, 512, 1024, 1025, 2048, 4096};
      if (lens[i] > SortEntries) continue;
      fixed_len = lens[i];
      start_job(16, 16, 4, 1);
      wait_job("measure", ok);
      if (ok) begin
        table_len.push_back(lens[i]);
        table_ready.push_back(t_start[0] - t_band_taken[0]);
        table_stream.push_back(t_end[0] - t_start[0]);
        if (gap_cycles[0] != 0) begin
          $error("measure: %0d idle cycles inside a stream of %0d keys", gap_cycles[0] - 1 + 1,
                 lens[i]);
          errors++;
        end
      end
      jobs_done++;
    end

    // Back-to-back tiles without backpressure, one key per clock per stream
    fixed_len = -1;
    len_pool  = '{0, 1, 63, 64, 65, 300, 414};
    start_job(128, 64, 4, 1);
    wait_job("rate", ok);
    for (int s = 0; s < next_seq; s++) if (exp_len[s] >= 2) gap_total += gap_cycles[s];
    if (gap_total != 0) begin
      $error("rate: %0d idle cycles inside streams without backpressure", gap_total);
      errors++;
    end
    jobs_done++;

    // Lists of 414 keys that terminate after 177, paced by the raster, latency 150
    set_traffic(0);
    lat_min = 150;
    lat_max = 150;
    fixed_len = 414;
    term_fixed = 177;
    pace = 1;
    list_mode = 0;
    start_job(256, 64, 4, 1);
    t_pace0 = cycle;
    wait_job("terminating", ok);
    t_pace1 = cycle;
    pace = 0;
    term_fixed = -1;
    fixed_len = -1;
    jobs_done++;

    // Random and adversarial lists under stress, with termination
    set_traffic(1);
    for (int j = 0; j < 6; j++) begin
      int w, h, strip;
      w = 16 * $urandom_range(8, 1) - $urandom_range(15);
      h = 16 * $urandom_range(8, 1);
      strip = $urandom_range(5, 1);
      list_mode = -1;
      len_pool = '{0, 1, 63, 64, 65, 1024, SortEntries / 2, SortEntries};
      foreach (len_pool[k]) if (len_pool[k] > build_cap) len_pool[k] = build_cap;
      term_pct = (j == 0) ? 0 : 40;
      start_job(w, h, strip, $urandom_range(4, 1));
      wait_job("random", ok);
      jobs_done++;
    end

    // List above the sort entries, then a clean job
    set_traffic(1);
    len_pool.delete();
    fixed_len = SortEntries + 1;
    term_pct  = 0;
    start_job(16, 32, 4, 1);
    wait_job("listcap", ok);
    if (listcap_seen == 0) begin
      $error("listcap: no error for a list of %0d keys", SortEntries + 1);
      errors++;
    end
    flush_job("listcap");
    fixed_len = 100;
    start_job(48, 32, 2, 2);
    wait_job("after listcap", ok);
    jobs_done += 2;

    // Flush in the middle of a job, then a clean job
    fixed_len = -1;
    len_pool  = '{300};
    start_job(64, 64, 4, 2);
    repeat (3000) @(posedge clk);
    flush_job("flush");
    start_job(64, 32, 3, 2);
    wait_job("after flush", ok);
    jobs_done += 2;

    // Lists of S/2 and S keys
    set_traffic(0);
    len_pool.delete();
    for (int i = 0; i < 2; i++) begin
      fixed_len = (i == 0) ? SortEntries / 2 : SortEntries;
      start_job(16, 16, 4, 1);
      wait_job("long list", ok);
      if (listcap_seen > 0) begin
        $error("long list: a list of %0d keys raised LISTCAP", fixed_len);
        errors++;
        flush_job("long list");
      end
      jobs_done++;
    end

    $display(
        "terminating tiles: 64 tiles of 414 keys cut at 177, %0d cycles, %0d in which the raster found no key of its tile",
        t_pace1 - t_pace0, idle_current);
    $display("cycles per list (latency 20, no backpressure): keys, band to start, start to end");
    foreach (table_len[i]) begin
      $display("  %5d %6d %6d", table_len[i], table_ready[i], table_stream[i]);
    end
    $display(
        "tb_sorter: SortEntries %0d, %0d jobs, %0d tiles ended, %0d terminated, %0d keys checked, %0d errors",
        SortEntries, jobs_done, tiles_ended, tiles_dropped, items_checked, errors);
    if (errors != 0) $fatal(1, "tb_sorter failed");
    $finish;
  end

endmodule
