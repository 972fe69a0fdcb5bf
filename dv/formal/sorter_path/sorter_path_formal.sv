module sorter_path_formal
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
#(
    parameter  int unsigned ValueW      = 4,
    parameter  int unsigned MaxKeys     = 9,
    parameter  int unsigned SortEntries = 32,
    parameter  int unsigned RunGroups   = 2,
    parameter  bit          Stalls      = 1'b1,              // offers, grants and ready at random
    localparam int unsigned BankWords   = SortEntries / 4,
    localparam int unsigned BankAddrW   = $clog2(BankWords)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           tile_offer_i,
    input logic [        4:0]             count_i,
    input logic [       15:0][ValueW-1:0] keys_i,
    input logic [        3:0]             watched_i,
    input logic [Regions-1:0]             free_i,
    input logic                           beat_offer_i,
    input logic [        1:0]             write_ready_i,
    input logic                           read_grant_i,
    input logic                           key_ready_i
);

  localparam int unsigned CountW = 5;
  localparam int unsigned RunKeysHere = 4 * RunGroups;
  localparam int unsigned RegionWords = SortEntries / 8;

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Tile contents chosen in the first clock and held
  logic [CountW-1:0] count, count_q;
  logic [15:0][ValueW-1:0] keys, keys_q;
  logic [3:0] watched, watched_q;
  logic [Regions-1:0] free, free_q;

  assign count = count_i;
  assign keys = keys_i;
  assign watched = watched_i;
  assign free = free_i;

  always_ff @(posedge clk_i) begin
    count_q   <= count_i;
    keys_q    <= keys_i;
    watched_q <= watched_i;
    free_q    <= free_i;
  end

  always_comb begin
    if (started_q)
      assume (count_i == count_q && keys_i == keys_q && watched_i == watched_q && free_i == free_q);
  end

  // Keys of the tile are distinct, as (depth, index) keys are, and lanes past the count are free
  always_comb begin
    assume (rst_ni == started_q);
    if (!Stalls)
      assume (tile_offer_i && beat_offer_i && (write_ready_i == '1) && read_grant_i && key_ready_i);
    assume ((count != '0) && (count <= CountW'(MaxKeys)));
    assume (CountW'(watched) < count);
    for (int a = 0; a < 16; a++) begin
      for (int b = a + 1; b < 16; b++) begin
        if (b < int'(count)) assume (keys[a] != keys[b]);
      end
    end
  end

  // TILE AND LIST BEATS, each offered once and held until taken
  logic tile_valid, tile_ready, beat_valid, beat_ready;
  logic tile_open_q, tile_taken_q, beat_open_q;
  logic [1:0] beats_sent_q, beats;
  sort_tile_t tile;
  rd_beat_t   beat;

  assign beats = 2'((count + CountW'(7)) >> 3);
  assign tile_valid = (tile_open_q || tile_offer_i) && !tile_taken_q;
  assign beat_valid = (beat_open_q || beat_offer_i) && (beats_sent_q != beats);

  always_comb begin
    tile = '0;
    tile.tile.seq = tile_seq_t'(9);
    tile.count = ListCountW'(count);
    beat = '0;
    for (int j = 0; j < 8; j++) begin
      beat.data[j*KeyW+:KeyW] = KeyW'(keys[{beats_sent_q[0], 3'(j)}]);
    end
    beat.last = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_open_q  <= 1'b0;
      tile_taken_q <= 1'b0;
      beat_open_q  <= 1'b0;
      beats_sent_q <= '0;
    end else begin
      tile_open_q <= tile_valid && !tile_ready;
      beat_open_q <= beat_valid && !beat_ready;
      if (tile_valid && tile_ready) tile_taken_q <= 1'b1;
      if (beat_valid && beat_ready) beats_sent_q <= beats_sent_q + 1'b1;
    end
  end

  // LOADER
  logic alloc_valid, done_valid, done_ready, load_busy;
  logic [1:0] write_valid, write_grant;
  logic [Regions-1:0] alloc_mask;
  logic [1:0][BankAddrW-1:0] write_addr;
  group_t [1:0] write_data;
  group_t [1:0] bank_data;
  slot_tile_t done;

  dgs_sorter_load #(
      .SortEntries(SortEntries),
      .RunGroups  (RunGroups)
  ) u_load (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (1'b0),
      .tile_valid_i (tile_valid),
      .tile_ready_o (tile_ready),
      .tile_i       (tile),
      .region_free_i(free),
      .alloc_valid_o(alloc_valid),
      .alloc_mask_o (alloc_mask),
      .beat_valid_i (beat_valid),
      .beat_ready_o (beat_ready),
      .beat_i       (beat),
      .write_valid_o(write_valid),
      .write_grant_i(write_grant),
      .write_addr_o (write_addr),
      .write_data_o (write_data),
      .done_valid_o (done_valid),
      .done_ready_i (done_ready),
      .done_o       (done),
      .busy_o       (load_busy)
  );

  // SORTED TILE QUEUE, as in the sorter
  logic ready_valid, merger_take;
  logic [1:0] ready_count_unused;
  slot_tile_t ready_tile;

  dgs_fifo #(
      .Width($bits(slot_tile_t)),
      .Depth(2)
  ) u_ready (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (done_valid),
      .in_ready_o (done_ready),
      .in_data_i  (done),
      .out_valid_o(ready_valid),
      .out_ready_i(merger_take),
      .out_data_o (ready_tile),
      .count_o    (ready_count_unused)
  );

  // MERGER
  logic mem_job_ready, mem_mode, read_valid, read_grant, read_bank, key_valid, key_half;
  logic run_valid, run_last, finish_valid, finish_half, finish_dropped, finish_memory;
  logic merger_busy;
  logic [3:0] read_leaf;
  logic [BankAddrW-1:0] read_addr;
  logic [Regions-1:0] finish_regions;
  logic [KeyW-1:0] run_key;
  key_tok_t tok;

  dgs_sorter_merger #(
      .SortEntries(SortEntries),
      .RunGroups  (RunGroups)
  ) u_merger (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (1'b0),
      .tile_valid_i    (ready_valid),
      .tile_ready_o    (merger_take),
      .tile_i          (ready_tile),
      .mem_job_valid_i (1'b0),
      .mem_job_ready_o (mem_job_ready),
      .mem_job_i       ('0),
      .mem_kill_i      (1'b0),
      .mem_avail_i     ('0),
      .mem_data_i      ('0),
      .mem_mode_o      (mem_mode),
      .read_valid_o    (read_valid),
      .read_grant_i    (read_grant),
      .read_leaf_o     (read_leaf),
      .read_bank_o     (read_bank),
      .read_addr_o     (read_addr),
      .bank_data_i     (bank_data),
      .term_valid_i    (1'b0),
      .term_seq_i      ('0),
      .key_valid_o     (key_valid),
      .key_ready_i     (key_ready_i),
      .key_tok_o       (tok),
      .key_half_o      (key_half),
      .run_valid_o     (run_valid),
      .run_ready_i     (1'b0),
      .run_key_o       (run_key),
      .run_last_o      (run_last),
      .finish_valid_o  (finish_valid),
      .finish_regions_o(finish_regions),
      .finish_half_o   (finish_half),
      .finish_dropped_o(finish_dropped),
      .finish_memory_o (finish_memory),
      .busy_o          (merger_busy)
  );

  // SCRATCH BANKS
  // A stream read takes its bank ahead of a write, as in the sorter. The other merger can also
  // hold a bank, so read grants are free. A word is stored as one pad flag and the low key bits
  // per lane, and the write check below proves that nothing else is written.
  typedef logic [3:0][ValueW:0] word_t;

  word_t ram_q[2][BankWords];
  logic [2*BankWords-1:0] written_q;  // bank, address
  logic read_q;
  logic read_bank_q;
  logic [BankAddrW-1:0] read_addr_q;
  word_t [1:0] word_in;

  assign read_grant = read_valid && read_grant_i;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      write_grant[b] = write_valid[b] && write_ready_i[b] && !(read_valid && (read_bank == 1'(b)));
      for (int j = 0; j < 4; j++) begin
        word_in[b][j] = {write_data[b][j] == PadKey, write_data[b][j][ValueW-1:0]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      read_q <= 1'b0;
    end else begin
      read_q <= read_grant;
      for (int b = 0; b < 2; b++) begin
        if (write_grant[b]) written_q[{1'(b), write_addr[b]}] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_bank_q <= read_bank;
    read_addr_q <= read_addr;
    for (int b = 0; b < 2; b++) begin
      if (write_grant[b]) ram_q[b][write_addr[b]] <= word_in[b];
    end
  end

  // Banks not read in the clock before return pad keys
  always_comb begin
    bank_data = '1;
    if (read_q) begin
      for (int j = 0; j < 4; j++) begin
        bank_data[read_bank_q][j] = ram_q[read_bank_q][read_addr_q][j][ValueW] ? PadKey :
            KeyW'(ram_q[read_bank_q][read_addr_q][j][ValueW-1:0]);
      end
    end
  end

  // TILE WORDS
  // The list is padded to a whole group only, and every run but the last holds RunGroups groups.
  // Word w of a region lies in bank w[0] at bank address {region, w >> 1}, and a tile of two
  // regions fills its first region first. A scratch location maps back to a word of the tile
  // only inside its regions and its groups.
  logic [CountW-1:0] groups, runs, last_words;
  logic two_regions;

  assign two_regions = (int'(count) > SortEntries / 2);
  assign groups = (count + CountW'(3)) >> 2;
  assign runs = CountW'((int'(count) + RunKeysHere - 1) / RunKeysHere);
  assign last_words = groups - (runs - 1'b1) * CountW'(RunGroups);

  function automatic logic tile_word(input slot_tile_t placed, input logic bank,
                                     input logic [BankAddrW-1:0] addr);
    logic [1:0] region;
    int unsigned word;
    region = 2'(int'(addr) / (RegionWords / 2));
    word   = 2 * (int'(addr) % (RegionWords / 2)) + int'(bank);
    if (region == placed.first_region) begin
      return (word < int'(groups));
    end else if (two_regions && (region == placed.second_region)) begin
      return (word + RegionWords < int'(groups));
    end
    return 1'b0;
  endfunction

  // KEY STREAM CHECK
  logic in_tile_q, have_last_q, ended_q, placed_q, finished_q;
  logic [KeyW-1:0] last_q;
  logic [CountW-1:0] items_q, watched_seen_q;
  logic [KeyW-1:0] watched_key;
  logic [Regions-1:0] regions_q;
  slot_tile_t sorted_q;
  logic tok_fire;

  assign watched_key = KeyW'(keys[watched]);
  assign tok_fire = key_valid && key_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tile_q <= 1'b0;
      have_last_q <= 1'b0;
      ended_q <= 1'b0;
      placed_q <= 1'b0;
      finished_q <= 1'b0;
      regions_q <= '0;
      sorted_q <= '0;
      items_q <= '0;
      watched_seen_q <= '0;
    end else begin
      if (alloc_valid) begin
        placed_q  <= 1'b1;
        regions_q <= alloc_mask;
      end
      if (done_valid && done_ready) sorted_q <= done;
      if (finish_valid) finished_q <= 1'b1;
      if (tok_fire) begin
        unique case (tok.kind)
          TokStart: begin
            in_tile_q <= 1'b1;
            have_last_q <= 1'b0;
            items_q <= '0;
            watched_seen_q <= '0;
          end
          TokItem: begin
            have_last_q <= 1'b1;
            items_q <= items_q + 1'b1;
            watched_seen_q <= watched_seen_q + CountW'(tok.key == watched_key);
          end
          default: begin
            in_tile_q <= 1'b0;
            ended_q   <= 1'b1;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_fire) last_q <= tok.key;
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      assert (!run_valid && !mem_mode);
      if (alloc_valid) begin
        assert (tile_valid && tile_ready && (alloc_mask & ~free) == '0);
        assert ($countones(alloc_mask) == (two_regions ? 2 : 1));
      end
      for (int b = 0; b < 2; b++) begin
        if (write_grant[b]) begin
          assert (tile_word(done, 1'(b), write_addr[b]));
          for (int j = 0; j < 4; j++) begin
            assert ((write_data[b][j] == PadKey) || (write_data[b][j] < KeyW'(1 << ValueW)));
          end
        end
      end
      if (done_valid) begin
        assert (done.info.count == ListCountW'(count));
        assert (done.regions == regions_q);
        assert (done.regions[done.first_region]);
        if (two_regions) assert (done.regions[done.second_region]);
        assert (done.groups == GroupCountW'(groups));
        assert (done.runs == RunCountW'(runs));
        assert (CountW'(done.last_words) == last_words);
      end
      if (read_valid) begin
        assert (ready_valid || merger_busy);
        assert (tile_word(sorted_q, read_bank, read_addr));
        assert (written_q[{read_bank, read_addr}]);
      end
      if (finish_valid) begin
        assert (!finished_q);
        assert (!finish_dropped && !finish_memory);
        assert (finish_regions == regions_q);
      end
      if (tok_fire) begin
        assert (placed_q && !ended_q);
        assert (tok.tile.seq == tile_seq_t'(9));
        if (tok.kind == TokStart) assert (!in_tile_q);
        if (tok.kind == TokItem) begin
          assert (in_tile_q);
          assert (items_q < count);
          assert (tok.key != PadKey);
          if (have_last_q) assert (last_q < tok.key);
        end
        if (tok.kind == TokEnd) begin
          assert (in_tile_q);
          assert (items_q == count);
          assert (watched_seen_q == CountW'(1));
        end
      end
      // Reach check for the cover run, the end of a tile of two runs
      cover (tok_fire && (tok.kind == TokEnd) && (count > CountW'(RunKeysHere)));
      cover (tok_fire && (tok.kind == TokEnd) && (count == CountW'(MaxKeys)));
    end
  end

endmodule
