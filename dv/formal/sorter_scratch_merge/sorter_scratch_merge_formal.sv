module sorter_scratch_merge_formal
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
#(
    parameter  int unsigned ValueW      = 3,
    parameter  int unsigned MaxKeys     = 4,
    parameter  int unsigned SortEntries = 128,
    localparam int unsigned BankAddrW   = $clog2(SortEntries / 4)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   tile_offer_i,
    input logic [3:0]             count_i,
    input logic [7:0][ValueW-1:0] keys_i,
    input logic [2:0]             watched_i,
    input logic [1:0]             region_i,
    input logic                   grant_i,
    input logic                   key_ready_i
);

  localparam int unsigned CountW = 4;
  localparam int unsigned RegionWords = SortEntries / 8;

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Tile contents chosen in the first clock and held
  logic [CountW-1:0] count, count_q;
  logic [7:0][ValueW-1:0] keys, keys_q;
  logic [2:0] watched, watched_q;
  logic [1:0] region, region_q;

  assign count = count_i;
  assign keys = keys_i;
  assign watched = watched_i;
  assign region = region_i;

  always_ff @(posedge clk_i) begin
    count_q   <= count_i;
    keys_q    <= keys_i;
    watched_q <= watched_i;
    region_q  <= region_i;
  end

  always_comb begin
    if (started_q)
      assume (count_i == count_q && keys_i == keys_q && watched_i == watched_q &&
                           region_i == region_q);
  end

  // SCRATCH TILE, one run of distinct keys in increasing order, then pad keys
  // Region r sits in bank r[0] and half r[1], as the loader places a tile of one run.
  logic tile_valid, tile_ready, tile_open_q, tile_taken_q;
  slot_tile_t tile;

  assign tile_valid = (tile_open_q || tile_offer_i) && !tile_taken_q;

  always_comb begin
    tile = '0;
    tile.info.tile.seq = tile_seq_t'(9);
    tile.info.count = ListCountW'(count);
    tile.regions = Regions'(1 << region);
    tile.load_bank = region[0];
    tile.bank = region[0];
    tile.base = ScratchAddrW'(region[1] ? RegionWords : 0);
    tile.groups = GroupCountW'(RunWords);
    tile.runs = RunCountW'(1);
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume ((count != '0) && (count <= CountW'(MaxKeys)));
    assume (CountW'(watched) < count);
    for (int a = 1; a < 8; a++) begin
      if (a < int'(count)) assume (keys[a-1] < keys[a]);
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
      .SortEntries(SortEntries)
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

  // Scratch words one clock after the grant, words outside the run read as pad keys
  function automatic group_t run_word(input logic [BankAddrW-1:0] offset);
    group_t word;
    for (int k = 0; k < 4; k++) begin
      int unsigned index;
      index   = 4 * int'(offset) + k;
      word[k] = (index < int'(count)) ? KeyW'(keys[index%8]) : PadKey;
    end
    return word;
  endfunction

  logic [BankAddrW-1:0] read_offset;

  assign read_offset = read_addr - BankAddrW'(tile.base);

  always_ff @(posedge clk_i) begin
    bank_data_q <= '1;
    if (read_valid && grant_i && read_bank == tile.bank && read_offset < BankAddrW'(RunWords)) begin
      bank_data_q[tile.bank] <= run_word(read_offset);
    end
  end

  // KEY STREAM CHECK
  logic in_tile_q, have_last_q, ended_q;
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
      items_q <= '0;
      watched_seen_q <= '0;
    end else if (tok_fire) begin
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

  always_ff @(posedge clk_i) begin
    if (tok_fire) last_q <= tok.key;
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      assert (!run_valid && !mem_mode);
      if (read_valid) begin
        assert (read_bank == tile.bank);
        assert (read_offset < BankAddrW'(RunWords));
      end
      if (finish_valid) begin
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
      // Reach check for the cover run, a tile of four keys ended
      cover (tok_fire && (tok.kind == TokEnd) && (count == CountW'(MaxKeys)));
    end
  end

endmodule
