// Tile sorter: tile order, on-chip sort, runs in memory for long lists and two streaming mergers.
`include "dgs_assert.svh"

module dgs_sorter #(
    parameter int unsigned SortEntries = 4096
) (
    input logic clk_i,
    input logic rst_ni,
    input dgs_pkg::job_t job_i,
    input logic job_start_i,
    input logic job_flush_i,
    output logic idle_o,
    input logic band_valid_i,
    output logic band_ready_o,
    input dgs_pkg::band_t band_i,
    output logic release_valid_o,
    output logic release_half_o,
    // memory port client, reads
    output logic mem_rd_req_valid_o,
    input logic mem_rd_req_ready_i,
    output dgs_pkg::rd_req_t mem_rd_req_o,
    input logic mem_rd_valid_i,
    output logic mem_rd_ready_o,
    input dgs_pkg::rd_beat_t mem_rd_beat_i,
    // memory port client, writes
    output logic mem_wr_req_valid_o,
    input logic mem_wr_req_ready_i,
    output dgs_pkg::wr_req_t mem_wr_req_o,
    output logic mem_wr_valid_o,
    input logic mem_wr_ready_i,
    output dgs_pkg::wr_beat_t mem_wr_beat_o,
    input logic mem_wr_resp_valid_i,
    input logic mem_wr_resp_err_i,
    input logic [dgs_pkg::WrOutstandingW-1:0] mem_wr_outstanding_i,
    // key streams, stream p carries tiles whose sequence tag has parity p
    output logic [1:0] key_valid_o,
    input logic [1:0] key_ready_i,
    output dgs_pkg::key_tok_t [1:0] key_tok_o,
    input logic term_valid_i,
    input dgs_pkg::tile_seq_t term_seq_i,
    output logic err_spill_o
);

  import dgs_pkg::*;
  import dgs_sorter_pkg::*;

  localparam int unsigned OnChipKeys = SortEntries;
  localparam int unsigned BankWords = SortEntries / 4;
  localparam int unsigned BankAddrW = $clog2(BankWords);
  localparam int unsigned TileIdxW = 13;
  localparam int unsigned OutstandingDepth = 32;
  localparam int unsigned TableDepth = 4;
  localparam int unsigned ListBeatsW = $clog2(SortEntries / 8 + 1);
  localparam int unsigned EntriesShift = $clog2(SortEntries);
  localparam int unsigned LeafW = $clog2(MergeWays);
  localparam int unsigned RunGroups = run_groups(SortEntries);

  // SUPPORTED SIZES
  // Below the smallest size the list read of a chunk never ends. Runs hold min(256, S/2)
  // keys, and above the largest size a list of S keys would need more than sixteen.
  if ((SortEntries < MinSortEntries) || (SortEntries > MaxSortEntries) ||
      ((SortEntries & (SortEntries - 1)) != 0) ||
      (SortEntries > MergeWays * 4 * RunGroups)) begin : g_size_check
    $fatal(
        1,
        "dgs_sorter: SortEntries = %0d is not supported, use a power of two from %0d to %0d",
        SortEntries,
        MinSortEntries,
        MaxSortEntries
    );
  end

  logic clear;
  assign clear = job_start_i || job_flush_i;

  // JOB FIELDS
  // Taken in every clock, since the control unit holds the job from the clock
  // before the start pulse to the end of the job
  job_t job_q;

  always_ff @(posedge clk_i) begin
    job_q <= job_i;
  end

  // KEY-BUFFER HALVES
  // The sum takes a clock of its own after a copy of its operands, because the
  // job register drives most of the unit. The first band comes long after.
  addr_t half_base_q[2];
  addr_t keybuf_base_q, half_size_q;

  always_ff @(posedge clk_i) begin
    keybuf_base_q  <= job_q.keybuf_base;
    half_size_q    <= addr_t'(job_q.keybuf_size[31:1]);
    half_base_q[0] <= keybuf_base_q;
    half_base_q[1] <= keybuf_base_q + half_size_q;
  end

  // TILE ORDER
  typedef struct packed {
    tile_t               tile;
    logic [TileIdxW-1:0] index;
    logic                half;
    logic                band_end;
  } seq_tile_t;

  logic seq_valid, seq_ready, tile_valid, tile_ready, tile_half, tile_band_end, seq_band_ready;
  tile_t tile;
  logic [TileIdxW-1:0] tile_index;
  seq_tile_t seq_out, seq_head;
  logic [1:0] seq_count_unused;

  dgs_sorter_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .width_i        (job_q.width),
      .strip_height_i (job_q.strip_height),
      .band_valid_i   (band_valid_i && !job_flush_i),
      .band_ready_o   (seq_band_ready),
      .band_i         (band_i),
      .tile_valid_o   (seq_valid),
      .tile_ready_i   (seq_ready),
      .tile_o         (seq_out.tile),
      .tile_index_o   (seq_out.index),
      .tile_half_o    (seq_out.half),
      .tile_band_end_o(seq_out.band_end)
  );

  // Bands offered under a flush are taken and dropped
  assign band_ready_o = seq_band_ready || job_flush_i;

  // The table index takes a multiply, so it is registered before the address add
  dgs_fifo #(
      .Width($bits(seq_tile_t)),
      .Depth(2)
  ) u_seq_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (seq_valid),
      .in_ready_o (seq_ready),
      .in_data_i  (seq_out),
      .out_valid_o(tile_valid),
      .out_ready_i(tile_ready),
      .out_data_o (seq_head),
      .count_o    (seq_count_unused)
  );

  assign tile = seq_head.tile;
  assign tile_index = seq_head.index;
  assign tile_half = seq_head.half;
  assign tile_band_end = seq_head.band_end;

  // LONG-LIST AND MERGER SIGNALS
  logic run_req_valid, spill_job_valid, spill_parity, spill_kill, spill_drop, spill_drop_half;
  logic leaf_read, spill_key_ready, spill_job_done;
  logic [3:0] run_req_beats;
  logic [LeafW-1:0] run_req_leaf, leaf_pick;
  logic [MergeWays-1:0] leaf_avail;
  addr_t run_req_addr;
  mem_job_t spill_job;
  group_t leaf_data;
  logic [1:0] mem_job_ready, mem_mode, run_valid, run_last, run_ready, finish_memory;
  logic [1:0][ KeyW-1:0] run_key;
  logic [1:0][LeafW-1:0] read_leaf;
  logic [1:0] read_valid, read_grant, bank_grant, read_bank, finish_valid, finish_half;
  logic [1:0] finish_dropped, merger_busy, key_half, tile_closed;
  logic [1:0][BankAddrW-1:0] read_addr;
  logic [1:0][  Regions-1:0] finish_regions;

  // READ REQUESTS, table entries and run reads ahead of list bursts
  typedef struct packed {
    tile_t      tile;
    logic       half;
    logic       band_end;
    logic [2:0] entry;
  } table_wait_t;

  typedef struct packed {
    tile_t       tile;
    logic        half;
    logic        band_end;
    logic [31:0] offset;
    logic [31:0] count;
  } table_entry_t;

  logic req_valid_q, req_load, table_go, list_go, run_go;
  rd_req_t req_q, req_d;
  logic kind_space_unused, wait_space_unused, entry_space_unused;
  logic kind_push, kind_space, kind_valid, kind_table, kind_list, kind_run, kind_pop;
  read_tag_t kind_in, kind_head;
  logic [$clog2(OutstandingDepth+1)-1:0] kind_count;
  logic wait_valid, wait_pop;
  logic [$clog2(TableDepth+1)-1:0] wait_count, entry_count;
  table_wait_t wait_head, wait_in;
  logic entry_valid, entry_push, entry_pop;
  table_entry_t entry_head, entry_in;

  logic list_active_q, list_want;
  logic [AddrW-7:0] list_beat_addr_q;
  logic [ListBeatsW-1:0] list_beats_q;
  logic [4:0] burst_beats;

  assign req_load = !req_valid_q || mem_rd_req_ready_i;
  assign kind_space = (kind_count < ($clog2(OutstandingDepth + 1))'(OutstandingDepth));
  assign table_go = req_load && !clear && tile_valid && kind_space &&
      ((wait_count + entry_count) < ($clog2(
      TableDepth + 1
  ))'(TableDepth));
  assign run_go = req_load && !clear && !table_go && run_req_valid && kind_space;
  assign list_go = req_load && !clear && !table_go && !run_req_valid && list_want && kind_space;
  assign tile_ready = table_go;
  assign kind_push = table_go || run_go || list_go;
  assign kind_in.kind = table_go ? ReadTable : run_go ? ReadRun : ReadList;
  assign kind_in.leaf = run_req_leaf;

  always_comb begin
    req_d = req_q;
    if (table_go) begin
      req_d.addr = half_base_q[tile_half] + addr_t'({tile_index[TileIdxW-1:3], 6'b0});
      req_d.len = '0;
      req_d.narrow = 1'b0;
    end else if (run_go) begin
      req_d.addr = run_req_addr;
      req_d.len = BurstLenW'(run_req_beats - 1'b1);
      req_d.narrow = 1'b0;
    end else if (list_go) begin
      req_d.addr = {list_beat_addr_q, 6'b0};
      req_d.len = BurstLenW'(burst_beats - 1'b1);
      req_d.narrow = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (job_start_i) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= kind_push;
    end
  end

  always_ff @(posedge clk_i) begin
    req_q <= req_d;
  end

  assign mem_rd_req_valid_o = req_valid_q;
  assign mem_rd_req_o = req_q;

  always_comb begin
    wait_in.tile = tile;
    wait_in.half = tile_half;
    wait_in.band_end = tile_band_end;
    wait_in.entry = tile_index[2:0];
  end

  dgs_fifo #(
      .Width($bits(read_tag_t)),
      .Depth(OutstandingDepth)
  ) u_kind (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (job_start_i),
      .in_valid_i (kind_push),
      .in_ready_o (kind_space_unused),
      .in_data_i  (kind_in),
      .out_valid_o(kind_valid),
      .out_ready_i(kind_pop),
      .out_data_o (kind_head),
      .count_o    (kind_count)
  );

  assign kind_table = (kind_head.kind == ReadTable);
  assign kind_list  = (kind_head.kind == ReadList);
  assign kind_run   = (kind_head.kind == ReadRun);

  dgs_fifo #(
      .Width($bits(table_wait_t)),
      .Depth(TableDepth)
  ) u_table_wait (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (table_go),
      .in_ready_o (wait_space_unused),
      .in_data_i  (wait_in),
      .out_valid_o(wait_valid),
      .out_ready_i(wait_pop),
      .out_data_o (wait_head),
      .count_o    (wait_count)
  );

  // READ RETURN, beats go to the table decoder, the loader or a leaf prefetch in request order
  logic beat_fire, load_beat_valid, load_beat_ready, run_beat_valid;
  logic [KeyW-1:0] entry_word;

  // Run beats always have room, a run read reserves its prefetch slots
  assign load_beat_valid = mem_rd_valid_i && kind_valid && kind_list && !job_flush_i;
  assign mem_rd_ready_o = kind_valid && (job_flush_i || !kind_list || load_beat_ready);
  assign beat_fire = mem_rd_valid_i && mem_rd_ready_o;
  assign kind_pop = beat_fire && mem_rd_beat_i.last;
  assign run_beat_valid = beat_fire && kind_run;

  assign entry_word = mem_rd_beat_i.data[KeyW*wait_head.entry+:KeyW];
  assign wait_pop = beat_fire && kind_table && !job_flush_i;
  assign entry_push = wait_pop;

  always_comb begin
    entry_in.tile = wait_head.tile;
    entry_in.half = wait_head.half;
    entry_in.band_end = wait_head.band_end;
    entry_in.offset = entry_word[31:0];
    // An error beat is taken as an empty list, the job then ends with a memory error
    entry_in.count = mem_rd_beat_i.err ? '0 : entry_word[63:32];
  end

  dgs_fifo #(
      .Width($bits(table_entry_t)),
      .Depth(TableDepth)
  ) u_table_entry (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (entry_push),
      .in_ready_o (entry_space_unused),
      .in_data_i  (entry_in),
      .out_valid_o(entry_valid),
      .out_ready_i(entry_pop),
      .out_data_o (entry_head),
      .count_o    (entry_count)
  );

  // LIST BURSTS, each aligned to its own size
  logic list_start, chunk_start, load_push, load_space, entry_long, spill_stop_q;
  logic check_q, fits_q, long_ok, long_refused;
  logic spill_busy, spill_reads_open;
  logic [LongCountW-1:0] long_left_q, chunk_count;
  logic [39:0] spill_runs_bytes;
  logic [31:0] entry_runs;
  sort_tile_t long_info_q;
  addr_t list_start_addr;

  assign list_start_addr = half_base_q[entry_head.half] + addr_t'(entry_head.offset);
  sort_tile_t load_in;
  logic [1:0] load_count_unused;

  // Spill area of a long list, registered, so a long list starts one clock after its entry
  assign entry_long = (entry_head.count > 32'(OnChipKeys));
  assign entry_runs = (entry_head.count + 32'(OnChipKeys - 1)) >> EntriesShift;
  assign spill_runs_bytes = {8'b0, entry_runs} << (EntriesShift + 3);

  // Both sizes are compared at once, the run count only picks the result
  always_ff @(posedge clk_i) begin
    check_q <= entry_valid && !entry_pop && !clear;
    fits_q  <= (entry_head.count <= 32'(MaxGaussians)) &&
        ((entry_head.count > 32'(MergeWays * OnChipKeys)) ?
         ({spill_runs_bytes, 1'b0} <= 41'(job_q.spill_size)) :
         (spill_runs_bytes <= 40'(job_q.spill_size)));
  end

  // A later tile's list waits while the long tile has run reads to issue
  assign long_ok = !entry_long || (check_q && fits_q && !spill_busy);
  assign long_refused = entry_valid && entry_long && check_q && !fits_q && !list_active_q &&
      (long_left_q == '0) && !spill_stop_q && !clear;
  assign list_start = entry_valid && !list_active_q && (long_left_q == '0) && !spill_stop_q &&
      !spill_reads_open && long_ok && load_space && !clear;
  assign chunk_start = !list_active_q && (long_left_q != '0) && load_space && !clear;
  assign load_push = list_start || chunk_start;
  assign entry_pop = list_start;
  assign list_want = list_active_q;
  assign chunk_count = (long_left_q > LongCountW'(OnChipKeys)) ? LongCountW'(OnChipKeys) :
      long_left_q;

  always_comb begin
    load_in.tile = entry_head.tile;
    load_in.half = entry_head.half;
    load_in.band_end = entry_head.band_end;
    load_in.chunk = entry_long;
    load_in.count = entry_long ? ListCountW'(OnChipKeys) : ListCountW'(entry_head.count);
    if (chunk_start) begin
      load_in = long_info_q;
      load_in.count = ListCountW'(chunk_count);
    end
  end

  always_comb begin
    burst_beats = 5'd1;
    for (int k = 1; k <= 4; k++) begin
      if (((list_beat_addr_q[3:0] & 4'((1 << k) - 1)) == '0) &&
          (list_beats_q >= ListBeatsW'(1 << k))) begin
        burst_beats = 5'(1 << k);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_active_q <= 1'b0;
      spill_stop_q  <= 1'b0;
      long_left_q   <= '0;
    end else if (clear) begin
      list_active_q <= 1'b0;
      spill_stop_q  <= 1'b0;
      long_left_q   <= '0;
    end else begin
      if (long_refused) begin
        spill_stop_q <= 1'b1;
      end
      if (list_start) begin
        list_active_q <= (entry_head.count != '0);
        long_left_q   <= entry_long ? LongCountW'(entry_head.count - 32'(OnChipKeys)) : '0;
      end else if (chunk_start) begin
        list_active_q <= 1'b1;
        long_left_q   <= long_left_q - chunk_count;
      end else if (list_go && (list_beats_q == ListBeatsW'(burst_beats))) begin
        list_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (list_start) begin
      list_beat_addr_q <= list_start_addr[AddrW-1:6];
      list_beats_q <= entry_long ? ListBeatsW'(OnChipKeys / 8) :
          ListBeatsW'((entry_head.count + 32'd7) >> 3);
      long_info_q <= load_in;
    end else if (chunk_start) begin
      list_beats_q <= ListBeatsW'((chunk_count + LongCountW'(7)) >> 3);
    end else if (list_go) begin
      list_beat_addr_q <= list_beat_addr_q + (AddrW - 6)'(burst_beats);
      list_beats_q <= list_beats_q - ListBeatsW'(burst_beats);
    end
  end

  // A list that does not fit the spill area ends the job before any of its runs is written
  assign err_spill_o = long_refused;

  // SCRATCH LOAD
  logic load_valid, load_ready, alloc_valid, done_valid, done_ready, load_busy;
  logic [1:0] write_valid, write_grant;
  group_t [1:0] bank_data;
  logic [Regions-1:0] region_busy_q, alloc_mask;
  logic [1:0][BankAddrW-1:0] write_addr;
  group_t [1:0] write_data;
  sort_tile_t load_head;
  slot_tile_t done_tile;

  dgs_fifo #(
      .Width($bits(sort_tile_t)),
      .Depth(2)
  ) u_load_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (load_push),
      .in_ready_o (load_space),
      .in_data_i  (load_in),
      .out_valid_o(load_valid),
      .out_ready_i(load_ready),
      .out_data_o (load_head),
      .count_o    (load_count_unused)
  );

  dgs_sorter_load #(
      .SortEntries(SortEntries),
      .RunGroups  (RunGroups)
  ) u_load (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .tile_valid_i (load_valid),
      .tile_ready_o (load_ready),
      .tile_i       (load_head),
      .region_free_i(~region_busy_q),
      .alloc_valid_o(alloc_valid),
      .alloc_mask_o (alloc_mask),
      .beat_valid_i (load_beat_valid),
      .beat_ready_o (load_beat_ready),
      .beat_i       (mem_rd_beat_i),
      .write_valid_o(write_valid),
      .write_grant_i(write_grant),
      .write_addr_o (write_addr),
      .write_data_o (write_data),
      .done_valid_o (done_valid),
      .done_ready_i (done_ready),
      .done_o       (done_tile),
      .busy_o       (load_busy)
  );

  // SORTED TILES BY PARITY
  logic [1:0] ready_in_ready, ready_valid, merger_take;
  slot_tile_t [1:0] ready_tile;
  logic [1:0][1:0] ready_count_unused;

  assign done_ready = ready_in_ready[done_tile.info.tile.seq[0]];

  for (genvar p = 0; p < 2; p++) begin : g_ready
    dgs_fifo #(
        .Width($bits(slot_tile_t)),
        .Depth(2)
    ) u_ready (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (clear),
        .in_valid_i (done_valid && (done_tile.info.tile.seq[0] == 1'(p))),
        .in_ready_o (ready_in_ready[p]),
        .in_data_i  (done_tile),
        .out_valid_o(ready_valid[p]),
        .out_ready_i(merger_take[p]),
        .out_data_o (ready_tile[p]),
        .count_o    (ready_count_unused[p])
    );
  end

  // LONG LISTS
  assign leaf_read = (read_valid[0] && mem_mode[0]) || (read_valid[1] && mem_mode[1]);
  assign leaf_pick = mem_mode[1] ? read_leaf[1] : read_leaf[0];
  assign spill_job_done = finish_valid[spill_parity] && finish_memory[spill_parity] && !spill_kill;

  dgs_sorter_spill #(
      .SortEntries(SortEntries)
  ) u_spill (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (job_start_i),
      .clear_i            (clear),
      .spill_base_i       (job_q.spill_base),
      .long_valid_i       (list_start && entry_long),
      .long_tile_i        (entry_head.tile),
      .long_half_i        (entry_head.half),
      .long_count_i       (LongCountW'(entry_head.count)),
      .long_runs_i        (SpillRunsW'(entry_runs)),
      .busy_o             (spill_busy),
      .reads_open_o       (spill_reads_open),
      .term_valid_i       (term_valid_i),
      .term_seq_i         (term_seq_i),
      .drop_valid_o       (spill_drop),
      .drop_half_o        (spill_drop_half),
      .job_valid_o        (spill_job_valid),
      .job_ready_i        (mem_job_ready[spill_parity]),
      .job_o              (spill_job),
      .parity_o           (spill_parity),
      .kill_o             (spill_kill),
      .job_done_i         (spill_job_done),
      .leaf_read_i        (leaf_read),
      .leaf_i             (leaf_pick),
      .leaf_avail_o       (leaf_avail),
      .leaf_data_o        (leaf_data),
      .run_req_valid_o    (run_req_valid),
      .run_req_go_i       (run_go),
      .run_req_addr_o     (run_req_addr),
      .run_req_beats_o    (run_req_beats),
      .run_req_leaf_o     (run_req_leaf),
      .run_beat_valid_i   (run_beat_valid),
      .run_beat_leaf_i    (kind_head.leaf),
      .run_beat_i         (mem_rd_beat_i),
      .key_valid_i        (run_valid[spill_parity]),
      .key_ready_o        (spill_key_ready),
      .key_i              (run_key[spill_parity]),
      .key_last_i         (run_last[spill_parity]),
      .mem_wr_req_valid_o (mem_wr_req_valid_o),
      .mem_wr_req_ready_i (mem_wr_req_ready_i),
      .mem_wr_req_o       (mem_wr_req_o),
      .mem_wr_valid_o     (mem_wr_valid_o),
      .mem_wr_ready_i     (mem_wr_ready_i),
      .mem_wr_beat_o      (mem_wr_beat_o),
      .mem_wr_resp_valid_i(mem_wr_resp_valid_i),
      .mem_wr_resp_err_i  (mem_wr_resp_err_i)
  );

  // STREAMING MERGERS

  for (genvar p = 0; p < 2; p++) begin : g_merger
    assign read_grant[p] = mem_mode[p] ? read_valid[p] : bank_grant[p];
    assign run_ready[p]  = spill_key_ready && (spill_parity == 1'(p));

    dgs_sorter_merger #(
        .SortEntries(SortEntries),
        .RunGroups  (RunGroups)
    ) u_merger (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .clear_i         (clear),
        .tile_valid_i    (ready_valid[p]),
        .tile_ready_o    (merger_take[p]),
        .tile_i          (ready_tile[p]),
        .mem_job_valid_i (spill_job_valid && (spill_parity == 1'(p))),
        .mem_job_ready_o (mem_job_ready[p]),
        .mem_job_i       (spill_job),
        .mem_kill_i      (spill_kill),
        .mem_avail_i     (leaf_avail),
        .mem_data_i      (leaf_data),
        .mem_mode_o      (mem_mode[p]),
        .read_valid_o    (read_valid[p]),
        .read_grant_i    (read_grant[p]),
        .read_leaf_o     (read_leaf[p]),
        .read_bank_o     (read_bank[p]),
        .read_addr_o     (read_addr[p]),
        .bank_data_i     (bank_data),
        .term_valid_i    (term_valid_i),
        .term_seq_i      (term_seq_i),
        .key_valid_o     (key_valid_o[p]),
        .key_ready_i     (key_ready_i[p]),
        .key_tok_o       (key_tok_o[p]),
        .key_half_o      (key_half[p]),
        .run_valid_o     (run_valid[p]),
        .run_ready_i     (run_ready[p]),
        .run_key_o       (run_key[p]),
        .run_last_o      (run_last[p]),
        .finish_valid_o  (finish_valid[p]),
        .finish_regions_o(finish_regions[p]),
        .finish_half_o   (finish_half[p]),
        .finish_dropped_o(finish_dropped[p]),
        .finish_memory_o (finish_memory[p]),
        .busy_o          (merger_busy[p])
    );
  end

  // SCRATCH REGIONS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_busy_q <= '0;
    end else if (clear) begin
      region_busy_q <= '0;
    end else begin
      region_busy_q <= (region_busy_q | (alloc_valid ? alloc_mask : '0)) &
          ~(finish_valid[0] ? finish_regions[0] : '0) & ~(finish_valid[1] ? finish_regions[1] : '0);
    end
  end

  // SCRATCH BANKS, merger reads ahead of load writes
  logic [1:0] merger_first_q;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic [1:0] want;
    logic [1:0] grant;
    logic bank_req;
    logic [BankAddrW-1:0] bank_addr;

    assign want[0] = read_valid[0] && !mem_mode[0] && (read_bank[0] == 1'(b));
    assign want[1] = read_valid[1] && !mem_mode[1] && (read_bank[1] == 1'(b));
    assign grant[0] = want[0] && (!want[1] || !merger_first_q[b]);
    assign grant[1] = want[1] && (!want[0] || merger_first_q[b]);
    assign write_grant[b] = write_valid[b] && (want == '0);
    assign bank_req = (want != '0) || write_valid[b];
    assign bank_addr = grant[0] ? read_addr[0] : grant[1] ? read_addr[1] : write_addr[b];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        merger_first_q[b] <= 1'b0;
      end else if (want == 2'b11) begin
        merger_first_q[b] <= !merger_first_q[b];
      end
    end

    dgs_ram_1rw #(
        .Width(4 * KeyW),
        .Depth(BankWords)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req),
        .we_i   (write_grant[b]),
        .addr_i (bank_addr),
        .wdata_i(write_data[b]),
        .rdata_o(bank_data[b])
    );

    `DGS_ASSERT_NEVER(double_grant, grant == 2'b11, clk_i, rst_ni)
  end

  assign bank_grant[0] = g_bank[0].grant[0] || g_bank[1].grant[0];
  assign bank_grant[1] = g_bank[0].grant[1] || g_bank[1].grant[1];

  // HALF RELEASE, once every tile of the band is streamed or dropped
  for (genvar p = 0; p < 2; p++) begin : g_closed
    assign tile_closed[p] = (key_valid_o[p] && key_ready_i[p] && (key_tok_o[p].kind == TokEnd)) ||
        (finish_valid[p] && finish_dropped[p]);
  end

  logic [1:0][TileIdxW-1:0] issued_q, finished_q;
  logic [1:0] issue_done_q;
  logic [1:0] release_ready;
  logic release_pick;

  for (genvar h = 0; h < 2; h++) begin : g_half
    assign release_ready[h] = issue_done_q[h] && (issued_q[h] == finished_q[h]);
  end

  assign release_pick = !release_ready[0];
  assign release_valid_o = (release_ready != '0) && !clear;
  assign release_half_o = release_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      finished_q <= '0;
      issue_done_q <= '0;
    end else if (clear) begin
      issued_q <= '0;
      finished_q <= '0;
      issue_done_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        logic [1:0] ends;
        ends[0] = tile_closed[0] && ((finish_dropped[0] ? finish_half[0] : key_half[0]) == 1'(h));
        ends[1] = tile_closed[1] && ((finish_dropped[1] ? finish_half[1] : key_half[1]) == 1'(h));
        finished_q[h] <= finished_q[h] + TileIdxW'(ends[0]) + TileIdxW'(ends[1]) +
            TileIdxW'(spill_drop && (spill_drop_half == 1'(h)));
        if (table_go && (tile_half == 1'(h))) begin
          issued_q[h] <= issued_q[h] + 1'b1;
          if (tile_band_end) begin
            issue_done_q[h] <= 1'b1;
          end
        end
        if (release_valid_o && (release_pick == 1'(h))) begin
          issued_q[h] <= '0;
          finished_q[h] <= '0;
          issue_done_q[h] <= 1'b0;
        end
      end
    end
  end

  // IDLE
  logic reads_idle, tiles_idle;

  assign reads_idle = !req_valid_q && !kind_valid && !wait_valid && !entry_valid &&
      !list_active_q && (long_left_q == '0);
  assign tiles_idle = !seq_valid && !tile_valid && !load_valid && !load_busy &&
      (ready_valid == '0) && (merger_busy == '0) && !spill_busy;
  assign idle_o = reads_idle && tiles_idle;

  logic unused_inputs;
  assign unused_inputs = ^{job_q, list_start_addr[5:0], seq_count_unused, mem_wr_outstanding_i};

  // ASSERTIONS
  `DGS_ASSERT(rd_req_hold,
              (mem_rd_req_valid_o && !mem_rd_req_ready_i) |=> (mem_rd_req_valid_o && $stable
              (mem_rd_req_o)), clk_i, rst_ni)
  `DGS_ASSERT(key0_hold,
              (key_valid_o[0] && !key_ready_i[0] && !clear) |=> (key_valid_o[0] && $stable
              (key_tok_o[0])), clk_i, rst_ni)
  `DGS_ASSERT(key1_hold,
              (key_valid_o[1] && !key_ready_i[1] && !clear) |=> (key_valid_o[1] && $stable
              (key_tok_o[1])), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(beat_unexpected, mem_rd_valid_i && !kind_valid, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(table_beat_without_tile,
                    beat_fire && kind_table && !wait_valid && !job_flush_i, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(kind_overflow, kind_push && !kind_space, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(region_double_alloc, alloc_valid && ((alloc_mask & region_busy_q) != '0),
                    clk_i, rst_ni)
  logic [1:0] free_not_held;
  assign free_not_held[0] = finish_valid[0] && ((finish_regions[0] & ~region_busy_q) != '0);
  assign free_not_held[1] = finish_valid[1] && ((finish_regions[1] & ~region_busy_q) != '0);
  `DGS_ASSERT_NEVER(region_free_twice, free_not_held != '0, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(run_and_list, run_go && list_active_q, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(list_behind_runs, list_start && spill_reads_open, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(run_beat_stalled, mem_rd_valid_i && kind_valid && kind_run && !mem_rd_ready_o,
                    clk_i, rst_ni)
  `DGS_ASSERT_NEVER(table_beat_stalled,
                    mem_rd_valid_i && kind_valid && kind_table && !mem_rd_ready_o, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(two_memory_mergers, mem_mode == 2'b11, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(
      spill_outside_area,
      mem_wr_req_valid_o && ((mem_wr_req_o.addr < job_q.spill_base) || ((mem_wr_req_o.addr + addr_t'({mem_wr_req_o.len, 6'b0}) + addr_t'(64)) > (job_q.spill_base + addr_t'(job_q.spill_size)))),
      clk_i, rst_ni)
  `DGS_ASSERT(spill_hold, err_spill_o |=> !err_spill_o, clk_i, rst_ni)
  `DGS_ASSERT(
      wr_req_hold,
      (mem_wr_req_valid_o && !mem_wr_req_ready_i && !job_start_i) |=> (mem_wr_req_valid_o && $stable
      (mem_wr_req_o)), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(release_early,
                    release_valid_o && (finished_q[release_pick] > issued_q[release_pick]), clk_i,
                    rst_ni)

endmodule
