// BLEND ARRAY OUTPUT
// Rows of the tile at the raster's pixel port, seen from its ports only. A tile leaves the
// array as 16 row handshakes in any row order, so the count restarts with each new tile.
// drain_rows is 0 between tiles and 1 to 15 while a tile is half drained.
localparam int TileRows = 16;

logic pix_take;
dgs_pkg::pix_row_t pix_row;
logic raster_flush;
logic raster_start;

`ifdef DGS_GATE_LEVEL
// The flat netlist has no blend array instance, so its port is not watched there
assign pix_take = 1'b0;
assign pix_row = '0;
assign raster_flush = 1'b0;
assign raster_start = 1'b0;
`else
assign pix_take = u_dut.u_raster.pix_valid_o && u_dut.u_raster.pix_ready_i;
assign pix_row = u_dut.u_raster.pix_o;
assign raster_flush = u_dut.u_raster.job_flush_i;
assign raster_start = u_dut.u_raster.job_start_i;
`endif

int drain_rows = 0;
logic [15:0] drain_mask = '0;
longint drain_tile = -1;  // view and sequence of the tile at the port
longint rows_taken = 0;

always @(posedge clk or negedge rst_n) begin : drain_count
  longint tile;
  logic [15:0] mask;
  if (!rst_n) begin
    drain_rows <= 0;
    drain_mask <= '0;
    drain_tile <= -1;
    rows_taken <= 0;
  end else if (raster_start && !pix_take) begin
    drain_rows <= 0;
    drain_mask <= '0;
    drain_tile <= -1;
  end else if (pix_take) begin
    tile = (longint'(pix_row.tile.view) << 16) | longint'(pix_row.tile.seq);
    mask = (tile == drain_tile && drain_rows != 0 && !raster_start) ? drain_mask : '0;
    if (mask[pix_row.row])
      fail($sformatf("row %0d of tile %0d left the array twice", pix_row.row, pix_row.tile.seq));
    mask[pix_row.row] = 1'b1;
    drain_mask <= &mask ? '0 : mask;
    drain_rows <= &mask ? 0 : $countones(mask);
    drain_tile <= tile;
    rows_taken <= rows_taken + 1;
  end
end

// Rows of the tile at the port when the raster is flushed after a stop. The flush is armed by
// stop_drain_arm, and the first clock of job_flush_i after it is recorded.
bit flush_armed = 1'b0;
bit flush_seen = 1'b0;
int flush_rows = 0;
longint flush_edge = 0;

always @(posedge clk) begin : flush_watch
  if (rst_n && flush_armed && raster_flush) begin
    flush_armed <= 1'b0;
    flush_seen  <= 1'b1;
    flush_rows  <= drain_rows;
    flush_edge  <= longint'(cycle);
  end
end

function automatic void stop_drain_arm();
  flush_armed = 1'b1;
  flush_seen  = 1'b0;
  flush_rows  = 0;
endfunction

function automatic bit half_drained(input int rows);
  return rows > 0 && rows < TileRows;
endfunction

// TILE BY TILE COMPARISON
// Every tile of every plane must meet the accuracy targets on its own channels.
task automatic check_tiles(input int id);
  int bad = tb_job_check_tiles(id);
  if (bad != 0) fail($sformatf("job %0d: %0d tiles miss the targets", id, bad));
endtask

// STOP WHILE A TILE IS HALF DRAINED
// A stereo job is stopped once tile StopTile has started to leave the array, by ABORT or by an
// error response on a read, delay clocks later. The delay sweeps a range of clocks, so that
// the stop meets the tile part way through its rows on some runs. The rows of the tile at the
// port are recorded at the stop point and at the raster's flush, and each stopped job is
// followed by a job of another pose that must match the model tile by tile. The run fails if
// no flush met a half-drained tile.
localparam int StopTile = 5;
localparam int StopDelays = 24;

task automatic wait_tile_drain(input int tile, input longint bound, output bit seen);
  longint waited = 0;
  seen = 1'b1;
  while (!(drain_rows != 0 && drain_tile[15:0] >= tile)) begin
    @(negedge clk);
    if (++waited > bound) begin
      seen = 1'b0;
      return;
    end
  end
endtask

task automatic test_drain_stop(input int seed, input bit by_error);
  int hits = 0;
  int stop_hits = 0;
  int clean_id;
  string what = by_error ? "read error" : "ABORT";
  reg_write(RegIrqEnable, IrqJobDone);
  for (int delay = 0; delay < StopDelays; delay++) begin
    int id;
    int next_id;
    longint bound;
    longint stop_edge;
    longint reads_at_post;
    longint writes_at_post;
    int stop_rows;
    bit seen;
    status_t word;

    // stopped job
    tb_mem_config(mem_seed + delay, 20, 60, 40, 120, 0, 0, 0, 0, 0, 1, 0);
    load_scene("back_to_back", seed, 0);
    reg_write(RegJobTag, 'h8A0 + delay);
    reg_write(RegMemErrInfo, 32'h8000_0000);
    tb_batch_begin();
    tb_mem_error_log_clear();
    submit(id);
    bound = tb_job_cycle_bound(id, 4);
    wait_tile_drain(StopTile, bound, seen);
    if (!seen) begin
      fail($sformatf("delay %0d: tile %0d never left the array", delay, StopTile));
      break;
    end
    repeat (delay) @(negedge clk);
    stop_watch_start();
    stop_drain_arm();
    if (by_error) begin
      tb_mem_inject(1, 0, 64'h100_0000_0000, 1, 0, 2 + delay % 2, 0, 0, 0);
      error_log_wait(1, bound, seen);
      stop_edge = longint'(cycle);
      tb_mem_inject(0, 0, 0, 0, 0, 0, 0, 0, 0);
      if (!seen) fail($sformatf("delay %0d: no read error response was taken", delay));
    end else begin
      reg_write(RegCmd, CmdAbort);
      stop_edge = axil_bvalid_edge;
    end
    stop_rows = drain_rows;

    collect_status(1, bound);
    tb_mem_counts(reads_at_post, writes_at_post);
    if (tb_mem_idle() == 0) fail("memory transfers outstanding after the status word");
    word = statuses.pop_front();
    if (by_error) begin
      check_job(id, word, StatusMemCode, 1'b0);
      if (error_edge != NoEdge) check_stop($sformatf("%s at delay %0d", what, delay),
                                           error_edge + MemStopClocks);
    end else begin
      check_job(id, word, StatusAbortedCode, 1'b0);
      check_stop($sformatf("%s at delay %0d", what, delay), stop_edge);
    end
    if (tb_job_check_writes(id, 0) != 0) fail("the stopped job changed bytes around its planes");
    expect_no_transfers_since(reads_at_post, writes_at_post, 100, "the status word");
    finish_batch(0);
    if (flush_seen && half_drained(flush_rows)) hits++;
    if (half_drained(stop_rows)) stop_hits++;
    $display(
        "DRAIN %s at delay %0d: tile %0d at the port with %0d rows at the stop point, %s",
        what, delay, drain_tile[15:0], stop_rows,
        flush_seen ? $sformatf("%0d rows at the flush %0d clocks later", flush_rows,
                                flush_edge - stop_edge) : "no flush seen");
    flush_armed = 1'b0;

    // next job, another pose over the same records and planes
    memory_random(1'b0);
    load_scene("back_to_back", seed, 1);
    reg_write(RegJobTag, 'h8C0 + delay);
    reg_write(RegMemErrInfo, 32'h8000_0000);
    run_one(-1, 1, next_id);
    check_tiles(next_id);
  end
  $display("COVER %s with a tile half drained at the stop point: %s (%0d of %0d)", what,
           stop_hits > 0 ? "hit" : "not hit", stop_hits, StopDelays);
  $display("COVER %s with a tile half drained at the flush: %s (%0d of %0d)", what,
           hits > 0 ? "hit" : "not hit", hits, StopDelays);
  if (hits == 0) fail($sformatf("no %s met a tile half drained at the flush", what));
endtask

// JOB AFTER A TERMINATED LAST TILE
// A job whose last tile terminates, with a second job queued behind it, so that the second
// starts as soon as the first has ended. Variants 0 and 1 of term_last are one tile, whose
// sequence tag 0 is also that of the next job's first tile, terminated by its last splat and
// by its first. Variant 2 has every tile of two views terminate. The model must agree that
// every tile of the first job terminates and that no tile of the second does, and both jobs
// must match the model tile by tile.
localparam int TermLastVariants[3] = '{0, 1, 2};

task automatic test_term_next(input int seed);
  int queued_hits = 0;
  reg_write(RegIrqEnable, IrqJobDone);
  foreach (TermLastVariants[k]) begin
    int variant = TermLastVariants[k];
    int ids[2];
    longint bound;
    longint pairs;
    longint max_list;
    longint terminated;
    longint projected;
    longint culled;
    longint nonfinite;
    longint tiles;
    longint keys_min;
    longint length;
    longint taken;
    bit queued;
    logic [31:0] state;
    status_t word;

    // the second job is queued while the first runs
    tb_mem_config(mem_seed + k, 150, 400, 40, 120, 0, 0, 0, 0, 0, 1, 0);
    load_scene("term_last", seed, variant);
    tb_batch_begin();
    submit(ids[0]);
    load_scene("term_last", seed, 8);
    submit(ids[1]);
    reg_read(RegState, state);
    queued = state[0] && state[7:4] != 0;
    if (queued) queued_hits++;
    bound = tb_job_cycle_bound(ids[0], 4) + tb_job_cycle_bound(ids[1], 4);

    // the scene's intent in the model
    tb_job_model_counts(ids[0], pairs, max_list, terminated);
    tb_job_expected_perf(ids[0], projected, culled, nonfinite, tiles, keys_min);
    void'(tb_job_tile_list(ids[0], 0, 0, length, taken));
    $display("TERMLAST variant %0d: model %0d of %0d tiles terminated, tile (0,0) takes %0d of %0d splats; second job %s",
             variant, terminated, tiles, taken, length, queued ? "queued" : "not queued");
    if (terminated != tiles || tiles == 0)
      fail($sformatf("variant %0d: the model does not terminate every tile", variant));
    if (variant == 0 && taken != length)
      fail("variant 0: the model does not terminate the tile at its last splat");
    if (variant != 0 && taken >= length)
      fail($sformatf("variant %0d: the model drops no splat of tile (0,0)", variant));
    tb_job_model_counts(ids[1], pairs, max_list, terminated);
    if (terminated != 0) fail("the second job has a tile that terminates in the model");
    if (!queued) fail($sformatf("variant %0d: the second job was not queued", variant));

    collect_status(2, bound);
    for (int j = 0; j < 2; j++) begin
      word = statuses.pop_front();
      check_job(ids[j], word, -1, j == 1);
      check_tiles(ids[j]);
    end
    finish_batch(0);
  end
  $display("COVER job queued behind a job whose last tile terminates: %s (%0d of %0d)",
           queued_hits > 0 ? "hit" : "not hit", queued_hits, $size(TermLastVariants));
endtask
