// Blend array testbench: three lane counts on one stimulus, float64 reference per pixel.
module tb_raster;
  import dgs_pkg::*;

  localparam int unsigned Builds = 3;
  localparam int unsigned MaxTiles = 256;
  localparam int unsigned MaxSplats = 4096;
  localparam int unsigned Watchdog = 400000;
  localparam int LaneCount[Builds] = '{256, 128, 64};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // JOB
  job_t job;
  logic job_start, job_flush;
  real k_sigma, alpha_cap, alpha_min, t_term;

  // STIMULUS: the running job holds tiles job_first to num_tiles - 1, tagged from zero
  int unsigned num_tiles;
  int unsigned job_first;
  tile_t tiles[MaxTiles];
  int unsigned tile_first[MaxTiles];
  int unsigned tile_count[MaxTiles];
  rec2d_t recs[MaxSplats];
  int unsigned num_recs;

  // REFERENCE RESULT per tile and pixel: red, green, blue, trans, depth sum
  real ref_pix[MaxTiles][TilePixels][5];
  bit ref_term[MaxTiles];
  int ref_done_at[MaxTiles];  // splat that completes the tile, -1 when it never does
  // Splats left after completion that make a term certain: the pulse comes 47 clocks after
  // the completing splat's slot at 256 lanes, and a splat takes 256/Lanes clocks.
  localparam int TermClocks = 48;

  // DUT RESULTS
  logic [31:0] dut_pix[Builds][MaxTiles][TilePixels][5];
  int unsigned rows_seen[Builds];
  longint unsigned row0_at[Builds][MaxTiles];
  longint unsigned now;
  longint unsigned tick;  // monitor clock count
  longint unsigned row_at[Builds][MaxTiles][TileDim];
  int unsigned run_gaps[Builds];  // clocks without a row inside the short run
  bit term_seen[Builds][MaxTiles];
  int unsigned errors;

  // COVER COUNTS per build
  int unsigned cov_rate[Builds];  // tiles on 16 consecutive clocks, in time after the last
  int unsigned cov_term_then_one[Builds];  // one-splat tile's item a slot after a term_last tile
  int unsigned cov_term_at_end[Builds];  // term pulse in the slot of its tile's end token
  int unsigned cov_flush_busy[Builds];  // flush within 8 clocks of an item taken
  int unsigned cov_flush_half[Builds];  // flush with 1 to 15 rows of a tile taken
  int unsigned cov_start_after_term;  // job start after a job whose last tile terminated

  // FIELD ENCODING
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

  function automatic logic [23:0] to_f24(input real x);
    logic [31:0] b;
    b = f32(x);
    b = b + 32'h7f + {31'b0, b[8]};
    return b[31:8];
  endfunction

  function automatic logic [18:0] to_uf19(input real x);
    logic [31:0] b;
    b = f32(x);
    b = b + 32'h7ff + {31'b0, b[12]};
    return b[30:12];
  endfunction

  function automatic real urand();
    return real'($urandom) / 4294967296.0;
  endfunction

  // One splat around a tile, with the 0.3 pixel dilation of the projection
  task automatic add_splat(input int unsigned tx, input int unsigned ty, input real depth,
                           input real size_lo, input real size_hi, input real opa_lo,
                           input real opa_hi, input real reach);
    real u, v, sx, sy, th, cs, sn, sxx, syy, sxy, det;
    rec2d_t rec;
    u = 16.0 * tx + 8.0 + (urand() * 2.0 - 1.0) * reach;
    v = 16.0 * ty + 8.0 + (urand() * 2.0 - 1.0) * reach;
    sx = size_lo + urand() * (size_hi - size_lo);
    sy = size_lo + urand() * (size_hi - size_lo);
    th = urand() * 3.14159265358979;
    cs = $cos(th);
    sn = $sin(th);
    sxx = cs * cs * sx * sx + sn * sn * sy * sy + 0.3;
    syy = sn * sn * sx * sx + cs * cs * sy * sy + 0.3;
    sxy = cs * sn * (sx * sx - sy * sy);
    det = sxx * syy - sxy * sxy;
    rec = '0;
    rec.valid = 1'b1;
    rec.radius = 11'd100;
    rec.mean_x = f32(u);
    rec.mean_y = f32(v);
    rec.depth = f32(depth);
    rec.conic_a = to_f24(syy / det);
    rec.conic_r = to_f24(-sxy / syy);
    rec.conic_e = to_f24(1.0 / syy);
    rec.opacity = to_uf19(opa_lo + urand() * (opa_hi - opa_lo));
    rec.red = to_uf19(urand());
    rec.green = to_uf19(urand());
    rec.blue = to_uf19(urand());
    recs[num_recs] = rec;
    num_recs++;
  endtask

  // One splat from a given 2D covariance, dilation included
  task automatic add_splat_cov(input real u, input real v, input real sxx, input real syy,
                               input real sxy, input real depth, input real opa);
    real det;
    rec2d_t rec;
    det = sxx * syy - sxy * sxy;
    rec = '0;
    rec.valid = 1'b1;
    rec.radius = 11'd1;
    rec.mean_x = f32(u);
    rec.mean_y = f32(v);
    rec.depth = f32(depth);
    rec.conic_a = to_f24(syy / det);
    rec.conic_r = to_f24(-sxy / syy);
    rec.conic_e = to_f24(1.0 / syy);
    rec.opacity = to_uf19(opa);
    rec.red = to_uf19(urand());
    rec.green = to_uf19(urand());
    rec.blue = to_uf19(urand());
    recs[num_recs] = rec;
    num_recs++;
  endtask

  // Splats at the smallest dilation that a job may have, 2^-10 pixels squared:
  // round ones near pixel centres, thin ones along a row and needles on the
  // tile's last row and column
  localparam real DilationMin = 1.0 / 1024.0;
  bit bound_tile[MaxTiles];
  bit term_last [MaxTiles];  // the tile's last splat completes it

  task automatic add_bound_tile();
    int unsigned s, tx, ty;
    real u, v;
    s = num_tiles;
    tx = $urandom_range(89, 0);
    ty = $urandom_range(89, 0);
    tiles[s] = '0;
    tiles[s].tx = tile_coord_t'(tx);
    tiles[s].ty = tile_coord_t'(ty);
    tiles[s].seq = tile_seq_t'(s - job_first);
    tile_first[s] = num_recs;
    for (int unsigned k = 0; k < 8; k++) begin
      u = 16.0 * tx + $urandom_range(15, 0) + 0.5 + (urand() - 0.5) * 0.12;
      v = 16.0 * ty + $urandom_range(15, 0) + 0.5 + (urand() - 0.5) * 0.12;
      add_splat_cov(u, v, DilationMin, DilationMin, 0.0, 2.0 + k, 0.5 + 0.5 * urand());
    end
    for (int unsigned k = 0; k < 4; k++) begin
      u = 16.0 * tx + 8.0 + (urand() - 0.5) * 8.0;
      v = 16.0 * ty + $urandom_range(15, 0) + 0.5 + (urand() - 0.5) * 0.06;
      add_splat_cov(u, v, 9.0 + DilationMin, DilationMin, 0.0, 10.0 + k, 0.9);
    end

    // Needles of zero thickness on the last row and column, where the thin
    // direction's terms are largest around the tile origin
    u = 16.0 * tx + 4.0 + urand() * 8.0;
    add_splat_cov(u, 16.0 * ty + 15.5, 36.0 + DilationMin, DilationMin, 0.0, 14.0, 0.8);
    v = 16.0 * ty + 4.0 + urand() * 8.0;
    add_splat_cov(16.0 * tx + 15.5, v, DilationMin, 36.0 + DilationMin, 0.0, 15.0, 0.8);
    tile_count[s] = 14;
    bound_tile[s] = 1'b1;
    num_tiles++;
  endtask

  // A run of empty and one-splat tiles, which must follow each other at the
  // rate at which the writer takes rows
  localparam int unsigned RunTiles = 32;
  int unsigned run_first;

  task automatic add_short_run();
    run_first = num_tiles;
    for (int unsigned k = 0; k < RunTiles; k++) begin
      if (k % 2 == 0) add_tile(1);
      else add_tile(6);
    end
  endtask

  // Tile kinds: 0 random, 1 empty, 2 whole-tile opaque (terminates), 3 equal depths,
  // 4 termination in mid-list, 5 thin long splats
  task automatic add_tile(input int unsigned kind);
    int unsigned s, n, tx, ty;
    real depth;
    s = num_tiles;
    tx = $urandom_range(89, 0);
    ty = $urandom_range(89, 0);
    tiles[s] = '0;
    tiles[s].tx = tile_coord_t'(tx);
    tiles[s].ty = tile_coord_t'(ty);
    tiles[s].seq = tile_seq_t'(s - job_first);
    tile_first[s] = num_recs;
    depth = 2.0;
    case (kind)
      1: n = 0;
      2: n = 12;
      6: n = 1;
      3: n = $urandom_range(30, 8);
      4: n = $urandom_range(60, 30);
      default: n = $urandom_range(48, 1);
    endcase
    for (int unsigned k = 0; k < n; k++) begin
      if (kind != 3 || (k % 4) == 0) begin
        depth = depth + urand() * 0.5;
      end
      case (kind)
        2: add_splat(tx, ty, depth, 30.0, 40.0, 0.995, 1.0, 2.0);
        4: begin
          if (k < 20) add_splat(tx, ty, depth, 1.0, 8.0, 0.2, 0.9, 14.0);
          else add_splat(tx, ty, depth, 25.0, 40.0, 0.9, 1.0, 3.0);
        end
        5: add_splat(tx, ty, depth, 0.05, 60.0, 0.3, 1.0, 10.0);
        default: add_splat(tx, ty, depth, 0.5, 12.0, 0.05, 1.0, 20.0);
      endcase
    end
    tile_count[s] = n;
    num_tiles++;
  endtask

  // FLOAT64 REFERENCE from the packed record values
  task automatic reference(input int unsigned s);
    real px, py, dx, dy, q, alpha, tn, u, v, a, r, e, opa, z, col[3];
    real c[3], t, dsum;
    bit done;
    int unsigned all_done;
    all_done = 0;
    ref_done_at[s] = -1;
    for (int unsigned p = 0; p < TilePixels; p++) begin
      px = 16.0 * tiles[s].tx + (p % 16) + 0.5;
      py = 16.0 * tiles[s].ty + (p / 16) + 0.5;
      c = '{0.0, 0.0, 0.0};
      t = 1.0;
      dsum = 0.0;
      done = 1'b0;
      for (int unsigned k = 0; k < tile_count[s] && !done; k++) begin
        rec2d_t rec;
        rec = recs[tile_first[s]+k];
        u = from32(rec.mean_x);
        v = from32(rec.mean_y);
        a = from32({rec.conic_a, 8'b0});
        r = from32({rec.conic_r, 8'b0});
        e = from32({rec.conic_e, 8'b0});
        opa = from32({1'b0, rec.opacity, 12'b0});
        col[0] = from32({1'b0, rec.red, 12'b0});
        col[1] = from32({1'b0, rec.green, 12'b0});
        col[2] = from32({1'b0, rec.blue, 12'b0});
        z = from32(rec.depth);
        dx = px - u;
        dy = py - v;
        q = a * (dx + r * dy) * (dx + r * dy) + e * dy * dy;
        if (q > k_sigma * k_sigma) continue;
        alpha = opa * $exp(-q / 2.0);
        if (alpha > alpha_cap) alpha = alpha_cap;
        if (alpha < alpha_min) continue;
        tn = t * (1.0 - alpha);
        if (tn < t_term) begin
          done = 1'b1;
          if (int'(k) > ref_done_at[s]) ref_done_at[s] = int'(k);
          break;
        end
        for (int ch = 0; ch < 3; ch++) c[ch] += col[ch] * alpha * t;
        dsum += z * alpha * t;
        t = tn;
      end
      if (done) all_done++;
      ref_pix[s][p][0] = c[0];
      ref_pix[s][p][1] = c[1];
      ref_pix[s][p][2] = c[2];
      ref_pix[s][p][3] = t;
      ref_pix[s][p][4] = dsum;
    end
    ref_term[s] = (all_done == TilePixels);
  endtask

  // DUTS
  // A build's own flush and start, and what the monitor makes of its ports, for the offset sweep
  typedef enum int {
    SweepChecked,    // as every other case
    SweepUnchecked,  // streams run, rows, tokens, terms and idle are not looked at
    SweepDropped,    // streams stopped, rows dropped
    SweepShut        // streams stopped, idle must stay high and no row may come
  } sweep_state_e;
  sweep_state_e sweep_state[Builds];
  logic [Builds-1:0] own_flush, own_start;

  logic [Builds-1:0][1:0] splat_valid, splat_ready;
  splat_tok_t [Builds-1:0][1:0] splat_tok;
  logic [Builds-1:0] term_valid, pix_valid, pix_ready, idle;
  tile_seq_t [Builds-1:0] term_seq;
  pix_row_t  [Builds-1:0] pix;
  logic [Builds-1:0] perf_work, perf_accept, perf_pair, perf_term;
  // The controller takes its tokens from the port registers, so slot events are read there
  logic [Builds-1:0][1:0] intake_valid, intake_ready;
  splat_tok_t [Builds-1:0][1:0] intake_tok;

  for (genvar d = 0; d < Builds; d++) begin : g_dut
    dgs_raster #(
        .Lanes(LaneCount[d])
    ) u_dut (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .job_i        (job),
        .job_start_i  (job_start || own_start[d]),
        .job_flush_i  (job_flush || own_flush[d]),
        .idle_o       (idle[d]),
        .splat_valid_i(splat_valid[d]),
        .splat_ready_o(splat_ready[d]),
        .splat_tok_i  (splat_tok[d]),
        .term_valid_o (term_valid[d]),
        .term_seq_o   (term_seq[d]),
        .pix_valid_o  (pix_valid[d]),
        .pix_ready_i  (pix_ready[d]),
        .pix_o        (pix[d]),
        .perf_work_o  (perf_work[d]),
        .perf_accept_o(perf_accept[d]),
        .perf_pair_o  (perf_pair[d]),
        .perf_term_o  (perf_term[d])
    );

    assign intake_valid[d] = u_dut.head_valid;
    assign intake_ready[d] = u_dut.head_ready;
    assign intake_tok[d]   = u_dut.head_tok;
  end

  // STREAM DRIVERS: tile, position (0 start, 1..n items, n+1 end)
  int unsigned drv_tile[Builds][2];
  int unsigned drv_pos[Builds][2];
  int unsigned drv_end[Builds];  // end of the build's running job
  bit skip_rest[Builds][MaxTiles];
  int unsigned valid_pct, ready_pct;
  int rows_taken[Builds];
  int row_stop  [Builds];  // pix_ready is held low once this many rows are taken, -1 for never
  longint unsigned work_cycles[Builds], accept_cycles[Builds];

  function automatic splat_tok_t token(input int unsigned s, input int unsigned pos);
    splat_tok_t tok;
    tok = '0;
    tok.tile = tiles[s];
    if (pos == 0) tok.kind = TokStart;
    else if (pos > tile_count[s]) tok.kind = TokEnd;
    else begin
      tok.kind = TokItem;
      tok.rec  = recs[tile_first[s]+pos-1];
    end
    return tok;
  endfunction

  // Payload while valid is low, as from an unwritten queue word after a random start: a valid
  // item whose conic is beyond the splat scale, which ConicBeyondScale flags if the setup takes
  // it. It draws no random number, so every seed keeps its stimulus.
  function automatic splat_tok_t idle_token();
    splat_tok_t tok;
    tok = '0;
    tok.kind = TokItem;
    tok.rec.valid = 1'b1;
    tok.rec.conic_a = to_f24(1.0e12);
    tok.rec.conic_r = to_f24(0.0);
    tok.rec.conic_e = to_f24(1.0e12);
    return tok;
  endfunction

  task automatic advance(input int d, input int h);
    drv_pos[d][h]++;
    if (drv_pos[d][h] > tile_count[drv_tile[d][h]] + 1 ||
        (skip_rest[d][drv_tile[d][h]] && drv_pos[d][h] > 0)) begin
      drv_tile[d][h] += 2;
      drv_pos[d][h] = 0;
    end
  endtask

  bit started;

  always @(posedge clk) begin
    if (rst_n && started) begin
      for (int d = 0; d < Builds; d++) begin
        if (sweep_state[d] == SweepDropped || sweep_state[d] == SweepShut) continue;
        for (int h = 0; h < 2; h++) begin
          if (splat_valid[d][h] && splat_ready[d][h]) begin
            advance(d, h);
            splat_valid[d][h] <= 1'b0;
            splat_tok[d][h]   <= idle_token();
          end
          if ((!splat_valid[d][h] || splat_ready[d][h]) && drv_tile[d][h] < drv_end[d] &&
              ($urandom_range(
                  99, 0
              ) < valid_pct)) begin
            splat_valid[d][h] <= 1'b1;
            splat_tok[d][h]   <= token(drv_tile[d][h], drv_pos[d][h]);
          end
        end
        if (pix_valid[d] && pix_ready[d]) rows_taken[d]++;
        pix_ready[d] <= ($urandom_range(
            99, 0
        ) < ready_pct) && !(row_stop[d] >= 0 && rows_taken[d] >= row_stop[d]);
        if (term_valid[d] && sweep_state[d] == SweepChecked) begin
          automatic int unsigned s = job_first + term_seq[d];
          if (s >= num_tiles) begin
            $error("build %0d: term for tag %0d, which the job does not hold", LaneCount[d],
                   term_seq[d]);
            errors++;
          end else begin
            term_seen[d][s] = 1'b1;
            // upstream drops the rest of the tile on some tiles, on others it keeps sending
            if (term_seq[d] % 3 != 0) skip_rest[d][s] = 1'b1;
          end
        end
        if (perf_work[d]) work_cycles[d]++;
        if (perf_accept[d]) accept_cycles[d]++;
      end
    end
  end

  // ROW MONITOR
  bit collect;  // rows belong to the running job
  bit flushing;  // rows are dropped from the clock in which job_flush is set until idle
  int unsigned flushed_rows[Builds];
  int unsigned tiles_out[Builds];

  // Idle must be low from the second clock after a tile takes a token other than its
  // start until its last row is taken, which allows for a registered idle_o.
  bit quiet;  // the array went idle and no job has started since
  bit tile_busy[Builds][MaxTiles];
  int unsigned busy_tiles[Builds], busy_late[Builds], busy_later[Builds];
  int unsigned idle_errors;

  // PORT EVENTS
  longint unsigned end_at[Builds][MaxTiles], term_at[Builds][MaxTiles];
  bit end_seen[Builds][MaxTiles];
  longint unsigned item_at[Builds];  // last item taken
  int unsigned end_tile[Builds];  // last tile whose end token was taken

  always @(posedge clk) now++;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < Builds; d++) begin
        // IDLE
        if (sweep_state[d] == SweepShut && !idle[d]) begin
          $error("build %0d: idle fell after the flush", LaneCount[d]);
          errors++;
        end
        if (!job_flush && sweep_state[d] == SweepChecked) begin
          if ((busy_later[d] > tiles_out[d] && idle[d]) || (quiet && !idle[d])) begin
            if (idle_errors < 10)
              $error(
                  "build %0d: idle %0d with %0d tiles in flight",
                  LaneCount[d],
                  idle[d],
                  busy_later[d] - tiles_out[d]
              );
            idle_errors++;
            errors++;
          end
          busy_later[d] = busy_late[d];
          busy_late[d]  = busy_tiles[d];
        end

        // TOKENS AND TERMS
        // A tile is busy from the port's handshake. End tokens are read at the controller's
        // intake first, since the next tile's first item can be taken in the same clock.
        for (int h = 0; h < 2; h++) begin
          if (started && sweep_state[d] == SweepChecked && splat_valid[d][h] && splat_ready[d][h])
          begin
            automatic int unsigned s = job_first + splat_tok[d][h].tile.seq;
            if (s < MaxTiles && splat_tok[d][h].kind != TokStart && !tile_busy[d][s]) begin
              tile_busy[d][s] = 1'b1;
              busy_tiles[d]++;
            end
          end
        end
        for (int h = 0; h < 2; h++) begin
          if (started && sweep_state[d] == SweepChecked && intake_valid[d][h] &&
              intake_ready[d][h] && intake_tok[d][h].kind == TokEnd) begin
            automatic int unsigned s = job_first + intake_tok[d][h].tile.seq;
            if (s < MaxTiles) begin
              end_at[d][s] = tick;
              end_seen[d][s] = 1'b1;
              end_tile[d] = s;
            end
          end
        end
        for (int h = 0; h < 2; h++) begin
          if (started && sweep_state[d] == SweepChecked && intake_valid[d][h] &&
              intake_ready[d][h] && intake_tok[d][h].kind == TokItem) begin
            automatic int unsigned s = job_first + intake_tok[d][h].tile.seq;
            if (s == end_tile[d] + 1 && s < MaxTiles && end_seen[d][end_tile[d]] &&
                term_last[end_tile[d]] && tile_count[s] == 1 &&
                tick - end_at[d][end_tile[d]] <= 256 / LaneCount[d])
              cov_term_then_one[d]++;
            item_at[d] = tick;
          end
        end
        if (started && sweep_state[d] == SweepChecked && term_valid[d] &&
            job_first + term_seq[d] < MaxTiles)
          term_at[d][job_first+term_seq[d]] = tick;

        // ROWS
        if (!pix_valid[d] && job_first == 0 && rows_seen[d] > 16 * run_first &&
            rows_seen[d] < 16 * num_tiles)
          run_gaps[d]++;
        if (pix_valid[d] && pix_ready[d] && sweep_state[d] != SweepChecked) begin
          if (sweep_state[d] == SweepDropped) flushed_rows[d]++;
          if (sweep_state[d] == SweepShut) begin
            $error("build %0d: row %0d of tag %0d after the flush", LaneCount[d], pix[d].row,
                   pix[d].tile.seq);
            errors++;
          end
        end else if (pix_valid[d] && pix_ready[d]) begin
          automatic int unsigned s = job_first + rows_seen[d] / 16;
          automatic int unsigned row = rows_seen[d] % 16;
          if (!collect && flushing) begin
            flushed_rows[d]++;
          end else if (!collect || s >= num_tiles) begin
            $error("build %0d: row %0d of tag %0d beyond the job's rows", LaneCount[d], pix[d].row,
                   pix[d].tile.seq);
            errors++;
          end else begin
            if (row == 0) row0_at[d][s] = now;
            row_at[d][s][row] = tick;
            if (pix[d].tile.seq != tiles[s].seq || pix[d].row != 4'(row)) begin
              $error("build %0d: row %0d of tile %0d arrived as row %0d of tile %0d", LaneCount[d],
                     row, tiles[s].seq, pix[d].row, pix[d].tile.seq);
              errors++;
            end
            for (int unsigned c = 0; c < 16; c++) begin
              dut_pix[d][s][row*16+c][0] = pix[d].pix[c].red;
              dut_pix[d][s][row*16+c][1] = pix[d].pix[c].green;
              dut_pix[d][s][row*16+c][2] = pix[d].pix[c].blue;
              dut_pix[d][s][row*16+c][3] = pix[d].pix[c].trans;
              dut_pix[d][s][row*16+c][4] = pix[d].pix[c].depth_sum;
            end
            rows_seen[d]++;
            if (row == 15) tiles_out[d]++;
          end
        end
      end
    end
    tick++;
  end

  // OUTPUT FORMAT MODELS
  function automatic int rgba8(input real x);
    if (x < 0.0) x = 0.0;
    if (x > 1.0) x = 1.0;
    return int'($floor(x * 255.0 + 0.5));
  endfunction

  function automatic int fp16_code(input real x);
    real m;
    int  ex;
    if (x < 0.0) x = -x;
    if (x < 6.103515625e-05) return 0;
    ex = 0;
    m  = x;
    while (m >= 2.0) begin
      m = m / 2.0;
      ex++;
    end
    while (m < 1.0) begin
      m = m * 2.0;
      ex--;
    end
    // round to nearest even on 10 fraction bits
    m = (m - 1.0) * 1024.0;
    if (m - $floor(m) > 0.5 || (m - $floor(m) == 0.5 && (int'($floor(m)) % 2 == 1))) begin
      m = $floor(m) + 1.0;
    end else begin
      m = $floor(m);
    end
    return (ex + 15) * 1024 + int'(m);
  endfunction

  // SCORING
  real background[4];
  int unsigned rgba_total, rgba_over1, rgba_over4, half_total, half_over2, worst_lsb, worst_ulp;
  int unsigned term_mismatch, term_tiles;
  real worst_trans, worst_depth;

  bit verbose;
  int unsigned shown;

  // Splats at the dilation bound are scored on their own. A channel beyond
  // 4 LSB, or more than 0.1% of channels beyond 1 LSB, fails the run.
  int unsigned bound_pixels, bound_missing, bound_extra, bound_over1, bound_worst_lsb;

  task automatic score_bound(input int unsigned s, input int unsigned p, input real t_d,
                             input real t_r);
    int a, b;
    bound_pixels++;
    if (t_r < 1.0 && t_d == 1.0) begin
      bound_missing++;
      if (verbose) $display("bound tile %0d px %0d: T dut %f ref %f", s, p, t_d, t_r);
    end
    if (t_r == 1.0 && t_d < 1.0) bound_extra++;
    for (int ch = 0; ch < 3; ch++) begin
      a = rgba8(from32(dut_pix[0][s][p][ch]) + t_d * background[ch]);
      b = rgba8(ref_pix[s][p][ch] + t_r * background[ch]);
      if ((a - b > 1) || (b - a > 1)) bound_over1++;
      if (a - b > int'(bound_worst_lsb)) bound_worst_lsb = a - b;
      if (b - a > int'(bound_worst_lsb)) bound_worst_lsb = b - a;
    end
  endtask

  // A term for a tile that the reference never completes, or none for one that had at least
  // TermClocks of splats left after completion
  function automatic bit term_differs(input int d, input int unsigned s);
    return (term_seen[d][s] && !ref_term[s]) || (!term_seen[d][s] && ref_term[s] &&
        (int'(tile_count[s]) - 1 - ref_done_at[s] >= TermClocks * LaneCount[d] / 256));
  endfunction

  task automatic score();
    real dv, rv, t_d, t_r;
    int a, b;
    verbose = $test$plusargs("verbose");
    shown   = 0;
    for (int unsigned s = 0; s < num_tiles; s++) begin
      for (int unsigned p = 0; p < TilePixels; p++) begin
        t_d = from32(dut_pix[0][s][p][3]);
        t_r = ref_pix[s][p][3];
        if (bound_tile[s]) begin
          score_bound(s, p, t_d, t_r);
          continue;
        end
        if ((t_d - t_r > worst_trans) || (t_r - t_d > worst_trans))
          worst_trans = (t_d > t_r) ? t_d - t_r : t_r - t_d;
        dv = from32(dut_pix[0][s][p][4]);
        rv = ref_pix[s][p][4];
        if (rv > 0.0 && ((dv - rv) / rv > worst_depth || (rv - dv) / rv > worst_depth))
          worst_depth = (dv > rv) ? (dv - rv) / rv : (rv - dv) / rv;
        for (int ch = 0; ch < 4; ch++) begin
          if (ch < 3) begin
            dv = from32(dut_pix[0][s][p][ch]) + t_d * background[ch];
            rv = ref_pix[s][p][ch] + t_r * background[ch];
          end else begin
            dv = (1.0 - t_d) + t_d * background[3];
            rv = (1.0 - t_r) + t_r * background[3];
          end
          a = rgba8(dv);
          b = rgba8(rv);
          if (verbose && ((a - b > 1) || (b - a > 1)) && shown < 12) begin
            shown++;
            $display("tile %0d px %0d ch %0d: dut %f ref %f, T dut %f ref %f", s, p, ch, from32(
                     dut_pix[0][s][p][ch]), ref_pix[s][p][ch], t_d, t_r);
          end
          rgba_total++;
          if ((a - b > 1) || (b - a > 1)) rgba_over1++;
          if ((a - b > 4) || (b - a > 4)) rgba_over4++;
          if (a - b > int'(worst_lsb)) worst_lsb = a - b;
          if (b - a > int'(worst_lsb)) worst_lsb = b - a;
          a = fp16_code(dv);
          b = fp16_code(rv);
          half_total++;
          if ((a - b > 2) || (b - a > 2)) half_over2++;
          if (a - b > int'(worst_ulp)) worst_ulp = a - b;
          if (b - a > int'(worst_ulp)) worst_ulp = b - a;
        end
      end
      for (int d = 0; d < Builds; d++) begin
        if (term_differs(d, s)) begin
          term_mismatch++;
          $display("tile %0d at %0d lanes: term %0d, reference %0d at splat %0d of %0d", s,
                   LaneCount[d], term_seen[d][s], ref_term[s], ref_done_at[s], tile_count[s]);
        end
      end
      if (ref_term[s]) term_tiles++;
    end
  endtask

  // SECOND PASS: a job flushed in mid-traffic, then the same job again
  logic [31:0] first_pix[Builds][MaxTiles][TilePixels][5];
  int unsigned rerun_diff;

  // Tiles in flight are dropped by a flush
  task automatic forget_tiles();
    for (int d = 0; d < Builds; d++) begin
      tiles_out[d]  = 0;
      busy_tiles[d] = 0;
      busy_late[d]  = 0;
      busy_later[d] = 0;
      for (int unsigned s = 0; s < MaxTiles; s++) tile_busy[d][s] = 1'b0;
    end
  endtask

  task automatic reset_build(input int d);
    rows_seen[d]  = 0;
    run_gaps[d]   = 0;
    rows_taken[d] = 0;
    row_stop[d]   = -1;
    tiles_out[d]  = 0;
    busy_tiles[d] = 0;
    busy_late[d]  = 0;
    busy_later[d] = 0;
    end_tile[d]   = MaxTiles - 1;
    for (int h = 0; h < 2; h++) begin
      drv_tile[d][h] = job_first + h;
      drv_pos[d][h]  = 0;
    end
    for (int unsigned s = 0; s < MaxTiles; s++) begin
      skip_rest[d][s] = 1'b0;
      tile_busy[d][s] = 1'b0;
      end_seen[d][s]  = 1'b0;
      if (s >= job_first) term_seen[d][s] = 1'b0;
    end
    drv_end[d] = num_tiles;
  endtask

  task automatic reset_streams();
    for (int d = 0; d < Builds; d++) reset_build(d);
  endtask

  task automatic restart();
    started = 1'b0;
    splat_valid <= '0;
    @(posedge clk);
    reset_streams();
    if (job_first > 0 && ref_term[job_first-1]) cov_start_after_term++;
    quiet   = 1'b0;
    collect = 1'b1;
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    started = 1'b1;
  endtask

  task automatic flush_and_rerun();
    int unsigned cycles;
    bit all_rows;
    first_pix = dut_pix;
    restart();
    repeat ($urandom_range(600, 100)) @(posedge clk);
    flush_until_idle("rerun", cycles);
    restart();
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      all_rows = 1'b1;
      for (int d = 0; d < Builds; d++) if (rows_seen[d] < 16 * num_tiles) all_rows = 1'b0;
    end while (!all_rows && cycles < Watchdog);
    if (!all_rows) $fatal(1, "watchdog after the flush");
    for (int d = 0; d < Builds; d++) begin
      for (int unsigned s = 0; s < num_tiles; s++) begin
        for (int unsigned p = 0; p < TilePixels; p++) begin
          for (int ch = 0; ch < 5; ch++) begin
            if (dut_pix[d][s][p][ch] !== first_pix[d][s][p][ch]) rerun_diff++;
          end
        end
      end
    end
    $display("rerun after flush: %0d values differ from the first run", rerun_diff);
    if (rerun_diff != 0) errors++;
  endtask

  // DIRECTED JOBS
  // Streams are always valid and pix_ready is always high, except where a case holds it.
  localparam int unsigned IdleWait = 100;
  localparam int unsigned TermFillers = 47;  // covers the termination window at 256 lanes
  int unsigned idle_latency, flush_latency;
  logic [31:0] golden_pix[Builds][MaxTiles][TilePixels][5];

  task automatic begin_job();
    job_first = num_tiles;
  endtask

  task automatic end_job();
    tiles[num_tiles-1].last = 1'b1;
    for (int unsigned s = job_first; s < num_tiles; s++) reference(s);
  endtask

  task automatic open_tile(output int unsigned s, output int unsigned tx, output int unsigned ty);
    s = num_tiles;
    tx = $urandom_range(89, 0);
    ty = $urandom_range(89, 0);
    tiles[s] = '0;
    tiles[s].tx = tile_coord_t'(tx);
    tiles[s].ty = tile_coord_t'(ty);
    tiles[s].seq = tile_seq_t'(s - job_first);
    tile_first[s] = num_recs;
    tile_count[s] = 0;
    term_last[s] = 1'b0;
    bound_tile[s] = 1'b0;
  endtask

  // Splats near the tile centre, each of which blends at many of its pixels
  task automatic add_visible_tile(input int unsigned n);
    int unsigned s, tx, ty;
    real depth;
    open_tile(s, tx, ty);
    depth = 2.0;
    for (int unsigned k = 0; k < n; k++) begin
      depth = depth + 0.1 + urand() * 0.5;
      add_splat(tx, ty, depth, 2.0, 6.0, 0.3, 0.8, 3.0);
    end
    tile_count[s] = n;
    num_tiles++;
  endtask

  // Opaque splats until the reference completes the tile, then fillers more of them
  task automatic add_term_tile(input int unsigned fillers);
    int unsigned s, tx, ty;
    real depth;
    open_tile(s, tx, ty);
    depth = 2.0;
    do begin
      depth = depth + urand() * 0.5;
      add_splat(tx, ty, depth, 30.0, 40.0, 0.995, 1.0, 2.0);
      tile_count[s]++;
      reference(s);
    end while (!ref_term[s] && tile_count[s] < 16);
    if (!ref_term[s]) $fatal(1, "no termination after 16 opaque splats");
    term_last[s] = (fillers == 0);
    for (int unsigned k = 0; k < fillers; k++) begin
      depth = depth + urand() * 0.5;
      add_splat(tx, ty, depth, 30.0, 40.0, 0.995, 1.0, 2.0);
      tile_count[s]++;
    end
    num_tiles++;
  endtask

  task automatic wait_idle(input string label);
    int unsigned cycles;
    cycles = 0;
    while (idle != '1 && cycles < IdleWait) begin
      @(posedge clk);
      cycles++;
    end
    if (idle != '1) begin
      $error("%s: not idle %0d clocks after the last row", label, cycles);
      errors++;
    end else begin
      quiet = 1'b1;
    end
    if (cycles > idle_latency) idle_latency = cycles;
  endtask

  // Start the job, wait for its last row, then for idle
  // Clocks until every build has delivered the rows of the running job, at most limit
  task automatic wait_rows(input int unsigned limit, output int unsigned cycles,
                           output bit all_rows);
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      all_rows = 1'b1;
      for (int d = 0; d < Builds; d++)
      if (rows_seen[d] < 16 * (num_tiles - job_first)) all_rows = 1'b0;
    end while (!all_rows && cycles < limit);
  endtask

  task automatic run_job(input string label);
    int unsigned cycles;
    bit all_rows;
    wait_idle(label);
    restart();
    wait_rows(Watchdog, cycles, all_rows);
    if (!all_rows) begin
      $fatal(1, "%s: watchdog, rows %0d %0d %0d of %0d", label, rows_seen[0], rows_seen[1],
             rows_seen[2], 16 * (num_tiles - job_first));
    end
    wait_idle(label);
  endtask

  // Raise job_flush until every build is idle, then release it
  task automatic flush_until_idle(input string label, output int unsigned cycles);
    started  = 1'b0;
    collect  = 1'b0;
    flushing = 1'b1;
    splat_valid <= '0;
    job_flush   <= 1'b1;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (idle != '1 && cycles < 2000);
    if (idle != '1) begin
      $error("%s: not idle %0d clocks into the flush", label, cycles);
      errors++;
    end
    forget_tiles();
    quiet = 1'b1;
    flushing = 1'b0;
    job_flush <= 1'b0;
    @(posedge clk);
  endtask

  // A directed flush, counted for the cover points and the flush latency
  task automatic flush(input string label);
    int unsigned cycles;
    for (int d = 0; d < Builds; d++) begin
      if (!idle[d] && tick - item_at[d] <= 8) cov_flush_busy[d]++;
      if (!idle[d] && rows_seen[d] % 16 != 0) cov_flush_half[d]++;
    end
    flush_until_idle(label, cycles);
    if (cycles > flush_latency) flush_latency = cycles;
  endtask

  // Every channel of the job's tiles against the reference and across builds, and terms
  bit silent_pass;  // print the summary of a failing job only
  task automatic check_job(input string label);
    int unsigned channels, over1, over4, half_over, trans_over, diffs, dropped, terms;
    int unsigned blended, missing;
    int a, b, worst;
    real dv, rv, t_d, t_r;
    bit failed;
    channels = 0;
    over1 = 0;
    over4 = 0;
    half_over = 0;
    trans_over = 0;
    diffs = 0;
    dropped = 0;
    terms = 0;
    worst = 0;
    for (int unsigned s = job_first; s < num_tiles; s++) begin
      for (int d = 1; d < Builds; d++) begin
        for (int unsigned p = 0; p < TilePixels; p++) begin
          for (int ch = 0; ch < 5; ch++) begin
            if (dut_pix[d][s][p][ch] !== dut_pix[0][s][p][ch]) diffs++;
          end
        end
      end
      blended = 0;
      missing = 0;
      for (int unsigned p = 0; p < TilePixels; p++) begin
        t_d = from32(dut_pix[0][s][p][3]);
        t_r = ref_pix[s][p][3];
        if (t_r < 1.0) blended++;
        if (t_r < 1.0 && t_d == 1.0) missing++;
        if (t_d - t_r > 1.0 / 32.0 || t_r - t_d > 1.0 / 32.0) trans_over++;
        for (int ch = 0; ch < 4; ch++) begin
          if (ch < 3) begin
            dv = from32(dut_pix[0][s][p][ch]) + t_d * background[ch];
            rv = ref_pix[s][p][ch] + t_r * background[ch];
          end else begin
            dv = (1.0 - t_d) + t_d * background[3];
            rv = (1.0 - t_r) + t_r * background[3];
          end
          a = rgba8(dv);
          b = rgba8(rv);
          channels++;
          if (a - b > 1 || b - a > 1) over1++;
          if (a - b > 4 || b - a > 4) over4++;
          if (a - b > worst) worst = a - b;
          if (b - a > worst) worst = b - a;
          a = fp16_code(dv);
          b = fp16_code(rv);
          if (a - b > 2 || b - a > 2) half_over++;
        end
      end
      if (blended >= 8 && missing == blended) begin
        $error("%s: tag %0d shows none of its %0d splats", label, tiles[s].seq, tile_count[s]);
        dropped++;
      end
      for (int d = 0; d < Builds; d++) begin
        if (term_differs(d, s)) begin
          $error("%s: tag %0d at %0d lanes: term %0d, reference %0d at splat %0d of %0d", label,
                 tiles[s].seq, LaneCount[d], term_seen[d][s], ref_term[s], ref_done_at[s],
                 tile_count[s]);
          terms++;
        end
      end
    end
    failed = diffs != 0 || dropped != 0 || terms != 0 || over4 != 0 || trans_over != 0 ||
        over1 * 1000 > channels || half_over * 1000 > channels;
    if (failed || !silent_pass)
      $display(
          "%s: %0d tiles, %0d RGBA8 channels, %0d beyond 1 LSB, worst %0d LSB, %0d FP16 beyond 2 ulp, %0d T beyond 1/32, %0d build differences",
          label,
          num_tiles - job_first,
          channels,
          over1,
          worst,
          half_over,
          trans_over,
          diffs
      );
    if (failed) begin
      $error("%s: the job differs from the reference or across builds", label);
      errors++;
    end
  endtask

  // Rows of a tile on 16 consecutive clocks and, with spacing, the tile rate of the short
  // run (16 clocks per tile at 256 lanes, one slot more at 128 and 64)
  task automatic check_rows(input string label, input bit spacing);
    int unsigned split, late, bound;
    longint unsigned gap, gap_min, gap_max;
    for (int d = 0; d < Builds; d++) begin
      split = 0;
      late = 0;
      gap_min = '1;
      gap_max = 0;
      bound = (LaneCount[d] == 256) ? 16 : 16 + 256 / LaneCount[d];
      for (int unsigned s = job_first; s < num_tiles; s++) begin
        bit whole;
        whole = 1'b1;
        for (int unsigned r = 1; r < 16; r++) begin
          if (row_at[d][s][r] != row_at[d][s][0] + r) whole = 1'b0;
        end
        if (!whole) begin
          if (split < 4)
            $error("%s: tag %0d at %0d lanes left in pieces", label, tiles[s].seq, LaneCount[d]);
          split++;
        end
        if (s + 1 < num_tiles) begin
          gap = row_at[d][s+1][0] - row_at[d][s][0];
          if (gap < gap_min) gap_min = gap;
          if (gap > gap_max) gap_max = gap;
          if (spacing && gap > bound) late++;
          if (spacing && whole && gap <= bound) cov_rate[d]++;
        end
      end
      if (spacing)
        $display(
            "%s: %0d lanes, row 0 to row 0 of the next tile %0d to %0d clocks (at most %0d)",
            label,
            LaneCount[d],
            gap_min,
            gap_max,
            bound
        );
      if (split != 0 || late != 0) begin
        $error("%s: %0d lanes, %0d tiles in pieces, %0d tiles late", label, LaneCount[d], split,
               late);
        errors++;
      end
    end
  endtask

  task automatic save_golden();
    for (int d = 0; d < Builds; d++)
      for (int unsigned s = job_first; s < num_tiles; s++) golden_pix[d][s] = dut_pix[d][s];
  endtask

  task automatic check_golden(input string label);
    int unsigned diffs;
    diffs = 0;
    for (int d = 0; d < Builds; d++) begin
      for (int unsigned s = job_first; s < num_tiles; s++) begin
        for (int unsigned p = 0; p < TilePixels; p++) begin
          for (int ch = 0; ch < 5; ch++) begin
            if (dut_pix[d][s][p][ch] !== golden_pix[d][s][p][ch]) diffs++;
          end
        end
      end
    end
    if (diffs != 0) begin
      $error("%s: %0d values differ from the run without a flush", label, diffs);
      errors++;
    end
  endtask

  // CASE: short tiles back to back
  task automatic case_back_to_back();
    begin_job();
    for (int unsigned k = 0; k < 8; k++) add_visible_tile(1);
    for (int unsigned k = 0; k < 8; k++) add_visible_tile(2);
    for (int unsigned k = 0; k < 8; k++) add_visible_tile(1 + k % 2);
    end_job();
    run_job("back to back");
    check_job("back to back");
    check_rows("back to back", 1'b1);
  endtask

  // CASE: tiles ended by their terminating splat, each followed at once by a one-splat tile
  task automatic case_term_then_one();
    begin_job();
    for (int unsigned k = 0; k < 6; k++) begin
      add_term_tile(0);
      add_visible_tile(1);
      if (k == 2) add_visible_tile(6);
    end
    end_job();
    run_job("term then one splat");
    check_job("term then one splat");
    check_rows("term then one splat", 1'b0);
  endtask

  // CASE: the terminating splat followed by 0 to TermFillers more, so that the term meets
  // the end token at every offset across the window
  task automatic case_term_at_end();
    longint off, off_min, off_max;
    int unsigned at_end;
    begin_job();
    for (int unsigned m = 0; m <= TermFillers; m++) add_term_tile(m);
    add_visible_tile(1);
    end_job();
    run_job("term at tile end");
    check_job("term at tile end");
    check_rows("term at tile end", 1'b0);
    for (int d = 0; d < Builds; d++) begin
      off_min = 1 << 30;
      off_max = -(1 << 30);
      at_end  = 0;
      for (int unsigned s = job_first; s < num_tiles; s++) begin
        if (term_seen[d][s] && end_seen[d][s]) begin
          off = longint'(term_at[d][s]) - longint'(end_at[d][s]);
          if (off < off_min) off_min = off;
          if (off > off_max) off_max = off;
          if (off < 256 / LaneCount[d] && -off < 256 / LaneCount[d]) at_end++;
        end
      end
      cov_term_at_end[d] += at_end;
      $display(
          "term at tile end: %0d lanes, term %0d to %0d clocks from the end token, %0d in its slot",
          LaneCount[d], off_min, off_max, at_end);
    end
  endtask

  // CASE: flushes while the tree holds splats and while a tile is half taken, each followed
  // by the same job, which must repeat its first run bit for bit
  localparam int FlushAfter[14] = '{2, 3, 5, 8, 12, 17, 23, 30, 38, 47, 57, 68, 80, 95};
  localparam int HalfTile[4] = '{0, 0, 2, 3};
  localparam int HalfRows[4] = '{1, 8, 15, 8};

  task automatic case_flush();
    int unsigned cycles;
    bit stopped;
    begin_job();
    add_visible_tile(3);
    add_term_tile(20);
    add_visible_tile(1);
    add_visible_tile(6);
    add_tile(1);
    add_visible_tile(2);
    end_job();
    run_job("flush job");
    check_job("flush job");
    save_golden();

    foreach (FlushAfter[i]) begin
      wait_idle("flush in the tree");
      restart();
      repeat (FlushAfter[i]) @(posedge clk);
      flush("flush in the tree");
      run_job("after flush in the tree");
      check_golden($sformatf("flush %0d clocks after start", FlushAfter[i]));
      check_rows("after flush in the tree", 1'b0);
    end
    check_job("after flush in the tree");

    foreach (HalfTile[i]) begin
      wait_idle("flush in a tile");
      restart();
      for (int d = 0; d < Builds; d++) row_stop[d] = 16 * HalfTile[i] + HalfRows[i];
      cycles = 0;
      do begin
        @(posedge clk);
        cycles++;
        stopped = 1'b1;
        for (int d = 0; d < Builds; d++) if (rows_taken[d] < row_stop[d]) stopped = 1'b0;
      end while (!stopped && cycles < Watchdog);
      repeat (12) @(posedge clk);
      for (int d = 0; d < Builds; d++) begin
        if (rows_seen[d] != row_stop[d] || !pix_valid[d]) begin
          $error("flush in a tile: %0d lanes took %0d rows of %0d, pix_valid %0d", LaneCount[d],
                 rows_seen[d], row_stop[d], pix_valid[d]);
          errors++;
        end
      end
      flush("flush in a tile");
      run_job("after flush in a tile");
      check_golden($sformatf("flush after %0d rows of tile %0d", HalfRows[i], HalfTile[i]));
      check_rows("after flush in a tile", 1'b0);
    end
    check_job("after flush in a tile");
  endtask

  // CASE: jobs after a job whose last tile terminated, by its last splat or in mid-list
  task automatic case_after_term();
    begin_job();
    add_term_tile(0);
    end_job();
    run_job("one terminated tile");
    check_job("one terminated tile");

    begin_job();
    add_visible_tile(1);
    add_visible_tile(2);
    add_visible_tile(1);
    end_job();
    run_job("after one terminated tile");
    check_job("after one terminated tile");
    check_rows("after one terminated tile", 1'b0);

    begin_job();
    add_visible_tile(2);
    add_visible_tile(1);
    add_term_tile(30);
    end_job();
    run_job("last tile terminated");
    check_job("last tile terminated");

    // new termination level for the next job, presented before its start
    t_term = from32(f32(1.0e-3));
    job.t_term = f32(t_term);
    begin_job();
    for (int unsigned k = 0; k < 3; k++) add_visible_tile(1);
    add_visible_tile(4);
    end_job();
    run_job("after last tile terminated");
    check_job("after last tile terminated");
    check_rows("after last tile terminated", 1'b0);
    t_term = from32(f32(1.0e-4));
    job.t_term = f32(t_term);
  endtask

  // CASE: a flush, and apart from it a job start without a flush, placed 0 to 12 clocks after
  // the array takes the first item of a tile and after it offers the first row of a tile
  localparam int SweepOffsets = 13;
  localparam int unsigned SweepTag = 1;  // tile whose first item is the item event
  localparam int unsigned SweepWatchdog = 4000;
  localparam string SweepKind[2] = '{"flush", "start"};
  localparam string SweepEvent[2] = '{"first item", "first row"};
  int unsigned cov_sweep[2][2][Builds][SweepOffsets];  // kind, event, build, offset
  int unsigned sweep_runs[2][2], sweep_latency;
  int unsigned swept_first, swept_end, next_first, next_end;
  longint event_at[Builds];  // clock of the build's event, -1 before it
  longint unsigned sweep_from;

  task automatic use_job(input int unsigned first, input int unsigned stop);
    job_first = first;
    num_tiles = stop;
  endtask

  // Seen within the clock, so that the flush can be raised in the event's own clock
  function automatic bit event_now(input int d, input int unsigned ev);
    if (ev == 1) return pix_valid[d] && pix[d].row == 4'd0 && pix[d].tile.seq == '0;
    for (int h = 0; h < 2; h++) begin
      if (splat_valid[d][h] && splat_ready[d][h] && splat_tok[d][h].kind == TokItem &&
          splat_tok[d][h].tile.seq == tile_seq_t'(SweepTag))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Rows of the running job, then idle; a stall is flushed so that the sweep goes on
  task automatic sweep_rows(input string label);
    int unsigned cycles;
    bit all_rows;
    wait_rows(SweepWatchdog, cycles, all_rows);
    if (!all_rows) begin
      $error("%s: rows %0d %0d %0d of %0d after %0d clocks", label, rows_seen[0], rows_seen[1],
             rows_seen[2], 16 * (num_tiles - job_first), cycles);
      errors++;
      flush_until_idle(label, cycles);
      return;
    end
    wait_idle(label);
  endtask

  // Per build and tile, the values that differ from the undisturbed run, with the first
  // pixel's transmittance and red against the reference
  task automatic show_differences(input string label);
    int unsigned diffs, first;
    real t_d, red;
    for (int d = 0; d < Builds; d++) begin
      for (int unsigned s = job_first; s < num_tiles; s++) begin
        diffs = 0;
        first = TilePixels;
        for (int unsigned p = 0; p < TilePixels; p++) begin
          for (int ch = 0; ch < 5; ch++) begin
            if (dut_pix[d][s][p][ch] !== golden_pix[d][s][p][ch]) begin
              diffs++;
              if (first == TilePixels) first = p;
            end
          end
        end
        if (diffs != 0) begin
          t_d = from32(dut_pix[d][s][first][3]);
          red = from32(dut_pix[d][s][first][0]);
          $display("%s: %0d lanes, tag %0d: %0d values differ, pixel %0d T %f red %f", label,
                   LaneCount[d], tiles[s].seq, diffs, first, t_d, red);
          $display("%s: reference T %f red %f", label, ref_pix[s][first][3], ref_pix[s][first][0]);
        end
      end
    end
  endtask

  // Each build takes its flush or start at its own distance from its own event. The flush or
  // start is raised within the clock, the build's streams still offer their tokens until the
  // clock ends, and rows handed over in that clock belong to the old job. After a start the
  // build's streams carry the next job from the clock after the start.
  task automatic sweep_once(input int unsigned kind, input int unsigned ev, input int offset);
    string label;
    longint raised_at[Builds];
    int unsigned cycles;
    bit done;
    label = $sformatf("%s %0d clocks after the %s", SweepKind[kind], offset, SweepEvent[ev]);
    use_job(swept_first, swept_end);
    wait_idle(label);
    for (int d = 0; d < Builds; d++) begin
      event_at[d] = -1;
      raised_at[d] = -1;
      sweep_state[d] = (kind == 0) ? SweepChecked : SweepUnchecked;
    end
    restart();

    cycles = 0;
    do begin
      @(negedge clk);
      for (int d = 0; d < Builds; d++) begin
        if (raised_at[d] >= 0 && now == raised_at[d] + 1) begin
          splat_valid[d] <= '0;
          own_start[d]   <= 1'b0;
          if (kind == 1) begin
            use_job(next_first, next_end);
            reset_build(d);
            sweep_state[d] = SweepChecked;
          end
        end
        if (event_at[d] < 0 && event_now(d, ev)) event_at[d] = now;
        if (event_at[d] >= 0 && raised_at[d] < 0 && now == event_at[d] + offset) begin
          raised_at[d]   = now;
          sweep_state[d] = SweepDropped;
          if (kind == 0) own_flush[d] <= 1'b1;
          else own_start[d] <= 1'b1;
          cov_sweep[kind][ev][d][offset]++;
        end
      end
      cycles++;
      done = 1'b1;
      for (int d = 0; d < Builds; d++) if (raised_at[d] < 0 || now <= raised_at[d]) done = 1'b0;
    end while (!done && cycles < SweepWatchdog);
    sweep_runs[kind][ev]++;

    // A build that missed its event is flushed like the others
    for (int d = 0; d < Builds; d++) begin
      if (event_at[d] < 0) begin
        $error("%s: no %s at %0d lanes", label, SweepEvent[ev], LaneCount[d]);
        errors++;
        sweep_state[d] = SweepDropped;
        own_flush[d] <= 1'b1;
        kind = 0;
      end
    end

    // Each build's flush is held until that build is idle
    if (kind == 0) begin
      cycles = 0;
      do begin
        @(posedge clk);
        cycles++;
        for (int d = 0; d < Builds; d++) begin
          if (own_flush[d] && idle[d]) begin
            own_flush[d] <= 1'b0;
            sweep_state[d] = SweepShut;
          end
        end
      end while (own_flush != '0 && cycles < 2000);
      if (own_flush != '0) begin
        $error("%s: not idle %0d clocks into the flush, idle %b", label, cycles, idle);
        errors++;
        own_flush <= '0;
      end
      if (cycles > sweep_latency) sweep_latency = cycles;
      @(posedge clk);
      forget_tiles();
      use_job(next_first, next_end);
      restart();
    end
    for (int d = 0; d < Builds; d++) sweep_state[d] = SweepChecked;
    own_start <= '0;

    sweep_rows(label);
    check_job(label);
    check_rows(label, 1'b0);
    check_golden(label);
    show_differences(label);
  endtask

  task automatic case_sweep();
    begin_job();
    add_visible_tile(1);
    add_visible_tile(2);
    add_visible_tile(1);
    end_job();
    swept_first = job_first;
    swept_end   = num_tiles;
    run_job("swept job");
    check_job("swept job");

    begin_job();
    add_visible_tile(2);
    add_visible_tile(1);
    end_job();
    next_first = job_first;
    next_end   = num_tiles;
    run_job("job after the sweep");
    check_job("job after the sweep");
    save_golden();

    silent_pass = 1'b1;
    sweep_from  = now;
    for (int unsigned kind = 0; kind < 2; kind++) begin
      for (int unsigned ev = 0; ev < 2; ev++) begin
        for (int k = 0; k < SweepOffsets; k++) sweep_once(kind, ev, k);
        $display("%s after the %s: %0d runs", SweepKind[kind], SweepEvent[ev],
                 sweep_runs[kind][ev]);
      end
    end
    silent_pass = 1'b0;
    use_job(next_first, next_end);
    check_job("after the swept flushes and starts");
    $display("sweep: %0d clocks, idle %0d clocks into a flush at most", now - sweep_from,
             sweep_latency);
  endtask

  task automatic report_cover();
    string names[5] = '{"rate", "term then one", "term at end", "flush busy", "flush half"};
    int unsigned hits[5];
    for (int d = 0; d < Builds; d++) begin
      hits = '{
          cov_rate[d],
          cov_term_then_one[d],
          cov_term_at_end[d],
          cov_flush_busy[d],
          cov_flush_half[d]
      };
      $display(
          "COVER %0d lanes: rate %0d, term then one %0d, term at end %0d, flush busy %0d, flush half %0d",
          LaneCount[d], hits[0], hits[1], hits[2], hits[3], hits[4]);
      foreach (hits[i]) begin
        if (hits[i] == 0) begin
          $error("%0d lanes: cover point %s not hit", LaneCount[d], names[i]);
          errors++;
        end
      end
    end
    for (int d = 0; d < Builds; d++) begin
      for (int unsigned kind = 0; kind < 2; kind++) begin
        for (int unsigned ev = 0; ev < 2; ev++) begin
          string counts;
          counts = "";
          for (int k = 0; k < SweepOffsets; k++) begin
            counts = {counts, $sformatf(" %0d", cov_sweep[kind][ev][d][k])};
            if (cov_sweep[kind][ev][d][k] == 0) begin
              $error("%0d lanes: cover point %s %0d clocks after the %s not hit", LaneCount[d],
                     SweepKind[kind], k, SweepEvent[ev]);
              errors++;
            end
          end
          $display("COVER %0d lanes: %s after the %s at 0 to %0d clocks:%s", LaneCount[d],
                   SweepKind[kind], SweepEvent[ev], SweepOffsets - 1, counts);
        end
      end
    end
    $display("COVER job start after a terminated last tile: %0d", cov_start_after_term);
    if (cov_start_after_term == 0) begin
      $error("cover point start after term not hit");
      errors++;
    end
  endtask

  task automatic directed_jobs();
    valid_pct = 100;
    ready_pct = 100;
    idle_latency = 0;
    flush_latency = 0;
    case_back_to_back();
    case_term_then_one();
    case_term_at_end();
    case_flush();
    case_after_term();
    case_sweep();
    $display("directed jobs: %0d tiles, idle %0d clocks after a job, %0d into a flush at most",
             num_tiles, idle_latency, flush_latency);
    $display("directed jobs: %0d rows dropped by flushes, idle errors %0d",
             flushed_rows[0] + flushed_rows[1] + flushed_rows[2], idle_errors);
    report_cover();
  endtask

  // MAIN
  initial begin
    int unsigned cycles;
    bit all_rows;
    errors = 0;
    num_tiles = 0;
    job_first = 0;
    num_recs = 0;
    valid_pct = 80;
    ready_pct = 70;
    if ($value$plusargs("valid_pct=%d", valid_pct)) $display("valid_pct %0d", valid_pct);
    if ($value$plusargs("ready_pct=%d", ready_pct)) $display("ready_pct %0d", ready_pct);
    // the model reads the job fields as stored, in binary32
    k_sigma = from32(f32(3.0));
    alpha_cap = from32(f32(0.99));
    alpha_min = from32(f32(1.0 / 255.0));
    t_term = from32(f32(1.0e-4));
    job = '0;
    job.k_sigma = f32(k_sigma);
    job.alpha_cap = f32(alpha_cap);
    job.alpha_min = f32(alpha_min);
    job.t_term = f32(t_term);
    for (int ch = 0; ch < 4; ch++) background[ch] = urand();
    job_start   = 1'b0;
    job_flush   = 1'b0;
    own_start   = '0;
    own_flush   = '0;
    splat_valid = '0;
    for (int d = 0; d < Builds; d++) begin
      for (int h = 0; h < 2; h++) splat_tok[d][h] = idle_token();
    end
    pix_ready = '0;

    // directed tiles first, then random kinds
    add_tile(1);
    add_tile(2);
    add_tile(3);
    add_tile(4);
    add_tile(5);
    add_tile(0);
    add_tile(1);
    add_tile(2);
    add_bound_tile();
    while (num_tiles < 40) add_tile($urandom_range(5, 0));
    add_bound_tile();
    add_short_run();
    tiles[num_tiles-1].last = 1'b1;
    for (int unsigned s = 0; s < num_tiles; s++) reference(s);

    for (int d = 0; d < Builds; d++) begin
      rows_seen[d] = 0;
      row_stop[d] = -1;
      work_cycles[d] = 0;
      accept_cycles[d] = 0;
      for (int h = 0; h < 2; h++) begin
        drv_tile[d][h] = h;
        drv_pos[d][h]  = 0;
      end
      drv_end[d] = num_tiles;
      sweep_state[d] = SweepChecked;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    collect = 1'b1;
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    started = 1'b1;

    cycles  = 0;
    do begin
      @(posedge clk);
      cycles++;
      all_rows = 1'b1;
      for (int d = 0; d < Builds; d++) if (rows_seen[d] < 16 * num_tiles) all_rows = 1'b0;
    end while (!all_rows && cycles < Watchdog);
    // A stall ends the run, so that a hung design costs one watchdog only
    if (!all_rows) begin
      $fatal(1, "watchdog: rows %0d %0d %0d of %0d", rows_seen[0], rows_seen[1], rows_seen[2],
             16 * num_tiles);
    end
    repeat (100) @(posedge clk);
    for (int d = 0; d < Builds; d++) begin
      if (!idle[d]) begin
        $error("build %0d not idle at the end", LaneCount[d]);
        errors++;
      end
    end
    if (idle == '1) quiet = 1'b1;

    // bit identity across lane counts
    for (int d = 1; d < Builds; d++) begin
      for (int unsigned s = 0; s < num_tiles; s++) begin
        for (int unsigned p = 0; p < TilePixels; p++) begin
          for (int ch = 0; ch < 5; ch++) begin
            if (dut_pix[d][s][p][ch] !== dut_pix[0][s][p][ch]) begin
              if (errors < 20)
                $error(
                    "tile %0d pixel %0d value %0d: %08x at %0d lanes, %08x at %0d lanes",
                    s,
                    p,
                    ch,
                    dut_pix[d][s][p][ch],
                    LaneCount[d],
                    dut_pix[0][s][p][ch],
                    LaneCount[0]
                );
              errors++;
            end
          end
        end
      end
    end

    score();
    $display("raster: %0d tiles, %0d splats, %0d cycles", num_tiles, num_recs, cycles);
    $display("RGBA8: %0d channels, %0d beyond 1 LSB, %0d beyond 4 LSB, worst %0d LSB", rgba_total,
             rgba_over1, rgba_over4, worst_lsb);
    $display("FP16: %0d channels, %0d beyond 2 ulp, worst %0d ulp", half_total, half_over2,
             worst_ulp);
    $display("terminating tiles %0d, termination mismatches %0d", term_tiles, term_mismatch);
    $display(
        "dilation bound: %0d pixels, %0d blended by the reference only, %0d by the design only, %0d RGB channels beyond 1 LSB, worst %0d LSB",
        bound_pixels, bound_missing, bound_extra, bound_over1, bound_worst_lsb);
    if (bound_worst_lsb > 4) begin
      $error("dilation bound: a channel is %0d LSB off", bound_worst_lsb);
      errors++;
    end
    if (bound_over1 * 1000 > bound_pixels * 3) begin
      $error("dilation bound: %0d RGB channels beyond 1 LSB, above 0.1%%", bound_over1);
      errors++;
    end
    $display("transmittance worst abs error %g, depth sum worst rel error %g", worst_trans,
             worst_depth);
    for (int d = 0; d < Builds; d++)
    $display(
        "%0d lanes: accept %0d of %0d work cycles", LaneCount[d], accept_cycles[d], work_cycles[d]
    );
    // short run: from row 0 of its second tile to row 0 of its last
    for (int d = 0; d < Builds; d++) begin
      automatic
      real
      per_tile = real'(row0_at[d][num_tiles-1] - row0_at[d][run_first+1]) / real'(RunTiles - 2);
      $display("%0d lanes: short run %.2f clocks per tile, %0d clocks without a row", LaneCount[d],
               per_tile, run_gaps[d]);
      // The writer stand-in takes a row per clock when always ready, so a
      // tile is 16 clocks. A slot of 256/Lanes clocks may round each up.
      if (ready_pct == 100 && valid_pct == 100 && per_tile > 16.0 + 256.0 / LaneCount[d]) begin
        $error("%0d lanes: short tiles take %.2f clocks each", LaneCount[d], per_tile);
        errors++;
      end
      if (ready_pct == 100 && valid_pct == 100 && LaneCount[d] == 256 && run_gaps[d] != 0) begin
        $error("256 lanes: the short run left %0d clocks without a row", run_gaps[d]);
        errors++;
      end
    end
    if (term_mismatch != 0) begin
      $error("%0d tiles terminate differently from the reference", term_mismatch);
      errors++;
    end
    if (rgba_over4 != 0 || rgba_over1 * 1000 > rgba_total) begin
      $error("RGBA8 accuracy target missed");
      errors++;
    end
    if (half_over2 * 1000 > half_total) begin
      $error("FP16 accuracy target missed");
      errors++;
    end
    flush_and_rerun();
    directed_jobs();
    if (errors == 0) $display("tb_raster: PASS");
    else $fatal(1, "tb_raster: FAIL with %0d errors", errors);
    $finish;
  end

  // COVER PROPERTIES at the ports
  for (genvar d = 0; d < Builds; d++) begin : g_cover
    for (genvar h = 0; h < 2; h++) begin : g_stream
      cp_term_with_end :
      cover property (@(posedge clk) term_valid[d] && splat_valid[d][h] && splat_ready[d][h] &&
                      splat_tok[d][h].kind == TokEnd && splat_tok[d][h].tile.seq == term_seq[d]);
      cp_end_and_item :
      cover property (@(posedge clk) splat_valid[d][h] && splat_ready[d][h] &&
                      splat_tok[d][h].kind == TokEnd && splat_valid[d][1-h] &&
                      splat_ready[d][1-h] && splat_tok[d][1-h].kind == TokItem);
    end
    cp_flush_busy :
    cover property (@(posedge clk) $rose(job_flush) && !idle[d]);
    cp_flush_in_tile :
    cover property (@(posedge clk) $rose(job_flush) && pix_valid[d] && pix[d].row != 4'd0);
  end

endmodule
