module sorter_load_formal
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
#(
    parameter  int unsigned ValueW      = 3,
    parameter  int unsigned MaxKeys     = 4,
    parameter  int unsigned SortEntries = 128,
    localparam int unsigned BankAddrW   = $clog2(SortEntries / 4)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          tile_offer_i,
    input logic [       3:0]             count_i,
    input logic [       7:0][ValueW-1:0] keys_i,
    input logic [ValueW-1:0]             watched_i,
    input logic                          beat_offer_i,
    input logic                          write_grant_i,
    input logic                          done_ready_i
);

  localparam int unsigned CountW = 8;

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Tile contents chosen in the first clock and held
  logic [3:0] count, count_q;
  logic [7:0][ValueW-1:0] keys, keys_q;
  logic [ValueW-1:0] watched, watched_q;

  assign count = count_i;
  assign keys = keys_i;
  assign watched = watched_i;

  always_ff @(posedge clk_i) begin
    count_q   <= count_i;
    keys_q    <= keys_i;
    watched_q <= watched_i;
  end

  always_comb begin
    if (started_q) assume (count_i == count_q && keys_i == keys_q && watched_i == watched_q);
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
  logic alloc_valid, write_valid, write_bank, done_valid, read_valid, read_bank, busy;
  logic [Regions-1:0] alloc_mask;
  logic [BankAddrW-1:0] write_addr, read_addr;
  group_t write_data;
  slot_tile_t done;

  dgs_sorter_load #(
      .SortEntries(SortEntries)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (1'b0),
      .tile_valid_i (tile_valid),
      .tile_ready_o (tile_ready),
      .tile_i       (tile),
      .region_free_i('1),
      .alloc_valid_o(alloc_valid),
      .alloc_mask_o (alloc_mask),
      .beat_valid_i (beat_valid),
      .beat_ready_o (beat_ready),
      .beat_i       (beat),
      .write_valid_o(write_valid),
      .write_grant_i(write_grant_i),
      .write_bank_o (write_bank),
      .write_addr_o (write_addr),
      .write_data_o (write_data),
      .done_valid_o (done_valid),
      .done_ready_i (done_ready_i),
      .done_o       (done),
      .read_valid_o (read_valid),
      .read_grant_i (1'b0),
      .read_bank_o  (read_bank),
      .read_addr_o  (read_addr),
      .bank_data_i  ('0),
      .busy_o       (busy)
  );

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume ((count != '0) && (count <= 4'(MaxKeys)));
  end

  // RUN CHECK, every group written to the scratch in order, counting the watched value
  logic write;
  logic [CountW-1:0] written_q, real_q, watched_in, watched_out_q;
  logic [KeyW-1:0] last_q;
  logic [CountW-1:0] real_now, watched_now;

  assign write = write_valid && write_grant_i;

  always_comb begin
    watched_in = '0;
    for (int j = 0; j < 8; j++) begin
      if ((j < int'(count)) && (keys[j] == watched)) watched_in = watched_in + 1'b1;
    end
    real_now = '0;
    watched_now = '0;
    for (int j = 0; j < 4; j++) begin
      if (write_data[j] != PadKey) real_now = real_now + 1'b1;
      if (write_data[j] == KeyW'(watched)) watched_now = watched_now + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      real_q <= '0;
      watched_out_q <= '0;
      last_q <= '0;
    end else if (write) begin
      written_q <= written_q + 1'b1;
      real_q <= real_q + real_now;
      watched_out_q <= watched_out_q + watched_now;
      last_q <= write_data[3];
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      assert (!read_valid);
      if (alloc_valid) assert (tile_valid && tile_ready);
      if (write) begin
        assert (beat_taken_q);
        assert (written_q < CountW'(RunWords));
        assert (write_bank == done.load_bank);
        assert (write_addr == BankAddrW'(done.base) + BankAddrW'(written_q));
        assert (write_data[0] <= write_data[1]);
        assert (write_data[1] <= write_data[2]);
        assert (write_data[2] <= write_data[3]);
        assert (last_q <= write_data[0]);
        assert (watched_out_q + watched_now <= watched_in);
        // Keys sort ahead of pad keys, so every key is written once the groups reach the count
        if (CountW'(4) * (written_q + 1'b1) >= CountW'(count)) begin
          assert (real_q + real_now == CountW'(count));
          assert (watched_out_q + watched_now == watched_in);
        end
      end
      if (done_valid) begin
        assert (written_q + CountW'(write) == CountW'(RunWords));
        assert (real_q + (write ? real_now : '0) == CountW'(count));
        assert (watched_out_q + (write ? watched_now : '0) == watched_in);
        assert (done.info.count == ListCountW'(count));
        assert (done.groups == GroupCountW'(RunWords));
        assert (done.runs == RunCountW'(1));
        assert (done.passes == '0);
        assert (done.bank == done.load_bank);
      end
      // Reach check for the cover run, a group of four keys written
      cover (write && (count == 4'(MaxKeys)) && (written_q == '0));
    end
  end

endmodule
