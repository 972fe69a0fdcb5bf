module sorter_scratch_merge_formal
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
#(
    parameter  int unsigned ValueW      = 3,
    parameter  int unsigned MaxKeys     = 4,
    parameter  int unsigned SortEntries = 512,
    parameter  int unsigned RunGroups   = run_groups(SortEntries),
    localparam int unsigned BankAddrW   = $clog2(SortEntries / 4)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           tile_offer_i,
    input logic [        4:0]             count_i,
    input logic [MaxKeys-1:0][ValueW-1:0] keys_i,
    input logic [        3:0]             watched_i,
    input logic [        1:0]             first_region_i,
    input logic [        1:0]             second_region_i,
    input logic [ RunWordW:0]             last_words_i,
    input logic                           grant_i,
    input logic                           key_ready_i
);

  localparam int unsigned CountW = 5;
  localparam int unsigned RegionWords = SortEntries / 8;
  localparam int unsigned RunKeysHere = 4 * RunGroups;

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Tile contents chosen in the first clock and held
  logic [CountW-1:0] count, count_q;
  logic [MaxKeys-1:0][ValueW-1:0] keys, keys_q;
  logic [3:0] watched, watched_q;
  logic [1:0] first_region, first_region_q, second_region, second_region_q;
  logic [RunWordW:0] last_words, last_words_q;

  assign count = count_i;
  assign keys = keys_i;
  assign watched = watched_i;
  assign first_region = first_region_i;
  assign second_region = second_region_i;
  assign last_words = last_words_i;

  always_ff @(posedge clk_i) begin
    count_q <= count_i;
    keys_q <= keys_i;
    watched_q <= watched_i;
    first_region_q <= first_region_i;
    second_region_q <= second_region_i;
    last_words_q <= last_words_i;
  end

  always_comb begin
    if (started_q)
      assume (count_i == count_q && keys_i == keys_q && watched_i == watched_q &&
              first_region_i == first_region_q && second_region_i == second_region_q &&
              last_words_i == last_words_q);
  end

  // SCRATCH TILE
  // Runs of distinct keys, each in increasing order, then pad keys. A tile of more than S/2 keys
  // takes two regions. The last run holds last_words words, at least enough for its keys, which
  // covers both a run padded to its full length and one padded to a whole group only.
  logic tile_valid, tile_ready, tile_open_q, tile_taken_q, two_regions;
  logic [CountW-1:0] runs, last_needed;
  slot_tile_t tile;

  assign tile_valid = (tile_open_q || tile_offer_i) && !tile_taken_q;
  assign two_regions = (int'(count) > SortEntries / 2);
  assign runs = CountW'((int'(count) + RunKeysHere - 1) / RunKeysHere);
  assign last_needed = ((count + CountW'(3)) >> 2) - (runs - 1'b1) * CountW'(RunGroups);

  always_comb begin
    tile = '0;
    tile.info.tile.seq = tile_seq_t'(9);
    tile.info.count = ListCountW'(count);
    tile.regions = Regions'(1 << first_region);
    if (two_regions) tile.regions = tile.regions | Regions'(1 << second_region);
    tile.first_region = first_region;
    tile.second_region = second_region;
    tile.groups = GroupCountW'((count + CountW'(3)) >> 2);
    tile.runs = RunCountW'(runs);
    tile.last_words = last_words;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume ((count != '0) && (count <= CountW'(MaxKeys)));
    assume (CountW'(watched) < count);
    assume (first_region != second_region);
    assume ((CountW'(last_words) >= last_needed) && (last_words <= (RunWordW + 1)'(RunGroups)));
    for (int a = 0; a < MaxKeys; a++) begin
      for (int b = a + 1; b < MaxKeys; b++) begin
        if (b < int'(count)) assume (keys[a] != keys[b]);
      end
    end
    for (int a = 1; a < MaxKeys; a++) begin
      if ((a % RunKeysHere != 0) && (a < int'(count))) assume (keys[a-1] < keys[a]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_open_q  <= 1'b0;
      tile_taken_q <= 1'b0;
    end else begin
      tile_open_q <= tile_valid && !tile_ready;
      if (tile_valid && tile_ready) tile_taken_q <= 1'b1;
    end
  end

  // DUT
  logic mem_job_ready, mem_mode, read_valid, read_bank, key_valid, key_half;
  logic run_valid, run_last, finish_valid, finish_half, finish_dropped, finish_memory, busy;
  logic [3:0] read_leaf;
  logic [BankAddrW-1:0] read_addr;
  logic [Regions-1:0] finish_regions;
  logic [KeyW-1:0] run_key;
  key_tok_t tok;
  group_t [1:0] bank_data_q;

  dgs_sorter_merger #(
      .SortEntries(SortEntries),
      .RunGroups  (RunGroups)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (1'b0),
      .tile_valid_i    (tile_valid),
      .tile_ready_o    (tile_ready),
      .tile_i          (tile),
      .mem_job_valid_i (1'b0),
      .mem_job_ready_o (mem_job_ready),
      .mem_job_i       ('0),
      .mem_kill_i      (1'b0),
      .mem_avail_i     ('0),
      .mem_data_i      ('0),
      .mem_mode_o      (mem_mode),
      .read_valid_o    (read_valid),
      .read_grant_i    (grant_i),
      .read_leaf_o     (read_leaf),
      .read_bank_o     (read_bank),
      .read_addr_o     (read_addr),
      .bank_data_i     (bank_data_q),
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
      .busy_o          (busy)
  );

  // SCRATCH WORDS
  // Word w of a region lies in bank w[0] at bank address {region, w >> 1}, and a tile of two
  // regions fills its first region first. The harness maps a read back to the tile's word and
  // returns it one clock after the grant, with pad keys past the count.
  logic [1:0] read_region;
  logic read_in_tile, read_in_run;
  int unsigned read_word, read_run, read_offset;

  always_comb begin
    read_region = 2'(int'(read_addr) / (RegionWords / 2));
    read_word = 2 * (int'(read_addr) % (RegionWords / 2)) + int'(read_bank);
    read_in_tile = (read_region == first_region);
    if (two_regions && (read_region == second_region)) begin
      read_in_tile = 1'b1;
      read_word = read_word + RegionWords;
    end
    read_run = read_word / RunGroups;
    read_offset = read_word % RunGroups;
    read_in_run = (read_run < int'(runs)) &&
        (read_offset < ((read_run + 1 == int'(runs)) ? int'(last_words) : RunGroups));
  end

  function automatic group_t tile_word(input int unsigned word);
    group_t data;
    for (int k = 0; k < 4; k++) begin
      int unsigned index;
      index   = 4 * word + k;
      data[k] = (index < int'(count)) ? KeyW'(keys[index%MaxKeys]) : PadKey;
    end
    return data;
  endfunction

  always_ff @(posedge clk_i) begin
    bank_data_q <= '1;
    if (read_valid && grant_i && read_in_tile && read_in_run) begin
      bank_data_q[read_bank] <= tile_word(read_word);
    end
  end

  // KEY STREAM CHECK
  logic in_tile_q, have_last_q, ended_q, finished_q;
  logic [KeyW-1:0] last_q;
  logic [CountW-1:0] items_q, watched_seen_q;
  logic [KeyW-1:0] watched_key;
  logic tok_fire;

  assign watched_key = KeyW'(keys[watched]);
  assign tok_fire = key_valid && key_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tile_q <= 1'b0;
      have_last_q <= 1'b0;
      ended_q <= 1'b0;
      finished_q <= 1'b0;
      items_q <= '0;
      watched_seen_q <= '0;
    end else begin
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
      if (read_valid) begin
        assert (read_in_tile);
        assert (read_in_run);
      end
      if (finish_valid) begin
        assert (!finished_q);
        assert (!finish_dropped && !finish_memory);
        assert (finish_regions == tile.regions);
      end
      if (tok_fire) begin
        assert (tile_taken_q && !ended_q);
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
      // Reach check for the cover run, a tile of the most keys ended
      cover (tok_fire && (tok.kind == TokEnd) && (count == CountW'(MaxKeys)));
    end
  end

endmodule
