module sorter_load_formal
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
#(
    parameter  int unsigned ValueW      = 3,
    parameter  int unsigned MaxKeys     = 4,
    parameter  int unsigned SortEntries = 512,
    parameter  int unsigned RunGroups   = run_groups(SortEntries),
    localparam int unsigned BankAddrW   = $clog2(SortEntries / 4)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tile_offer_i,
    input logic [3:0] count_i,
    input logic [7:0][ValueW-1:0] keys_i,
    input logic [ValueW-1:0] watched_i,
    input logic [Regions-1:0] free_i,
    input logic [7:0] pair_i,  // first word of the pair checked for order
    input logic beat_offer_i,
    input logic [1:0] write_grant_i,
    input logic done_ready_i
);

  localparam int unsigned CountW = 8;
  localparam int unsigned RegionWords = SortEntries / 8;
  localparam int unsigned RunKeysHere = 4 * RunGroups;

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Tile contents chosen in the first clock and held
  logic [3:0] count, count_q;
  logic [7:0][ValueW-1:0] keys, keys_q;
  logic [ValueW-1:0] watched, watched_q;
  logic [Regions-1:0] free, free_q;
  logic [7:0] pair, pair_q;

  assign count = count_i;
  assign keys = keys_i;
  assign watched = watched_i;
  assign free = free_i;
  assign pair = pair_i;

  always_ff @(posedge clk_i) begin
    count_q   <= count_i;
    keys_q    <= keys_i;
    watched_q <= watched_i;
    free_q    <= free_i;
    pair_q    <= pair_i;
  end

  always_comb begin
    if (started_q)
      assume (count_i == count_q && keys_i == keys_q && watched_i == watched_q &&
              free_i == free_q && pair_i == pair_q);
  end

  // ONE TILE OF ONE BEAT, offered once and held until taken
  // Lanes past the count carry free values, which the loader must turn into pad keys.
  logic tile_valid, tile_ready, beat_valid, beat_ready;
  logic tile_open_q, tile_taken_q, beat_open_q, beat_taken_q;
  sort_tile_t tile;
  rd_beat_t   beat;

  assign tile_valid = (tile_open_q || tile_offer_i) && !tile_taken_q;
  assign beat_valid = (beat_open_q || beat_offer_i) && tile_taken_q && !beat_taken_q;

  always_comb begin
    tile = '0;
    tile.tile.seq = tile_seq_t'(5);
    tile.count = ListCountW'(count);
    beat = '0;
    for (int j = 0; j < 8; j++) beat.data[j*KeyW+:KeyW] = KeyW'(keys[j]);
    beat.last = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_open_q  <= 1'b0;
      tile_taken_q <= 1'b0;
      beat_open_q  <= 1'b0;
      beat_taken_q <= 1'b0;
    end else begin
      tile_open_q <= tile_valid && !tile_ready;
      beat_open_q <= beat_valid && !beat_ready;
      if (tile_valid && tile_ready) tile_taken_q <= 1'b1;
      if (beat_valid && beat_ready) beat_taken_q <= 1'b1;
    end
  end

  // DUT
  logic alloc_valid, done_valid, busy;
  logic [1:0] write_valid;
  logic [Regions-1:0] alloc_mask;
  logic [1:0][BankAddrW-1:0] write_addr;
  group_t [1:0] write_data;
  slot_tile_t done;

  dgs_sorter_load #(
      .SortEntries(SortEntries),
      .RunGroups  (RunGroups)
  ) dut (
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
      .write_grant_i(write_grant_i),
      .write_addr_o (write_addr),
      .write_data_o (write_data),
      .done_valid_o (done_valid),
      .done_ready_i (done_ready_i),
      .done_o       (done),
      .busy_o       (busy)
  );

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume ((count != '0) && (count <= 4'(MaxKeys)));
  end

  // EXPECTED PLACEMENT
  // The list is padded to a whole group only, and every run but the last holds RunGroups groups.
  // Word w of a region lies in bank w[0] at bank address {region, w >> 1}.
  logic [CountW-1:0] groups, runs, last_words;
  logic [Regions-1:0] regions_q;

  assign groups = (CountW'(count) + CountW'(3)) >> 2;
  assign runs = CountW'((int'(count) + RunKeysHere - 1) / RunKeysHere);
  assign last_words = groups - (runs - 1'b1) * CountW'(RunGroups);

  function automatic logic [BankAddrW-1:0] word_addr(input slot_tile_t placed,
                                                     input int unsigned word);
    logic [1:0] region;
    region = (word >= RegionWords) ? placed.second_region : placed.first_region;
    return BankAddrW'(int'(region) * (RegionWords / 2) + (word % RegionWords) / 2);
  endfunction

  // RUN CHECK, every word written to the scratch, counting keys and the watched value
  logic [1:0] write;
  logic keys_written;
  logic [1:0][CountW-1:0] written_q, written_next, word;
  logic [CountW-1:0] real_q, watched_in, watched_out_q;
  logic [CountW-1:0] real_next, watched_next;
  logic pair_last_seen_q, pair_first_seen_q, pair_last_seen, pair_first_seen;
  logic [KeyW-1:0] pair_last_q, pair_first_q, pair_last, pair_first;

  assign write = write_valid & write_grant_i;
  assign keys_written = (written_next[0] >= ((groups + 1'b1) >> 1)) &&
      (written_next[1] >= (groups >> 1));

  always_comb begin
    watched_in = '0;
    for (int j = 0; j < 8; j++) begin
      if ((j < int'(count)) && (keys[j] == watched)) watched_in = watched_in + 1'b1;
    end
    real_next = real_q;
    watched_next = watched_out_q;
    pair_last_seen = pair_last_seen_q;
    pair_first_seen = pair_first_seen_q;
    pair_last = pair_last_q;
    pair_first = pair_first_q;
    for (int b = 0; b < 2; b++) begin
      word[b] = {written_q[b][CountW-2:0], 1'(b)};
      written_next[b] = written_q[b] + CountW'(write[b]);
      if (write[b]) begin
        for (int j = 0; j < 4; j++) begin
          if (write_data[b][j] != PadKey) real_next = real_next + 1'b1;
          if (write_data[b][j] == KeyW'(watched)) watched_next = watched_next + 1'b1;
        end
        if (word[b] == pair) begin
          pair_last_seen = 1'b1;
          pair_last = write_data[b][3];
        end
        if (word[b] == pair + 1'b1) begin
          pair_first_seen = 1'b1;
          pair_first = write_data[b][0];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      real_q <= '0;
      watched_out_q <= '0;
      pair_last_seen_q <= 1'b0;
      pair_first_seen_q <= 1'b0;
      regions_q <= '0;
    end else begin
      written_q <= written_next;
      real_q <= real_next;
      watched_out_q <= watched_next;
      pair_last_seen_q <= pair_last_seen;
      pair_first_seen_q <= pair_first_seen;
      if (alloc_valid) regions_q <= alloc_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    pair_last_q  <= pair_last;
    pair_first_q <= pair_first;
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      if (alloc_valid) begin
        assert (tile_valid && tile_ready);
        assert ((alloc_mask & ~free) == '0);
        assert ($countones(alloc_mask) == 1);
      end
      for (int b = 0; b < 2; b++) begin
        if (write[b]) begin
          assert (beat_taken_q);
          assert (word[b] < groups);
          assert (write_addr[b] == word_addr(done, int'(word[b])));
          assert (write_data[b][0] <= write_data[b][1]);
          assert (write_data[b][1] <= write_data[b][2]);
          assert (write_data[b][2] <= write_data[b][3]);
        end
      end
      // Runs are sorted across their words, so a pair inside one run is in order
      if (pair_last_seen && pair_first_seen && (((pair + 1'b1) % CountW'(RunGroups)) != '0)) begin
        assert (pair_last <= pair_first);
      end
      assert (real_next <= CountW'(count));
      assert (watched_next <= watched_in);
      // Every key is written once every word of the tile is
      if (keys_written) begin
        assert (real_next == CountW'(count));
        assert (watched_next == watched_in);
      end
      if (done_valid) begin
        assert (written_q[0] + written_q[1] == groups);
        assert (write == '0);
        assert (real_q == CountW'(count));
        assert (watched_out_q == watched_in);
        assert (done.info.count == ListCountW'(count));
        assert (done.regions == regions_q);
        assert (done.regions[done.first_region]);
        assert (done.groups == GroupCountW'(groups));
        assert (done.runs == RunCountW'(runs));
        assert (CountW'(done.last_words) == last_words);
      end
      // Reach check for the cover run, a tile of the most keys handed to the merger
      cover (done_valid && done_ready_i && (count == 4'(MaxKeys)));
    end
  end

endmodule
