// WAIT AT TILE CHANGES
// Taken from the blend array's splat streams and termination port while tile_wait_armed is set,
// and restarted at every job start of the array.
logic [1:0] wait_take;
splat_tok_t [1:0] wait_tok;
logic wait_term;
tile_seq_t wait_term_seq;

`ifdef DGS_GATE_LEVEL
// The flat netlist has no blend array instance, so the probe sees no tile there
assign wait_take = '0;
assign wait_tok = '0;
assign wait_term = 1'b0;
assign wait_term_seq = '0;
`else
assign wait_take = u_dut.u_raster.splat_valid_i & u_dut.u_raster.splat_ready_o;
assign wait_tok = u_dut.u_raster.splat_tok_i;
assign wait_term = u_dut.u_raster.term_valid_o;
assign wait_term_seq = u_dut.u_raster.term_seq_o;
`endif

bit tile_wait_armed = 1'b0;

function automatic void tile_wait_arm();
  tile_wait_armed = 1'b1;
endfunction

// stream state
bit stream_open[2];
bit stream_dropping[2];  // terminated, later tokens of the tile are dropped
bit stream_headed[2];
tile_seq_t stream_seq[2];

// last head and finish of each sequence parity
bit head_seen[2];
tile_seq_t head_seq[2];
longint head_edge[2];
bit finish_seen[2];
tile_seq_t finish_seq[2];
longint finish_edge[2];
tile_seq_t last_head_seq;

// totals of the job
longint wait_tiles;
longint wait_changes;
longint wait_clocks;
longint wait_largest;

function automatic void wait_count(input longint clocks);
  longint added = clocks > 0 ? clocks : 0;
  wait_changes++;
  wait_clocks += added;
  if (added > wait_largest) wait_largest = added;
endfunction

// The job's first tile has sequence tag 0 and each later one the tag after the last head
function automatic tile_seq_t wait_due();
  return wait_tiles == 0 ? '0 : last_head_seq + tile_seq_t'(1);
endfunction

function automatic void wait_head(input tile_seq_t seq, input longint edge_now);
  int parity = int'(seq[0]);
  tile_seq_t expected = wait_due();
  if (seq != expected)
    fail($sformatf("tile wait probe: tile %0d started where tile %0d was due", seq, expected));
  wait_tiles++;
  last_head_seq = seq;
  head_seen[parity] = 1'b1;
  head_seq[parity] = seq;
  head_edge[parity] = edge_now;
  if (finish_seen[1-parity] && finish_seq[1-parity] == seq - tile_seq_t'(1))
    wait_count(edge_now - finish_edge[1-parity]);
endfunction

function automatic void wait_finish(input tile_seq_t seq, input longint edge_now);
  int parity = int'(seq[0]);
  finish_seen[parity] = 1'b1;
  finish_seq[parity]  = seq;
  finish_edge[parity] = edge_now;
  if (head_seen[1-parity] && head_seq[1-parity] == seq + tile_seq_t'(1))
    wait_count(head_edge[1-parity] - edge_now);
endfunction

function automatic void wait_clear_streams();
  for (int s = 0; s < 2; s++) begin
    stream_open[s] = 1'b0;
    stream_dropping[s] = 1'b0;
    stream_headed[s] = 1'b0;
    head_seen[s] = 1'b0;
    finish_seen[s] = 1'b0;
  end
endfunction

// One token taken from stream s. Tokens of a terminated tile are dropped up to its TokEnd or
// the next TokStart of the stream, as the array drops them.
function automatic void wait_token(input int s, input splat_tok_t token, input longint edge_now);
  if (token.kind == TokStart) begin
    if (stream_open[s] && !stream_dropping[s])
      fail($sformatf(
           "tile wait probe: stream %0d took TokStart of tile %0d with tile %0d open",
           s,
           token.tile.seq,
           stream_seq[s]
           ));
    if (int'(token.tile.seq[0]) != s)
      fail($sformatf("tile wait probe: tile %0d on stream %0d", token.tile.seq, s));
    stream_open[s] = 1'b1;
    stream_dropping[s] = 1'b0;
    stream_headed[s] = 1'b0;
    stream_seq[s] = token.tile.seq;
    return;
  end

  if (!stream_open[s] || token.tile.seq != stream_seq[s]) begin
    fail($sformatf(
         "tile wait probe: stream %0d took %s of tile %0d outside a tile started on it",
         s,
         token.kind == TokEnd ? "TokEnd" : "an item",
         token.tile.seq
         ));
    return;
  end

  if (!stream_dropping[s] && !stream_headed[s]) begin
    stream_headed[s] = 1'b1;
    wait_head(token.tile.seq, edge_now);
  end
  if (token.kind == TokEnd) begin
    if (!stream_dropping[s]) wait_finish(token.tile.seq, edge_now);
    stream_open[s] = 1'b0;
    stream_dropping[s] = 1'b0;
  end
endfunction

always @(posedge clk) begin : tile_wait
  int s;
  int first;
  longint edge_now;
  if (!rst_n || raster_start) begin
    wait_clear_streams();
    wait_tiles   = 0;
    wait_changes = 0;
    wait_clocks  = 0;
    wait_largest = 0;
  end else if (raster_flush) begin
    wait_clear_streams();
  end else if (tile_wait_armed) begin
    edge_now = longint'(cycle);

    // termination first, so that tokens taken in the same clock are dropped
    if (wait_term) begin
      s = int'(wait_term_seq[0]);
      if (stream_open[s] && !stream_dropping[s] && stream_seq[s] == wait_term_seq) begin
        stream_dropping[s] = 1'b1;
        wait_finish(wait_term_seq, edge_now);
      end
    end

    // An empty tile's TokEnd and the next tile's first item can be taken in one clock, so the
    // stream of the older tile goes first.
    first = 0;
    if (wait_take == 2'b11 && stream_open[1] && stream_seq[1] == wait_due()) first = 1;
    if (wait_take[first]) wait_token(first, wait_tok[first], edge_now);
    if (wait_take[1-first]) wait_token(1 - first, wait_tok[1-first], edge_now);
  end
end

// Prints the job's figures and fails when they do not cover every tile that the job wrote
task automatic report_tile_wait(input int id);
  string mean = "none";
  if (wait_changes > 0) mean = $sformatf("%.2f", real'(wait_clocks) / real'(wait_changes));
  $display("WAIT job %0d: tile changes %0d, wait clocks %0d (mean %s, largest %0d)", id,
           wait_changes, wait_clocks, mean, wait_largest);
  if (wait_tiles != perf[PerfTiles] || wait_changes != wait_tiles - 1)
    fail($sformatf(
         "job %0d: the tile wait probe saw %0d tiles and %0d changes, PERF_TILES %0d",
         id,
         wait_tiles,
         wait_changes,
         perf[PerfTiles]
         ));
  for (int s = 0; s < 2; s++) begin
    if (stream_open[s] && !stream_dropping[s])
      fail($sformatf("job %0d: tile %0d on stream %0d has no TokEnd", id, stream_seq[s], s));
  end
endtask
