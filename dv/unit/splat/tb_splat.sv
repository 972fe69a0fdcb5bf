// Testbench of splat fetch with a narrow-read memory model and a raster model.
`timescale 1ns / 1ps

module tb_splat;
  import dgs_pkg::*;

  localparam int unsigned Watchdog = 200000;
  localparam longint unsigned Rec2dBase0 = 64'h02_0000_0000;
  localparam longint unsigned Rec2dBase1 = 64'h03_0000_0000;
  localparam int unsigned MaxTiles = 512;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  job_t job;
  logic job_start = 1'b0, job_flush = 1'b0, idle;
  logic [1:0] key_valid = '0, key_ready;
  key_tok_t [1:0] key_tok;
  logic rd_req_valid, rd_req_ready = 1'b0;
  rd_req_t rd_req;
  logic rd_valid = 1'b0, rd_ready;
  rd_beat_t rd_beat;
  logic [1:0] splat_valid, splat_ready = '0;
  splat_tok_t [1:0] splat_tok;
  logic term_valid = 1'b0;
  tile_seq_t term_seq = '0;
  logic perf_gather;

  always #1 clk = ~clk;

  dgs_splat_fetch u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .job_i             (job),
      .job_start_i       (job_start),
      .job_flush_i       (job_flush),
      .idle_o            (idle),
      .key_valid_i       (key_valid),
      .key_ready_o       (key_ready),
      .key_tok_i         (key_tok),
      .mem_rd_req_valid_o(rd_req_valid),
      .mem_rd_req_ready_i(rd_req_ready),
      .mem_rd_req_o      (rd_req),
      .mem_rd_valid_i    (rd_valid),
      .mem_rd_ready_o    (rd_ready),
      .mem_rd_beat_i     (rd_beat),
      .splat_valid_o     (splat_valid),
      .splat_ready_i     (splat_ready),
      .splat_tok_o       (splat_tok),
      .term_valid_i      (term_valid),
      .term_seq_i        (term_seq),
      .perf_gather_o     (perf_gather)
  );

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Record contents are a hash of view and index, so every delivered record can be checked
  // The job number enters the hash, so a record kept from an earlier job is caught
  int epoch = 0;

  function automatic logic [255:0] record_of(int view, int index);
    logic [ 63:0] x;
    logic [255:0] r;
    x = 64'(index) * 64'h9e37_79b9_7f4a_7c15 + 64'(view) * 64'hc2b2_ae3d_27d4_eb4f + 64'(epoch);
    for (int k = 0; k < 4; k++) begin
      x = x ^ (x >> 29);
      x = x * 64'hbf58_476d_1ce4_e5b9;
      x = x ^ (x >> 32);
      r[64*k+:64] = x;
    end
    return r;
  endfunction

  // MEMORY MODEL, narrow reads returned in order
  int lat_min = 1, lat_max = 10, req_ready_pct = 100, beat_gap_pct = 0;
  longint unsigned q_addr[$];
  longint q_due[$];
  int gathers = 0, requests = 0, outstanding = 0, max_outstanding = 0;

  always @(posedge clk) begin
    if (rd_req_valid && rd_req_ready) begin
      if (!rd_req.narrow || rd_req.len != 0 || rd_req.addr[4:0] != 0) begin
        $error("bad record read %h", rd_req.addr);
        errors++;
      end
      q_addr.push_back(64'(rd_req.addr));
      q_due.push_back(cycle + longint'($urandom_range(lat_max, lat_min)));
      requests++;
      outstanding++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
    end
    if (perf_gather) gathers++;
    if (rd_valid && rd_ready) begin
      void'(q_addr.pop_front());
      void'(q_due.pop_front());
      outstanding--;
    end
    rd_req_ready <= ($urandom_range(99) < req_ready_pct);
    if (rd_valid && !rd_ready) begin
      // hold
    end else if (q_addr.size() > 0 && q_due[0] <= cycle + 1 && $urandom_range(
            99
        ) >= beat_gap_pct) begin
      int view, index;
      longint unsigned a;
      logic [511:0] beat;
      a = q_addr[0];
      view = (a >= Rec2dBase1) ? 1 : 0;
      index = int'((a - (view ? Rec2dBase1 : Rec2dBase0)) / 32);
      beat = {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
      beat[256*a[5]+:256] = record_of(view, index);
      rd_valid <= 1'b1;
      rd_beat.data <= beat;
      rd_beat.last <= 1'b1;
      rd_beat.err <= 1'b0;
    end else begin
      rd_valid <= 1'b0;
    end
  end

  // TILES OF THE CURRENT JOB
  int n_tiles;
  localparam int n_tiles_max = MaxTiles;
  tile_t tiles[MaxTiles];
  int tile_first[MaxTiles], tile_len[MaxTiles], term_at[MaxTiles];
  int key_index[$];
  bit tile_term[MaxTiles], tile_ended[MaxTiles];
  int items_seen[MaxTiles];

  function automatic void add_tile(int view, int tx, int ty, int indices[$], int cut);
    int s;
    s = n_tiles++;
    tiles[s].view = 1'(view);
    tiles[s].tx = 7'(tx);
    tiles[s].ty = 7'(ty);
    tiles[s].seq = 16'(s);
    tiles[s].last = 1'b0;
    indices.sort();
    tile_first[s] = key_index.size();
    tile_len[s]   = indices.size();
    foreach (indices[i]) key_index.push_back(indices[i]);
    term_at[s] = cut;
    tile_term[s] = 0;
    tile_ended[s] = 0;
    items_seen[s] = 0;
  endfunction

  // SORTER SIDE, stream p sends the tiles of parity p in order
  int send_tile[2], send_pos[2];
  int key_gap_pct = 0;

  bit restart = 0;

  always @(posedge clk) begin
    if (restart) begin
      key_valid <= '0;
      send_tile[0] = 0;
      send_tile[1] = 1;
      send_pos[0] = 0;
      send_pos[1] = 0;
      restart = 0;
    end else
      for (int p = 0; p < 2; p++) begin
        if (key_valid[p] && key_ready[p]) send_pos[p]++;
        // after a termination the sorter may still send a token or two of that tile
        if (send_tile[p] < n_tiles && tile_term[send_tile[p]] && send_pos[p] > 0 &&
          !(key_valid[p] && !key_ready[p]) && $urandom_range(
                1
            ) == 0) begin
          send_tile[p] += 2;
          send_pos[p] = 0;
        end
        if (send_tile[p] < n_tiles && send_pos[p] == tile_len[send_tile[p]] + 2) begin
          send_tile[p] += 2;
          send_pos[p] = 0;
        end
        if (key_valid[p] && !key_ready[p]) begin
          // hold
        end else if (send_tile[p] < n_tiles && $urandom_range(
                99
            ) >= key_gap_pct && !job_flush) begin
          int s;
          s = send_tile[p];
          key_valid[p] <= 1'b1;
          key_tok[p].tile <= tiles[s];
          if (send_pos[p] == 0) begin
            key_tok[p].kind <= TokStart;
            key_tok[p].key  <= '0;
          end else if (send_pos[p] <= tile_len[s]) begin
            key_tok[p].kind <= TokItem;
            key_tok[p].key <= {
              32'h4000_0000 + 32'(send_pos[p]), 32'(key_index[tile_first[s]+send_pos[p]-1])
            };
          end else begin
            key_tok[p].kind <= TokEnd;
            key_tok[p].key  <= '0;
          end
        end else begin
          key_valid[p] <= 1'b0;
        end
      end
  end

  // RASTER SIDE
  int cur;
  bit started;
  int raster_ready_pct = 100;
  int pause_item = -1, pause_left = 0;  // the raster stops at this item of the first tile
  longint idle_cycles = 0, idle_first = 0;
  longint checked = 0;
  int terms_in_flight = 0;

  bit trace;
  initial trace = $test$plusargs("trace");
  always @(posedge clk)
    if (trace) begin
      for (int p = 0; p < 2; p++) begin
        if (key_valid[p] && key_ready[p])
          $display(
              "%0d key%0d %s seq %0d key %h",
              cycle,
              p,
              key_tok[p].kind.name(),
              key_tok[p].tile.seq,
              key_tok[p].key
          );
        if (splat_valid[p] && splat_ready[p])
          $display(
              "%0d splat%0d %s seq %0d", cycle, p, splat_tok[p].kind.name(), splat_tok[p].tile.seq
          );
      end
      if (term_valid) $display("%0d term %0d", cycle, term_seq);
      for (int p = 0; p < 2; p++)
      if (u_dut.queue_push[p] && u_dut.slot_item[p])
        $display(
            "%0d look%0d seq %0d idx %0d hit %0d line %0d wait %0d fill %0d issued %0d ret %0d",
            cycle,
            p,
            u_dut.slot_q[p].tok.tile.seq,
            u_dut.slot_q[p].tok.key[18:0],
            u_dut.slot_hit[p],
            u_dut.slot_entry[p].line,
            u_dut.slot_entry[p].wait_fill,
            u_dut.slot_entry[p].fill,
            u_dut.issued_q,
            u_dut.returned_q
        );
      if (rd_req_valid && rd_req_ready)
        $display("%0d req %0d", cycle, (rd_req.addr - Rec2dBase0) / 32);
    end

  // LOOKUP CLOCKS OF THE CURRENT TILE, read from the design. A clock is lost to the other
  // stream when the current tile's stream has a key below the cap and does not issue it
  // although its own slot is free to move.
  longint cur_lookups = 0, cur_lost = 0;

  always @(posedge clk) begin
    int h;
    h = int'(u_dut.cur_seq_q[0]);
    if (u_dut.want[h] && (u_dut.source[h].tok.tile.seq == u_dut.cur_seq_q)) begin
      if (u_dut.issue[h]) begin
        cur_lookups++;
      end else if (!(u_dut.slot_valid_q[h] && !u_dut.slot_can[h])) begin
        cur_lost++;
        if (trace) $display("%0d current stream lost a lookup clock", cycle);
      end
    end
  end

  // COVERAGE OF THREE TILES IN FLIGHT, read from the design
  longint three_cycles = 0;
  int terms_three = 0, bounce_next = 0, bounce_after = 0;

  always @(posedge clk) begin
    if ((u_dut.used_q[0] != 0) && (u_dut.used_q[1] != 0) && (u_dut.used_q[2] != 0)) begin
      three_cycles++;
    end
    if (term_valid && (u_dut.issued_q != u_dut.returned_q) &&
        (u_dut.used_q[(u_dut.cur_region_q + 2) % 3] != 0)) begin
      terms_three++;
    end
    for (int p = 0; p < 2; p++) begin
      if (u_dut.slot_valid_q[p] && !u_dut.slot_pin_ok[p] &&
          (u_dut.slot_q[p].tok.tile.seq == u_dut.after_seq_q)) begin
        bounce_after++;
      end else if (u_dut.slot_valid_q[p] && !u_dut.slot_pin_ok[p]) begin
        bounce_next++;
      end
    end
  end

  always @(posedge clk) begin
    logic term_now;
    term_now = 0;
    if (cur < n_tiles && !job_flush) begin
      int h;
      h = cur % 2;
      if (splat_valid[h] && splat_ready[h]) begin
        splat_tok_t t;
        t = splat_tok[h];
        if (int'(t.tile.seq) != cur) begin
          if (!(int'(t.tile.seq) < cur && tile_term[t.tile.seq])) begin
            $error("half %0d token of tile %0d while rendering tile %0d", h, t.tile.seq, cur);
            errors++;
          end
        end else if (t.kind == TokStart) begin
          if (started || t.tile != tiles[cur]) begin
            $error("bad start of tile %0d", cur);
            errors++;
          end
          started = 1;
        end else if (t.kind == TokItem) begin
          int i;
          i = items_seen[cur];
          if (!started || i >= tile_len[cur]) begin
            $error("stray item in tile %0d", cur);
            errors++;
          end else if (t.rec != record_of(tiles[cur].view, key_index[tile_first[cur]+i])) begin
            $error("tile %0d item %0d carries the wrong record (index %0d)", cur, i,
                   key_index[tile_first[cur]+i]);
            errors++;
          end
          checked++;
          items_seen[cur]++;
        end else begin
          if (!started || items_seen[cur] != tile_len[cur]) begin
            $error("end of tile %0d after %0d of %0d items", cur, items_seen[cur], tile_len[cur]);
            errors++;
          end
          tile_ended[cur] = 1;
          cur++;
          started = 0;
        end
      end else if (started && splat_ready[h] && items_seen[cur] < tile_len[cur]) begin
        idle_cycles++;
        if (cur == 0) idle_first++;
        if (trace) $display("%0d idle tile %0d item %0d", cycle, cur, items_seen[cur]);
      end
      if (cur < n_tiles && started && term_at[cur] >= 0 && items_seen[cur] >= term_at[cur]) begin
        term_now = 1;
        if (u_dut.issued_q != u_dut.returned_q) terms_in_flight++;
        term_seq <= 16'(cur);
        tile_term[cur] = 1;
        cur++;
        started = 0;
      end
    end
    term_valid <= term_now;
    // The raster takes only from the half of its current tile
    if (cur == 0 && started && items_seen[0] == pause_item && pause_left > 0) begin
      pause_left--;
      splat_ready <= '0;
    end else begin
      splat_ready[0] <= (cur % 2 == 0) && ($urandom_range(99) < raster_ready_pct);
      splat_ready[1] <= (cur % 2 == 1) && ($urandom_range(99) < raster_ready_pct);
    end
  end

  // JOB CONTROL
  task automatic start_job();
    job = '0;
    job.run_ahead = 9'd192;
    job.view[0].rec2d_base = 40'(Rec2dBase0);
    job.view[1].rec2d_base = 40'(Rec2dBase1);
    n_tiles = 0;
    idle_cycles = 0;
    idle_first = 0;
    epoch++;
    key_index.delete();
    send_tile[0] = n_tiles_max;
    send_tile[1] = n_tiles_max;
    restart = 1;
    cur = 0;
    started = 0;
    gathers = 0;
    requests = 0;
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_job(string name);
    longint t0;
    t0 = cycle;
    while (!(cur >= n_tiles && idle && q_addr.size() == 0)) begin
      @(posedge clk);
      if (cycle - t0 > Watchdog) begin
        $error("%s: watchdog after %0d cycles, raster at tile %0d of %0d", name, Watchdog, cur,
               n_tiles);
        $display(
            "state: mem %0d used %0d %0d %0d in %b read %b slots %b miss %b fill %0d cur %0d send %0d/%0d %0d/%0d",
            q_addr.size(), u_dut.used_q[0], u_dut.used_q[1], u_dut.used_q[2], u_dut.in_valid,
            u_dut.read_valid_q, u_dut.slot_valid_q, u_dut.miss_valid, u_dut.fill_count,
            u_dut.cur_seq_q, send_tile[0], send_pos[0], send_tile[1], send_pos[1]);
        errors++;
        break;
      end
    end
    for (int s = 0; s < n_tiles; s++) begin
      if (!tile_ended[s] && !tile_term[s]) begin
        $error("%s: tile %0d neither ended nor terminated", name, s);
        errors++;
      end
    end
    if (gathers != requests) begin
      $error("%s: %0d gather pulses for %0d reads", name, gathers, requests);
      errors++;
    end
    $display("%s: %0d tiles, %0d reads, %0d cycles, %0d raster idle cycles (%0d in the first tile)",
             name, n_tiles, requests, cycle - t0, idle_cycles, idle_first);
  endtask

  // PHASES
  initial begin
    int set_a, pool[$];
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Keys of neighbouring tiles all in one set, long latency, terminations in flight
    lat_min = 100;
    lat_max = 400;
    beat_gap_pct = 20;
    req_ready_pct = 80;
    key_gap_pct = 10;
    raster_ready_pct = 90;
    start_job();
    set_a = 37;
    for (int t = 0; t < 12; t++) begin
      int indices[$];
      int cut;
      indices.delete();
      for (int k = 0; k < 40; k++) begin
        int g;
        g = set_a + 512 * ((t * 17 + k * 3) % 60);
        if (!(g inside {indices})) indices.push_back(g);
      end
      cut = (t % 3 == 1) ? 3 + t : -1;
      add_tile(0, t, 0, indices, cut);
    end
    terms_in_flight = 0;
    wait_job("one set");
    if (terms_in_flight == 0) begin
      $error("one set: no termination met a read in flight");
      errors++;
    end
    $display("one set: %0d terminations with record reads in flight", terms_in_flight);

    // Random tiles over a small pool of Gaussians, both views, with terminations
    lat_min = 20;
    lat_max = 300;
    idle_cycles = 0;
    start_job();
    for (int t = 0; t < 60; t++) begin
      int indices[$];
      int n, view;
      indices.delete();
      view = (t < 30) ? 0 : 1;
      n = (t % 7 == 0) ? 0 : $urandom_range(300, 1);
      for (int k = 0; k < n; k++) begin
        int g;
        g = $urandom_range(3000);
        if (!(g inside {indices})) indices.push_back(g);
      end
      add_tile(view, t % 8, t / 8, indices, ($urandom_range(2
               ) == 0 && indices.size() > 2) ? $urandom_range(indices.size() - 1, 1) : -1);
    end
    wait_job("random");

    // Lists longer than a half, with terminations
    idle_cycles = 0;
    start_job();
    for (int t = 0; t < 8; t++) begin
      int indices[$];
      indices.delete();
      for (int k = 0; k < 1200; k++) begin
        int g;
        g = $urandom_range(3000);
        if (!(g inside {indices})) indices.push_back(g);
      end
      add_tile(t % 2, t, 1, indices, (t % 3 == 2) ? 700 : -1);
    end
    wait_job("long");

    // Flush in the middle of a job, then a job over the same indices with new records
    start_job();
    for (int t = 0; t < 20; t++) begin
      int indices[$];
      indices.delete();
      for (int k = 0; k < 200; k++) indices.push_back(t * 50 + k);
      add_tile(0, t, 0, indices, -1);
    end
    repeat (1500) @(posedge clk);
    job_flush <= 1'b1;
    begin
      longint t0;
      t0 = cycle;
      while (!(idle && q_addr.size() == 0)) begin
        @(posedge clk);
        if (cycle - t0 > Watchdog) begin
          $error("flush: no idle after %0d cycles", Watchdog);
          errors++;
          break;
        end
      end
    end
    job_flush <= 1'b0;
    n_tiles = 0;
    cur = 0;
    start_job();
    for (int t = 0; t < 20; t++) begin
      int indices[$];
      indices.delete();
      for (int k = 0; k < 200; k++) indices.push_back(t * 50 + k);
      add_tile(0, t, 0, indices, (t % 4 == 3) ? 100 : -1);
    end
    wait_job("after flush");

    // Rate without backpressure, short latency
    lat_min = 20;
    lat_max = 20;
    beat_gap_pct = 0;
    req_ready_pct = 100;
    key_gap_pct = 0;
    raster_ready_pct = 100;
    idle_cycles = 0;
    start_job();
    for (int t = 0; t < 20; t++) begin
      int indices[$];
      indices.delete();
      for (int k = 0; k < 150; k++) indices.push_back(t * 40 + k);
      add_tile(0, t, 0, indices, (t % 2 == 0) ? 60 : -1);
    end
    wait_job("rate");

    // Two tiles in flight at a latency of 150, neighbours sharing most keys over random sets,
    // every tile terminated before its end. Past the first tile the raster may idle for at
    // most a tenth of the items it takes, the accept-rate target of the block.
    lat_min = 150;
    lat_max = 150;
    idle_cycles = 0;
    start_job();
    begin
      int gaussians[$];
      longint taken;
      while (gaussians.size() < 1220) begin
        int g;
        g = $urandom_range(65535);
        if (!(g inside {gaussians})) gaussians.push_back(g);
      end
      for (int t = 0; t < 24; t++) begin
        int indices[$];
        indices.delete();
        for (int k = 0; k < 300; k++) indices.push_back(gaussians[t*40+k]);
        add_tile(0, t, 0, indices, 180);
      end
      wait_job("overlap");
      taken = 23 * 180;
      if ((idle_cycles - idle_first) * 10 > taken) begin
        $error("overlap: %0d raster idle cycles after the first tile for %0d items",
               idle_cycles - idle_first, taken);
        errors++;
      end
    end

    // Runs of short and empty tiles between long ones, so that the stream of a parity reaches
    // the tile after next while the current tile still renders
    lat_min = 150;
    lat_max = 150;
    idle_cycles = 0;
    three_cycles = 0;
    start_job();
    for (int t = 0; t < 64; t++) begin
      int indices[$];
      int n;
      indices.delete();
      n = (t % 5 == 0) ? 250 : (t % 3 == 0) ? 0 : $urandom_range(6);
      for (int k = 0; k < n; k++) begin
        int g;
        g = $urandom_range(2000);
        if (!(g inside {indices})) indices.push_back(g);
      end
      add_tile(t % 2, t % 8, t / 8, indices, (n > 2 && t % 7 == 1) ? 1 : -1);
    end
    wait_job("short");
    if (three_cycles == 0) begin
      $error("short: never three tiles in flight");
      errors++;
    end
    $display("short: %0d cycles with entries of three tiles queued", three_cycles);

    // Every key a miss at a long latency, every tile cut after a few items, so that terminations
    // meet fills outstanding for the current tile, the next and the one after
    lat_min = 100;
    lat_max = 400;
    beat_gap_pct = 20;
    req_ready_pct = 80;
    idle_cycles = 0;
    terms_three = 0;
    start_job();
    for (int t = 0; t < 40; t++) begin
      int indices[$];
      indices.delete();
      for (int k = 0; k < 60; k++) indices.push_back(t * 60 + k);
      add_tile(0, t % 8, t / 8, indices, $urandom_range(20, 3));
    end
    wait_job("term three");
    if (terms_three == 0) begin
      $error("term three: no termination with reads in flight and the tile after next queued");
      errors++;
    end
    $display("term three: %0d terminations with reads in flight and three tiles queued",
             terms_three);

    // Short lists of many tiles in one set, so the next tile and the one after meet the pin limit
    idle_cycles  = 0;
    bounce_next  = 0;
    bounce_after = 0;
    start_job();
    for (int t = 0; t < 30; t++) begin
      int indices[$];
      indices.delete();
      for (int k = 0; k < 12; k++) begin
        int g;
        g = 37 + 512 * ((t * 5 + k * 7) % 40);
        if (!(g inside {indices})) indices.push_back(g);
      end
      add_tile(0, t % 8, t / 8, indices, (t % 4 == 2) ? 4 : -1);
    end
    wait_job("three pins");
    if (bounce_after == 0) begin
      $error("three pins: the tile after next never met the pin limit");
      errors++;
    end
    $display("three pins: %0d lookups of the next tile and %0d of the tile after next held back",
             bounce_next, bounce_after);

    // One tile over many Gaussians of one set, looked up while it is the
    // current tile and drained slowly, so a way may be reused only after its
    // entry has left the queue
    raster_ready_pct = 30;
    start_job();
    begin
      int indices[$];
      indices.delete();
      for (int k = 0; k < 120; k++) indices.push_back(37 + 512 * k);
      add_tile(0, 0, 0, indices, -1);
    end
    wait_job("current set");
    raster_ready_pct = 90;

    // The raster stops after the first item while fills return quickly. Every later key of the
    // tile shares one set, so a way may be reused only once the raster has taken the item that
    // last read it, and a line of an item still queued must keep its record.
    lat_min = 5;
    lat_max = 20;
    beat_gap_pct = 0;
    req_ready_pct = 100;
    key_gap_pct = 0;
    raster_ready_pct = 100;
    start_job();
    begin
      int indices[$];
      indices.delete();
      for (int k = 0; k < 24; k++) indices.push_back(37 + 512 * k);
      add_tile(0, 0, 0, indices, -1);
    end
    pause_item = 1;
    pause_left = 600;
    wait_job("paused raster");
    pause_item = -1;

    // Both streams send keys of the same sets in the same order, so every lookup of the next
    // tile meets the tag bank and the set of the current tile's lookup. The current tile's
    // stream must not lose a lookup clock to it.
    lat_min = 150;
    lat_max = 150;
    start_job();
    for (int t = 0; t < 12; t++) begin
      int indices[$];
      indices.delete();
      for (int k = 0; k < 480; k++)
      indices.push_back((k % 240) * 2 + 512 * (t % 3 + 3 * (k / 240)));
      add_tile(0, t % 8, t / 8, indices, 400);
    end
    cur_lookups = 0;
    cur_lost = 0;
    wait_job("same sets");
    if (cur_lost != 0) begin
      $error("same sets: the current tile's stream lost %0d lookup clocks", cur_lost);
      errors++;
    end
    $display("same sets: %0d lookups of the current tile, %0d lookup clocks lost", cur_lookups,
             cur_lost);

    $display("tb_splat: %0d records checked, at most %0d reads in flight, %0d errors", checked,
             max_outstanding, errors);
    if (errors != 0) $fatal(1, "tb_splat failed");
    $finish;
  end

endmodule
