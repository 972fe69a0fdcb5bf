// Testbench of the tile sorter with a client-port memory model and a stream checker.
`timescale 1ns / 1ps

module tb_sorter;
  import dgs_pkg::*;

  parameter int unsigned SortEntries = 4096;

  localparam longint unsigned KeybufBase = 64'h10_0000_0000;
  localparam longint unsigned KeybufSize = 64'h0100_0000;
  localparam longint unsigned SpillBase = 64'h20_0000_0040;  // one beat past a burst boundary
  localparam longint unsigned SpillSizeLarge = 64'h0400_0000;
  localparam int unsigned MaxSeq = 4096;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  job_t job;
  logic job_start = 1'b0, job_flush = 1'b0, idle;
  logic band_valid = 1'b0, band_ready;
  band_t band;
  logic release_valid, release_half;
  logic rd_req_valid, rd_req_ready, rd_req_roll = 1'b0;
  rd_req_t rd_req;
  logic rd_valid = 1'b0, rd_ready;
  rd_beat_t rd_beat;
  logic wr_req_valid, wr_valid, wr_req_ready = 1'b0, wr_ready = 1'b0;
  logic wr_resp_valid = 1'b0, wr_resp_err = 1'b0;
  wr_req_t wr_req;
  wr_beat_t wr_beat;
  int wr_out = 0;
  logic [1:0] key_valid, key_ready = 2'b11;
  key_tok_t [1:0] key_tok;
  logic term_valid = 1'b0;
  tile_seq_t term_seq = '0;
  logic err_spill;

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
      .mem_wr_req_ready_i  (wr_req_ready),
      .mem_wr_req_o        (wr_req),
      .mem_wr_valid_o      (wr_valid),
      .mem_wr_ready_i      (wr_ready),
      .mem_wr_beat_o       (wr_beat),
      .mem_wr_resp_valid_i (wr_resp_valid),
      .mem_wr_resp_err_i   (wr_resp_err),
      .mem_wr_outstanding_i(WrOutstandingW'(wr_out)),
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
  int wr_ready_pct = 100;
  int read_share = 0;  // beats the port may hold for the sorter, 0 for no limit
  longint watchdog = 400000;
  longint unsigned spill_size = SpillSizeLarge;

  always @(posedge clk) cycle <= cycle + 1;

  bit trace, trace_gaps;
  longint t_last_item[2];
  initial trace_gaps = $test$plusargs("gaps");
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
  int share_used = 0;
  int line_pending[longint unsigned];  // lines of write bursts without a response
  bit spill_written[longint unsigned];
  int rd_err_countdown = -1, wr_err_at = -1, wr_bursts = 0;
  longint rd_err_cycle = -1, wr_err_cycle = -1;
  longint unsigned pass_mark_addr = 0;
  longint pass_mark_cycle = -1;
  longint spill_beats_read = 0, spill_beats_written = 0;

  function automatic bit in_spill(longint unsigned addr);
    return addr >= SpillBase && addr < SpillBase + spill_size;
  endfunction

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
      if (in_spill(64'(rd_req.addr))) begin
        for (int k = 0; k < beats; k++) begin
          longint unsigned line;
          line = (64'(rd_req.addr) >> 6) + longint'(k);
          if (line_pending.exists(line) && line_pending[line] > 0) begin
            $error("run read of line %h before its write response", line << 6);
            errors++;
          end
          if (!spill_written.exists(line)) begin
            $error("run read of line %h that was never written", line << 6);
            errors++;
          end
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
    rd_req_roll <= ($urandom_range(99) < req_ready_pct);
    share_used  <= outstanding_beats;
    if ((rd_valid && !rd_ready) || (q_addr.size() > 0 && q_due[0] <= cycle + 1 && $urandom_range(
            99
        ) >= beat_gap_pct)) begin
      rd_valid <= (q_addr.size() > 0);
      if (q_addr.size() > 0) begin
        bit err;
        err = 0;
        if (in_spill(q_addr[0]) && !(rd_valid && !rd_ready)) begin
          spill_beats_read++;
          if (rd_err_countdown == 0) begin
            err = 1;
            rd_err_cycle = cycle;
          end
          if (rd_err_countdown >= 0) rd_err_countdown--;
        end
        if (!(rd_valid && !rd_ready)) begin
          rd_beat.data <= err ? {16{32'hbad0_bad0}} : mem_read(
              (q_addr[0] >> 6) + longint'(beat_idx)
          );
          rd_beat.last <= (beat_idx == q_len[0] - 1);
          rd_beat.err <= err;
        end
      end
    end else begin
      rd_valid <= 1'b0;
    end
  end

  // Like the port, a request is taken only when the share has room for all of its beats. A beat
  // counts here until the sorter takes it, a little longer than in the port.
  assign rd_req_ready = rd_req_roll &&
      ((read_share == 0) || (share_used + int'(rd_req.len) + 1 <= read_share));

  // WRITE MODEL, responses in request order after a random latency
  longint unsigned aw_addr[$];
  int aw_beats[$];
  int w_idx = 0;
  longint resp_due[$];
  bit resp_err[$];
  longint unsigned resp_addr[$];
  int resp_beats[$];

  always @(posedge clk) begin
    if (wr_req_valid && wr_req_ready) begin
      int beats;
      longint unsigned addr;
      beats = int'(wr_req.len) + 1;
      addr  = 64'(wr_req.addr);
      if (!(beats inside {1, 2, 4, 8, 16}) || ((addr & (64'(beats) * 64 - 1)) != 0)) begin
        $error("bad write request addr %h len %0d", addr, wr_req.len);
        errors++;
      end
      if (addr < SpillBase || addr + 64'(beats) * 64 > SpillBase + spill_size) begin
        $error("write of %h, %0d beats, outside the spill area", addr, beats);
        errors++;
      end
      if (pass_mark_addr != 0 && addr >= pass_mark_addr && pass_mark_cycle < 0) begin
        pass_mark_cycle = cycle;
      end
      for (int k = 0; k < beats; k++) begin
        longint unsigned line;
        line = (addr >> 6) + longint'(k);
        if (!line_pending.exists(line)) line_pending[line] = 0;
        line_pending[line]++;
      end
      aw_addr.push_back(addr);
      aw_beats.push_back(beats);
      resp_addr.push_back(addr);
      resp_beats.push_back(beats);
      resp_due.push_back(-1);
      resp_err.push_back(wr_bursts == wr_err_at);
      wr_bursts++;
      wr_out++;
    end
    if (wr_valid && wr_ready) begin
      if (aw_addr.size() == 0) begin
        $error("write beat without a burst");
        errors++;
      end else begin
        longint unsigned line;
        line = (aw_addr[0] >> 6) + longint'(w_idx);
        if (wr_beat.strb != '1 || wr_beat.last != (w_idx == aw_beats[0] - 1)) begin
          $error("write beat %0d of burst %h has strobes %h last %0d", w_idx, aw_addr[0],
                 wr_beat.strb, wr_beat.last);
          errors++;
        end
        mem[line] = wr_beat.data;
        spill_written[line] = 1;
        spill_beats_written++;
        if (w_idx == aw_beats[0] - 1) begin
          for (int i = 0; i < resp_due.size(); i++) begin
            if (resp_due[i] < 0) begin
              resp_due[i] = cycle + longint'($urandom_range(lat_max, lat_min));
              break;
            end
          end
          void'(aw_addr.pop_front());
          void'(aw_beats.pop_front());
          w_idx = 0;
        end else begin
          w_idx++;
        end
      end
    end
    wr_resp_valid <= 1'b0;
    wr_resp_err   <= 1'b0;
    if (resp_due.size() > 0 && resp_due[0] >= 0 && resp_due[0] <= cycle) begin
      wr_resp_valid <= 1'b1;
      wr_resp_err   <= resp_err[0];
      if (resp_err[0]) wr_err_cycle = cycle;
      for (int k = 0; k < resp_beats[0]; k++) line_pending[(resp_addr[0]>>6)+longint'(k)]--;
      void'(resp_due.pop_front());
      void'(resp_err.pop_front());
      void'(resp_addr.pop_front());
      void'(resp_beats.pop_front());
    end
    // The outstanding count falls in the clock after the response
    if (wr_resp_valid) wr_out--;
    wr_req_ready <= ($urandom_range(99) < wr_ready_pct);
    wr_ready <= ($urandom_range(99) < wr_ready_pct);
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
  longint t_start[MaxSeq], t_first[MaxSeq], t_last[MaxSeq], t_end[MaxSeq];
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
  int len_seq[$];  // lengths of the next tiles, in tile order
  int term_seq_at[$];  // term points of the next tiles, -1 for none
  bit started[MaxSeq];
  int pass_term_seq = -1;
  longint term_cycle0 = -1;
  longint pass_term_delay = -1;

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

  // One key repeated from 6 before to 6 after every multiple of 64, and the same key at every
  // multiple of 256, so that the loader puts equal keys into different runs and chunks
  function automatic void copy_across_runs(ref longint unsigned keys[$]);
    longint unsigned run_key, group_key;
    run_key = make_key(0);
    for (int boundary = 64; boundary < keys.size(); boundary += 64) begin
      group_key = (boundary % 256 == 0) ? run_key : make_key(0);
      for (int j = boundary - 6; j <= boundary + 6 && j < keys.size(); j++) keys[j] = group_key;
    end
  endfunction

  function automatic int pick_len();
    if (len_seq.size() > 0) return len_seq.pop_front();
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
      for (int j = 0; j < len; j++) keys.push_back(make_key(mode >= 4 ? 0 : mode));
      // Mode 4 stores the list sorted, so the merge drains one run after the other
      if (mode == 4) keys.sort();
      else keys.shuffle();
      if (mode == 5) copy_across_runs(keys);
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
      started[seq] = 0;
      items_rx[seq] = 0;
      gap_cycles[seq] = 0;
      term_at[seq] = (len >= 2 && $urandom_range(99) < term_pct) ? $urandom_range(len - 1, 1) : -1;
      if (term_fixed > 0 && len > term_fixed) term_at[seq] = term_fixed;
      if (term_seq_at.size() > 0) term_at[seq] = term_seq_at.pop_front();
      t_start[seq] = -1;
      t_first[seq] = -1;
      t_last[seq]  = -1;
      t_end[seq]   = -1;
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
              int e;
              // A long tile dropped while its runs were merged never starts
              e = last_seq[p] + 2;
              while (e < s && tile_term[e] && !started[e]) e += 2;
              if (s != e || tk.tile != exp_tile[s]) begin
                $error("stream %0d start of tile %0d, expected seq %0d", p, s, e);
                errors++;
              end
              started[s] = 1;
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
                if (trace_gaps && items_rx[s] > 0 && t_last_item[p] != cycle - 1)
                  $display(
                      "%0d gap of %0d before item %0d of tile %0d",
                      cycle,
                      cycle - t_last_item[p] - 1,
                      items_rx[s],
                      s
                  );
                t_last_item[p] = cycle;
                t_last[s] = cycle;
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
    // Term for a long tile at a set delay after its first spill-pass write
    if (!term_now && pass_term_delay >= 0 && pass_mark_cycle >= 0 &&
        cycle >= pass_mark_cycle + pass_term_delay) begin
      term_now = 1;
      term_s = 16'(pass_term_seq);
      term_cycle0 = cycle;
      if (!tile_done[pass_term_seq] && !tile_term[pass_term_seq]) begin
        tile_term[pass_term_seq] = 1;
        tiles_dropped++;
      end
      pass_term_delay = -1;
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

  // SPILL ERROR WATCH
  int spill_seen = 0;
  bit expect_spill = 0;
  always @(posedge clk) begin
    if (err_spill) begin
      spill_seen++;
      if (!expect_spill) begin
        $error("SPILL raised with a spill area of %0d bytes", spill_size);
        errors++;
      end
    end
  end

  // SPILL PASSES
  // Passes are counted at each pass end of the spill unit, per long tile and for the cover point
  localparam int unsigned FinalRuns = 16;  // runs the final merge streams from

  int unsigned spill_passes = 0;
  int pass_count[int];
  int two_pass_hits = 0;
  int kill_pass = -1;  // passes ended before the last kill of the spill unit
  bit mark_pass_end = 0;  // the end of pass one sets the term mark

  always @(posedge clk) begin
    if (u_dut.u_spill.kill) kill_pass = spill_passes;
    if (mark_pass_end && u_dut.u_spill.phase_end && spill_passes == 0 && pass_mark_cycle < 0)
      pass_mark_cycle = cycle;
    if (u_dut.u_spill.long_valid_i) begin
      spill_passes <= 0;
    end else if (u_dut.u_spill.phase_end) begin
      spill_passes <= spill_passes + 1;
      if (spill_passes + 1 >= 2) two_pass_hits++;
      if (!pass_count.exists(int'(u_dut.u_spill.tile_q.seq)))
        pass_count[int'(u_dut.u_spill.tile_q.seq)] = 0;
      pass_count[int'(u_dut.u_spill.tile_q.seq)]++;
    end
  end

  cp_list_two_passes :
  cover property (@(posedge clk) u_dut.u_spill.phase_end && spill_passes + 1 >= 2);

  // Groups of 16 runs are merged until at most 16 runs remain
  function automatic int expected_passes(int len);
    int runs, passes;
    runs   = (len + SortEntries - 1) / SortEntries;
    passes = 0;
    while (runs > FinalRuns) begin
      runs = (runs + FinalRuns - 1) / FinalRuns;
      passes++;
    end
    return passes;
  endfunction

  // Every long tile that ended must have taken the passes its run count needs
  task automatic check_passes(string name);
    for (int s = 0; s < next_seq; s++) begin
      int seen;
      if (!tile_done[s] || exp_len[s] <= SortEntries) continue;
      seen = pass_count.exists(s) ? pass_count[s] : 0;
      $display("%s: tile %0d of %0d keys, %0d runs, %0d spill passes", name, s, exp_len[s],
               (exp_len[s] + SortEntries - 1) / SortEntries, seen);
      if (seen != expected_passes(exp_len[s])) begin
        $error("%s: tile %0d of %0d keys took %0d spill passes, expected %0d", name, s, exp_len[s],
               seen, expected_passes(exp_len[s]));
        errors++;
      end
    end
    pass_count.delete();
  endtask

  // JOB CONTROL
  task automatic start_job(int width, int height, int strip, int bands_wanted);
    int rows_left, first;
    job = '0;
    job.width = 11'(width);
    job.height = 11'(height);
    job.strip_height = 8'(strip);
    job.keybuf_base = 40'(KeybufBase);
    job.keybuf_size = 32'(KeybufSize);
    job.spill_base = 40'(SpillBase);
    job.spill_size = 32'(spill_size);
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
    spill_seen = 0;
    spill_written.delete();
    pass_mark_cycle = -1;
    rd_err_cycle = -1;
    wr_err_cycle = -1;
    wr_bursts = 0;
    job_running = 0;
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
      if (spill_seen > 0 || rd_err_cycle >= 0 || wr_err_cycle >= 0) break;
      // A stall ends the run, so that a hung design costs one watchdog only
      if (cycle - t0 > watchdog) $fatal(1, "%s: watchdog after %0d cycles", name, watchdog);
    end
    if (ok) begin
      for (int s = 0; s < next_seq; s++) begin
        if (!tile_done[s] && !tile_term[s]) begin
          $error("%s: tile %0d never finished", name, s);
          errors++;
          ok = 0;
        end
      end
      if (outstanding_beats != 0 || resp_due.size() != 0) begin
        $error("%s: %0d beats and %0d writes outstanding at idle", name, outstanding_beats,
               resp_due.size());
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
    while (!(idle && q_addr.size() == 0 && resp_due.size() == 0 && !wr_resp_valid)) begin
      @(posedge clk);
      if (cycle - t0 > watchdog) begin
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
  int jobs_done = 0;
  string long_report[$];
  string list_report[$];

  // One job of one tile row, tile i has list length lens[i]
  task automatic run_row(string name, int lens[$], output bit ok);
    len_seq = lens;
    start_job(16 * lens.size(), 16, 1, 1);
    wait_job(name, ok);
    len_seq.delete();
    jobs_done++;
  endtask

  // Stream figures of tile s
  function automatic string stream_figures(int s);
    return $sformatf(
        "%0d keys: band to start %0d, start to first key %0d, first key to end %0d, %0d idle clocks inside the stream",
        exp_len[s],
        t_start[s] - t_band_taken[0],
        t_first[s] - t_start[s],
        t_end[s] - t_first[s],
        gap_cycles[s]
    );
  endfunction

  // The control unit flushes a few clocks after it sees the memory error
  task automatic flush_after_error(string name);
    repeat ($urandom_range(20, 3)) @(posedge clk);
    flush_job(name);
  endtask

  task automatic clean_job(string name);
    bit ok;
    int lens[$];
    lens = '{300, SortEntries + 3, 0, 65};
    run_row(name, lens, ok);
    if (!ok) begin
      $error("%s: the job after did not end cleanly", name);
      errors++;
    end
  endtask

  task automatic set_spill_traffic(bit stress);
    set_traffic(stress);
    wr_ready_pct = stress ? 70 : 100;
    if (!stress) begin
      lat_min = 20;
      lat_max = 60;
    end
  endtask

  task automatic run_ci();
    bit ok;
    int build_cap;
    int lens[$];
    build_cap = SortEntries;

    // Cycles per list length, one tile per job, memory latency 20, no backpressure
    set_traffic(0);
    term_pct  = 0;
    list_mode = 0;
    for (int i = 0; i < 12; i++) begin
      automatic int lens12[12] = '{1, 63, 64, 65, 128, 256, 414, 512, 1024, 1025, 2048, 4096};
      if (lens12[i] > SortEntries) continue;
      fixed_len = lens12[i];
      start_job(16, 16, 4, 1);
      wait_job("measure", ok);
      if (ok) begin
        table_len.push_back(lens12[i]);
        table_ready.push_back(t_start[0] - t_band_taken[0]);
        table_stream.push_back(t_end[0] - t_start[0]);
        if (gap_cycles[0] != 0) begin
          $error("measure: %0d idle cycles inside a stream of %0d keys", gap_cycles[0], lens12[i]);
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

    // Random and adversarial lists under stress, with termination, long lists included
    set_spill_traffic(1);
    for (int j = 0; j < 6; j++) begin
      int w, h, strip;
      w = 16 * $urandom_range(8, 1) - $urandom_range(15);
      h = 16 * $urandom_range(8, 1);
      strip = $urandom_range(5, 1);
      list_mode = -1;
      len_pool = '{
          0,
          1,
          63,
          64,
          65,
          1024,
          SortEntries / 2,
          SortEntries,
          SortEntries + 1,
          2 * SortEntries + 5
      };
      foreach (len_pool[k]) if (len_pool[k] > 2 * build_cap + 5) len_pool[k] = build_cap;
      term_pct = (j == 0) ? 0 : 40;
      start_job(w, h, strip, $urandom_range(4, 1));
      wait_job("random", ok);
      jobs_done++;
    end
    term_pct = 0;
    len_pool.delete();

    // Pass tiles beside streams: a pass reads a bank that a merger streams from
    set_traffic(0);
    list_mode = 0;
    lens = '{
        SortEntries / 4,
        SortEntries / 2,
        SortEntries / 4,
        SortEntries / 2,
        SortEntries / 4,
        SortEntries / 2,
        SortEntries / 4,
        SortEntries / 2
    };
    run_row("pass beside stream", lens, ok);

    // Lists above the sort entries, under random latency and backpressure
    set_spill_traffic(1);
    list_mode = -1;
    for (int i = 0; i < 4; i++) begin
      automatic
      int
      long_lens[4] = '{SortEntries + 1, 2 * SortEntries, 16 * SortEntries, 16 * SortEntries + 1};
      lens = '{long_lens[i]};
      run_row("long list", lens, ok);
      if (ok) long_report.push_back(stream_figures(0));
    end

    // Two spill passes, over 256 runs
    if (SortEntries == 1024) begin
      set_spill_traffic(0);
      list_mode = 0;
      lens = '{256 * SortEntries + 1};
      watchdog = 3000000;
      run_row("two spill passes", lens, ok);
      watchdog = 400000;
      if (ok) long_report.push_back(stream_figures(0));
    end

    // Case S2, a long tile and a short one behind it, scaled to the build
    set_spill_traffic(0);
    lat_min = 150;
    lat_max = 150;
    list_mode = 0;
    lens = '{5000 * SortEntries / 4096, 400 * SortEntries / 4096};
    run_row("case S2", lens, ok);
    if (gap_cycles[0] != 0 || gap_cycles[1] != 0) begin
      $error("case S2: %0d and %0d idle clocks inside the streams", gap_cycles[0], gap_cycles[1]);
      errors++;
    end
    if (ok) begin
      long_report.push_back({"case S2 first tile, ", stream_figures(0)});
      long_report.push_back(
          $sformatf(
          "case S2 second tile starts %0d clocks after the first ends", t_start[1] - t_end[0]));
    end

    // A list stored sorted drains one run at a time, the hardest case for the leaf prefetch
    list_mode = 4;
    lens = '{16 * SortEntries};
    run_row("sorted long list", lens, ok);
    if (gap_cycles[0] != 0) begin
      $error("sorted long list: %0d idle clocks inside the stream", gap_cycles[0]);
      errors++;
    end
    if (ok) long_report.push_back({"stored sorted, ", stream_figures(0)});

    // The port's read share of 128 beats, short tiles around a list with a spill pass
    set_spill_traffic(1);
    list_mode = -1;
    read_share = 128;
    lens = '{300, 16 * SortEntries + 1, 65, 2 * SortEntries + 5, SortEntries / 2, 0, 414};
    run_row("read share", lens, ok);
    if (ok) long_report.push_back({"read share, ", stream_figures(1)});
    set_spill_traffic(0);
    lat_min = 150;
    lat_max = 150;
    list_mode = 4;
    lens = '{16 * SortEntries + 1, 300};
    run_row("read share sorted", lens, ok);
    if (gap_cycles[0] != 0) begin
      $error("read share sorted: %0d idle clocks inside the stream", gap_cycles[0]);
      errors++;
    end
    if (ok)
      long_report.push_back({"read share at latency 150, stored sorted, ", stream_figures(0)});
    read_share = 0;

    // Terms at random points of streaming merges, then short tiles that must be clean
    set_spill_traffic(1);
    list_mode = -1;
    term_pct = 100;
    lens = '{2 * SortEntries + 5, 3 * SortEntries + 1, 300, 17 * SortEntries, 100};
    run_row("term in merge", lens, ok);
    term_pct = 0;

    // Term at a random point of a spill pass
    for (int i = 0; i < 2; i++) begin
      set_spill_traffic(i == 1);
      lens = '{16 * SortEntries + 1, 300};
      pass_mark_addr = SpillBase + 8 * longint'(SortEntries) * 17;
      pass_term_seq = 0;
      pass_term_delay = longint'($urandom_range(16 * SortEntries));
      term_cycle0 = -1;
      run_row("term in pass", lens, ok);
      long_report.push_back($sformatf(
                            "term in pass: term %0d clocks after the first pass write, the tile %s",
                            term_cycle0 - pass_mark_cycle,
                            started[0] ? $sformatf(
                                "had started %0d clocks before", term_cycle0 - t_start[0]
                            ) : "never started"
                            ));
      if (started[0] && t_start[0] > term_cycle0 + 2) begin
        $error("term in pass: tile 0 started %0d clocks after its term", t_start[0] - term_cycle0);
        errors++;
      end
      pass_term_delay = -1;
      pass_mark_addr  = 0;
      if (!tile_term[0]) begin
        $error("term in pass: the long tile ended before the term");
        errors++;
      end
    end

    // Flush in the middle of a streaming merge and of a spill pass
    set_spill_traffic(1);
    begin
      int cut;
      lens = '{2 * SortEntries + 5};
      cut = $urandom_range(lens[0] - 1, 1);
      len_seq = lens;
      start_job(16, 16, 1, 1);
      while (items_rx[0] < cut && cycle < t_band_taken[0] + watchdog) @(posedge clk);
      flush_job("flush in merge");
      len_seq.delete();
      clean_job("after flush in merge");
    end
    begin
      lens = '{16 * SortEntries + 1};
      pass_mark_addr = SpillBase + 8 * longint'(SortEntries) * 17;
      len_seq = lens;
      start_job(16, 16, 1, 1);
      while (pass_mark_cycle < 0 && cycle < t_band_taken[0] + watchdog) @(posedge clk);
      if (pass_mark_cycle < 0) begin
        $error("flush in pass: no spill pass began");
        errors++;
      end
      repeat ($urandom_range(8 * SortEntries)) @(posedge clk);
      flush_job("flush in pass");
      pass_mark_addr = 0;
      len_seq.delete();
      clean_job("after flush in pass");
    end

    // Flush while a run write request waits for its grant, with more bursts
    // queued behind it. The request stays valid and unchanged until it is
    // taken, and no other request follows it.
    begin
      wr_req_t held;
      longint t0;
      int bursts_at_flush;
      set_spill_traffic(0);
      lens = '{2 * SortEntries + 9};
      len_seq = lens;
      start_job(16, 16, 1, 1);
      wr_ready_pct = 0;
      t0 = cycle;
      while (!(wr_req_valid === 1'b1 && wr_req_ready === 1'b0) && cycle - t0 < watchdog) begin
        @(posedge clk);
      end
      if (!(wr_req_valid === 1'b1 && wr_req_ready === 1'b0)) begin
        $error("flush at a waiting request: no run write request came");
        errors++;
      end
      // Let the ring and the burst queue fill behind the waiting request
      repeat (64) @(posedge clk);
      held = wr_req;
      bursts_at_flush = wr_bursts;
      fork
        flush_job("flush at a waiting request");
        begin
          repeat (6) begin
            @(posedge clk);
            if (wr_req_valid !== 1'b1 || wr_req !== held) begin
              $error("flush at a waiting request: the request changed or fell before its grant");
              errors++;
            end
          end
          wr_ready_pct = 100;
        end
      join
      if (wr_bursts - bursts_at_flush != 1) begin
        $error("flush at a waiting request: %0d requests taken under the flush, expected 1",
               wr_bursts - bursts_at_flush);
        errors++;
      end
      len_seq.delete();
      clean_job("after flush at a waiting request");
    end

    // SLVERR on a run read and on a run write, the control unit then flushes
    for (int i = 0; i < 2; i++) begin
      lens = '{2 * SortEntries + 7};
      if (i == 0) rd_err_countdown = $urandom_range(2 * SortEntries / 8);
      else wr_err_at = $urandom_range(SortEntries / 64);
      run_row(i == 0 ? "run read error" : "run write error", lens, ok);
      if ((i == 0 && rd_err_cycle < 0) || (i == 1 && wr_err_cycle < 0)) begin
        $error("%s error was not injected", i == 0 ? "read" : "write");
        errors++;
      end
      flush_after_error("memory error");
      rd_err_countdown = -1;
      wr_err_at = -1;
      clean_job(i == 0 ? "after run read error" : "after run write error");
    end

    // Spill area too small, then exactly large enough
    for (int i = 0; i < 3; i++) begin
      automatic int sizes_lens[3] = '{2 * SortEntries, 16 * SortEntries + 1, 16 * SortEntries + 1};
      automatic
      longint unsigned
      sizes[3] = '{
          16 * longint'(SortEntries) - 64,
          8 * longint'(SortEntries) * 17,
          16 * longint'(SortEntries) * 17
      };
      set_spill_traffic(0);
      spill_size = sizes[i];
      expect_spill = (i < 2);
      lens = '{300, sizes_lens[i], 200};
      run_row("spill size", lens, ok);
      if (i < 2) begin
        if (spill_seen == 0) begin
          $error("spill size: no SPILL for %0d keys in %0d bytes", sizes_lens[i], sizes[i]);
          errors++;
        end
        if (wr_bursts != 0) begin
          $error("spill size: %0d write bursts before SPILL", wr_bursts);
          errors++;
        end
        flush_job("spill size");
      end else if (!ok) begin
        $error("spill size: %0d keys in %0d bytes did not complete", sizes_lens[i], sizes[i]);
        errors++;
      end
      expect_spill = 0;
      spill_size   = SpillSizeLarge;
      clean_job("after spill size");
    end

    // Flush in the middle of a job, then a clean job
    set_traffic(1);
    fixed_len = -1;
    len_pool  = '{300};
    start_job(64, 64, 4, 2);
    repeat (3000) @(posedge clk);
    flush_job("flush");
    start_job(64, 32, 3, 2);
    wait_job("after flush", ok);
    jobs_done += 2;
    len_pool.delete();

    run_list_lengths();
  endtask

  // Lists around the run length and the slot sizes, one tile at a time and back to back
  task automatic run_list_lengths();
    bit ok;
    int lens [$];
    int edges[$];
    edges = '{
        1,
        255,
        256,
        257,
        1024,
        SortEntries / 2 + 1,
        SortEntries - 1,
        SortEntries,
        SortEntries + 1
    };
    fixed_len = -1;
    len_pool.delete();
    term_pct   = 0;
    read_share = 0;

    // EACH LENGTH ALONE
    set_spill_traffic(0);
    lat_min   = 20;
    lat_max   = 20;
    list_mode = 0;
    foreach (edges[i]) begin
      lens = '{edges[i]};
      run_row("list length", lens, ok);
      if (ok) list_report.push_back({"alone, ", stream_figures(0)});
      if (gap_cycles[0] != 0) begin
        $error("list length: %0d idle clocks inside a stream of %0d keys", gap_cycles[0], edges[i]);
        errors++;
      end
    end

    // BACK TO BACK
    run_row("lengths back to back", edges, ok);
    set_spill_traffic(1);
    list_mode = -1;
    lens = edges;
    lens.shuffle();
    run_row("lengths back to back under stress", lens, ok);

    // EQUAL KEYS ACROSS RUN BOUNDARIES
    list_mode = 5;
    lens = '{SortEntries, 777, 2 * SortEntries + 5, SortEntries - 1};
    set_spill_traffic(0);
    run_row("equal keys across runs", lens, ok);
    set_spill_traffic(1);
    run_row("equal keys across runs under stress", lens, ok);

    // TWO LISTS JUST BELOW S ON CHIP AT ONCE
    // Both lists fit the scratch together, so the second one must stream before the first
    // one ends when neither stream is held back.
    set_spill_traffic(0);
    lat_min   = 20;
    lat_max   = 20;
    list_mode = 0;
    for (int i = 0; i < 2; i++) begin
      lens = (i == 0) ? '{SortEntries - 1, SortEntries - 2} : '{SortEntries - 2, SortEntries - 1};
      run_row("two on chip", lens, ok);
      if (!ok) continue;
      list_report.push_back($sformatf(
                            "two on chip, %0d then %0d keys: tile 1 TokStart %0d, first item %0d clocks after the TokEnd of tile 0, %0d after its last item",
                            exp_len[0],
                            exp_len[1],
                            t_start[1] - t_end[0],
                            t_first[1] - t_end[0],
                            t_first[1] - t_last[0]
                            ));
      if (t_start[1] >= t_end[0] || t_first[1] >= t_end[0]) begin
        $error(
            "two on chip: tile 1 of %0d keys sent TokStart %0d and its first item %0d clocks after the TokEnd of tile 0 (%0d keys)",
            exp_len[1], t_start[1] - t_end[0], t_first[1] - t_end[0], exp_len[0]);
        errors++;
      end
    end

    // TERM DURING EACH KIND OF LIST
    // A list of one region, one of two regions and a long list cut in its final merge. The two
    // tiles behind it need all four regions, so a region left taken stops the job.
    for (int i = 0; i < 6; i++) begin
      automatic int cut_lens[3] = '{SortEntries / 4, SortEntries - 3, 2 * SortEntries + 5};
      int cut;
      set_spill_traffic(i >= 3);
      list_mode = (i >= 3) ? -1 : 0;
      cut = $urandom_range(cut_lens[i%3] - 1, 1);
      lens = '{cut_lens[i%3], SortEntries - 1, SortEntries - 2};
      term_seq_at = '{cut, -1, -1};
      run_row("term in list", lens, ok);
      term_seq_at.delete();
      list_report.push_back($sformatf(
                            "term in list of %0d keys at item %0d, %0d items arrived, %s",
                            lens[0],
                            cut,
                            items_rx[0],
                            ok ? "next tiles complete" : "job failed"
                            ));
      if (!tile_term[0]) begin
        $error("term in list: the tile of %0d keys ended before its term at %0d", lens[0], cut);
        errors++;
      end
    end
    list_mode = 0;
  endtask

  // Lists of 256 S + 1 keys, the shortest that need two spill passes
  task automatic run_two_pass();
    bit ok;
    int lens[$];
    int two_pass_len;
    two_pass_len = 256 * SortEntries + 1;
    watchdog = 100 * longint'(two_pass_len);

    set_spill_traffic(0);
    list_mode = 0;
    lens = '{two_pass_len};
    run_row("two passes", lens, ok);
    if (ok) long_report.push_back(stream_figures(0));
    check_passes("two passes");

    // Random list kinds under stress, a short list ahead and long lists behind
    set_spill_traffic(1);
    list_mode = -1;
    lens = '{SortEntries / 2, two_pass_len, 16 * SortEntries + 1, 65};
    run_row("two passes under stress", lens, ok);
    if (ok) long_report.push_back({"under stress, ", stream_figures(1)});
    check_passes("two passes under stress");

    // Term in the second pass, then a long tile of one run group that must be clean
    set_spill_traffic(0);
    list_mode = 0;
    lens = '{two_pass_len, 300};
    mark_pass_end = 1;
    pass_term_seq = 0;
    pass_term_delay = longint'($urandom_range(two_pass_len / 2));
    kill_pass = -1;
    run_row("term in second pass", lens, ok);
    $display("term in second pass: term %0d clocks after the end of pass one, after %0d passes",
             term_cycle0 - pass_mark_cycle, kill_pass);
    if (kill_pass != 1) begin
      $error("term in second pass: the term came after %0d passes", kill_pass);
      errors++;
    end
    if (!tile_term[0]) begin
      $error("term in second pass: the long tile ended before the term");
      errors++;
    end
    pass_term_delay = -1;
    mark_pass_end   = 0;
    check_passes("term in second pass");

    watchdog = 400000;
    $display("COVER two spill passes: %0d hits", two_pass_hits);
    if (two_pass_hits != 2) begin
      $error("two passes: %0d lists reached a second spill pass, expected 2", two_pass_hits);
      errors++;
    end
  endtask

  initial begin
    bit ok;
    int lens[$];
    gap_total = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Out of reset and before any job start the sorter is idle and asks for nothing
    repeat (3) begin
      @(posedge clk);
      if (idle !== 1'b1 || rd_req_valid !== 1'b0 || wr_req_valid !== 1'b0 || wr_valid !== 1'b0 ||
          key_valid !== 2'b00 || release_valid !== 1'b0 || err_spill !== 1'b0) begin
        $error("after reset: idle %b, read %b, write %b, W %b, keys %b, release %b, spill %b",
               idle, rd_req_valid, wr_req_valid, wr_valid, key_valid, release_valid, err_spill);
        errors++;
      end
    end

    if ($test$plusargs("huge")) begin
      // One tile covered by every Gaussian
      set_spill_traffic(0);
      list_mode = 0;
      lens = '{int'(MaxGaussians)};
      watchdog = 8000000;
      run_row("huge", lens, ok);
      if (ok) long_report.push_back(stream_figures(0));
    end else if ($test$plusargs("two_pass")) begin
      run_two_pass();
    end else if ($test$plusargs("perf_long")) begin
      // Stream rate of a long list at a memory latency of 150
      set_spill_traffic(0);
      lat_min = 150;
      lat_max = 150;
      list_mode = 0;
      lens = '{20000};
      for (int i = 0; i < 2; i++) begin
        list_mode = (i == 0) ? 0 : 4;
        run_row("perf long", lens, ok);
        if (ok) begin
          long_report.push_back({(i == 0) ? "random order, " : "stored sorted, ", stream_figures(0)
                                });
          long_report.push_back($sformatf(
                                "rate %0.4f keys per clock from first key to end",
                                real'(exp_len[0]) / real'(t_end[0] - t_first[0])
                                ));
        end
        if (gap_cycles[0] != 0) begin
          $error("perf long: %0d idle clocks inside the stream", gap_cycles[0]);
          errors++;
        end
      end
    end else begin
      run_ci();
      $display(
          "terminating tiles: 64 tiles of 414 keys cut at 177, %0d cycles, %0d in which the raster found no key of its tile",
          t_pace1 - t_pace0, idle_current);
      $display("cycles per list (latency 20, no backpressure): keys, band to start, start to end");
      foreach (table_len[i]) begin
        $display("  %5d %6d %6d", table_len[i], table_ready[i], table_stream[i]);
      end
    end
    foreach (long_report[i]) $display("long list: %s", long_report[i]);
    foreach (list_report[i]) $display("lists: %s", list_report[i]);
    $display("spill traffic: %0d beats written, %0d beats read", spill_beats_written,
             spill_beats_read);
    $display(
        "tb_sorter: SortEntries %0d, %0d jobs, %0d tiles ended, %0d terminated, %0d keys checked, %0d errors",
        SortEntries, jobs_done, tiles_ended, tiles_dropped, items_checked, errors);
    if (errors != 0) $fatal(1, "tb_sorter failed");
    $finish;
  end

endmodule
