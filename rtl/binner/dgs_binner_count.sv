// Banked tile counters: span-difference counts in pass one, counts after conversion.
`include "dgs_assert.svh"

module dgs_binner_count
  import dgs_pkg::*;
#(
    parameter int unsigned RowLanes = 4,
    parameter int unsigned CountW   = 20
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       sweep_start_i,
    output logic                       sweep_done_o,
    input  tile_coord_t                tiles_x_i,
    input  tile_coord_t                tiles_y_i,
    // span differences
    input  logic                       upd_valid_i,
    input  logic                       upd_view_i,
    input  logic        [RowLanes-1:0] upd_span_valid_i,
    input  tile_coord_t [RowLanes-1:0] upd_ty_i,
    input  tile_coord_t [RowLanes-1:0] upd_tx_lo_i,
    input  tile_coord_t [RowLanes-1:0] upd_tx_hi_i,
    output logic                       upd_busy_o,
    // row scans
    input  logic                       scan_valid_i,
    input  logic                       scan_convert_i,
    input  logic                       scan_first_i,
    input  logic                       scan_view_i,
    input  tile_coord_t                scan_ty_i,
    input  tile_coord_t                scan_tx_i,
    output logic                       scan_valid_o,
    output logic                       scan_convert_o,
    output logic        [  CountW-1:0] scan_count_o
);

  localparam int unsigned BankBits = $clog2(RowLanes);
  localparam int unsigned RowsPerBank = (MaxTilesDim + RowLanes - 1) / RowLanes;
  localparam int unsigned WordCounts = 3;  // counters per RAM word
  localparam int unsigned WordTiles = (MaxTilesDim + WordCounts - 1) / WordCounts;
  localparam int unsigned Depth = 2 * RowsPerBank * WordTiles;
  localparam int unsigned WordAddrW = $clog2(Depth);
  localparam int unsigned SlotW = $clog2(WordCounts);

  typedef logic [WordCounts-1:0][CountW-1:0] word_t;

  // A word holds tiles tx, tx + 30 and tx + 60 of one row pair
  function automatic logic [SlotW-1:0] tile_slot(input tile_coord_t tx);
    logic [SlotW-1:0] slot;
    slot = '0;
    for (int unsigned s = 1; s < WordCounts; s++) begin
      if (tx >= tile_coord_t'(s * WordTiles)) slot = SlotW'(s);
    end
    return slot;
  endfunction

  // Slot 3 does not exist and reads as zero
  function automatic logic [CountW-1:0] word_count(input word_t word, input logic [SlotW-1:0] slot);
    logic [CountW-1:0] count;
    count = '0;
    for (int unsigned s = 0; s < WordCounts; s++) begin
      if (slot == SlotW'(s)) count = word[s];
    end
    return count;
  endfunction

  function automatic logic [WordAddrW-1:0] tile_word(input logic view, input tile_coord_t ty,
                                                     input tile_coord_t tx);
    logic [WordAddrW-1:0] pair;
    tile_coord_t column;
    pair   = WordAddrW'({ty >> BankBits, view});
    column = tx;
    for (int unsigned s = 1; s < WordCounts; s++) begin
      if (tx >= tile_coord_t'(s * WordTiles)) column = tx - tile_coord_t'(s * WordTiles);
    end
    return pair * WordAddrW'(WordTiles) + WordAddrW'(column);
  endfunction

  // SWEEP
  // Clearing whole words, the sweep covers at most 30 columns of each row pair
  logic sweeping_q;
  logic [WordAddrW-1:0] sweep_pair_q;
  tile_coord_t sweep_tx_q;
  logic [WordAddrW-1:0] sweep_pairs;
  tile_coord_t sweep_columns;
  assign sweep_pairs = WordAddrW'(tile_coord_t'(tiles_y_i + tile_coord_t'(RowLanes - 1)) >> BankBits) << 1;
  assign sweep_columns = (tiles_x_i > tile_coord_t'(WordTiles)) ? tile_coord_t'(WordTiles) :
      tiles_x_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q   <= 1'b0;
      sweep_pair_q <= '0;
      sweep_tx_q   <= '0;
    end else if (sweep_start_i) begin
      sweeping_q   <= 1'b1;
      sweep_pair_q <= '0;
      sweep_tx_q   <= '0;
    end else if (sweeping_q) begin
      if (sweep_tx_q == sweep_columns - 1'b1) begin
        sweep_tx_q   <= '0;
        sweep_pair_q <= sweep_pair_q + 1'b1;
        if (sweep_pair_q == sweep_pairs - 1'b1) begin
          sweeping_q <= 1'b0;
        end
      end else begin
        sweep_tx_q <= sweep_tx_q + 1'b1;
      end
    end
  end

  logic [WordAddrW-1:0] sweep_addr;
  assign sweep_addr   = sweep_pair_q * WordAddrW'(WordTiles) + WordAddrW'(sweep_tx_q);
  assign sweep_done_o = !sweeping_q && !sweep_start_i;

  // SCAN PIPELINE
  logic scan1_valid_q, scan1_convert_q, scan1_first_q;
  logic [BankBits-1:0] scan1_bank_q;
  logic [WordAddrW-1:0] scan1_addr_q;
  logic [SlotW-1:0] scan1_slot_q;
  logic [CountW-1:0] run_q;
  logic [CountW-1:0] scan_count;
  logic [WordAddrW-1:0] scan_word;

  assign scan_word = tile_word(scan_view_i, scan_ty_i, scan_tx_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan1_valid_q <= 1'b0;
    end else begin
      scan1_valid_q <= scan_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    scan1_convert_q <= scan_convert_i;
    scan1_first_q <= scan_first_i;
    scan1_bank_q <= scan_ty_i[BankBits-1:0];
    scan1_addr_q <= scan_word;
    scan1_slot_q <= tile_slot(scan_tx_i);
  end

  // BANKS
  word_t [RowLanes-1:0] start_rdata, end_rdata;
  logic [RowLanes-1:0] bank_busy;

  // A span update reads a word of both RAMs, registers the read data and
  // writes the word back with one count incremented two clocks after the read.
  // The read of each of the next two updates misses that write, so the last
  // two written words are forwarded.
  logic scan2_valid_q, scan2_write_q;
  logic [BankBits-1:0] scan2_bank_q;
  logic [WordAddrW-1:0] scan2_addr_q;
  logic [CountW-1:0] scan2_count_q;
  word_t scan2_word_q;

  for (genvar b = 0; b < RowLanes; b++) begin : g_bank
    logic s_hit;
    logic [WordAddrW-1:0] s_addr, e_addr;
    logic [SlotW-1:0] s_slot, e_slot;
    logic s1_valid_q, s2_valid_q;
    logic [WordAddrW-1:0] s1_addr_q, e1_addr_q, s2_addr_q, e2_addr_q;
    logic [SlotW-1:0] s1_slot_q, e1_slot_q, s2_slot_q, e2_slot_q;
    word_t s_rd_q, e_rd_q;
    logic [1:0] s_fwd_valid_q, e_fwd_valid_q;  // last write, the one before
    logic [1:0][WordAddrW-1:0] s_fwd_addr_q, e_fwd_addr_q;
    word_t [1:0] s_fwd_q, e_fwd_q;
    word_t s_old, e_old, s_new, e_new;
    logic s_we, e_we;
    logic [WordAddrW-1:0] s_waddr, e_waddr;
    word_t s_wdata, e_wdata;
    logic re;
    logic [WordAddrW-1:0] raddr;

    // Lane whose row falls in this bank
    always_comb begin
      s_hit  = 1'b0;
      s_addr = '0;
      e_addr = '0;
      s_slot = '0;
      e_slot = '0;
      for (int l = 0; l < RowLanes; l++) begin
        if (upd_valid_i && upd_span_valid_i[l] && (upd_ty_i[l][BankBits-1:0] == BankBits'(b))) begin
          s_hit  = 1'b1;
          s_addr = tile_word(upd_view_i, upd_ty_i[l], upd_tx_lo_i[l]);
          e_addr = tile_word(upd_view_i, upd_ty_i[l], upd_tx_hi_i[l]);
          s_slot = tile_slot(upd_tx_lo_i[l]);
          e_slot = tile_slot(upd_tx_hi_i[l]);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s1_valid_q <= 1'b0;
        s2_valid_q <= 1'b0;
        s_fwd_valid_q <= '0;
        e_fwd_valid_q <= '0;
      end else begin
        s1_valid_q <= s_hit;
        s2_valid_q <= s1_valid_q;
        if (sweep_start_i) begin
          s_fwd_valid_q <= '0;
          e_fwd_valid_q <= '0;
        end else if (s2_valid_q) begin
          s_fwd_valid_q <= {s_fwd_valid_q[0], 1'b1};
          e_fwd_valid_q <= {e_fwd_valid_q[0], 1'b1};
        end
      end
    end

    always_ff @(posedge clk_i) begin
      s1_addr_q <= s_addr;
      e1_addr_q <= e_addr;
      s1_slot_q <= s_slot;
      e1_slot_q <= e_slot;
      s2_addr_q <= s1_addr_q;
      e2_addr_q <= e1_addr_q;
      s2_slot_q <= s1_slot_q;
      e2_slot_q <= e1_slot_q;
      s_rd_q <= start_rdata[b];
      e_rd_q <= end_rdata[b];
      if (s2_valid_q) begin
        s_fwd_addr_q <= {s_fwd_addr_q[0], s2_addr_q};
        e_fwd_addr_q <= {e_fwd_addr_q[0], e2_addr_q};
        s_fwd_q <= {s_fwd_q[0], s_new};
        e_fwd_q <= {e_fwd_q[0], e_new};
      end
    end

    always_comb begin
      s_old = s_rd_q;
      e_old = e_rd_q;
      if (s_fwd_valid_q[1] && s_fwd_addr_q[1] == s2_addr_q) s_old = s_fwd_q[1];
      if (s_fwd_valid_q[0] && s_fwd_addr_q[0] == s2_addr_q) s_old = s_fwd_q[0];
      if (e_fwd_valid_q[1] && e_fwd_addr_q[1] == e2_addr_q) e_old = e_fwd_q[1];
      if (e_fwd_valid_q[0] && e_fwd_addr_q[0] == e2_addr_q) e_old = e_fwd_q[0];
    end
    always_comb begin
      s_new = s_old;
      e_new = e_old;
      for (int unsigned slot = 0; slot < WordCounts; slot++) begin
        if (s2_slot_q == SlotW'(slot)) s_new[slot] = s_old[slot] + 1'b1;
        if (e2_slot_q == SlotW'(slot)) e_new[slot] = e_old[slot] + 1'b1;
      end
    end

    // Port sharing: sweep, span updates and conversion never overlap
    assign re = s_hit || (scan_valid_i && scan_ty_i[BankBits-1:0] == BankBits'(b));
    assign raddr = s_hit ? s_addr : scan_word;

    always_comb begin
      s_we = 1'b0;
      s_waddr = s2_addr_q;
      s_wdata = s_new;
      e_we = 1'b0;
      e_waddr = e2_addr_q;
      e_wdata = e_new;
      if (sweeping_q) begin
        s_we = 1'b1;
        e_we = 1'b1;
        s_waddr = sweep_addr;
        e_waddr = sweep_addr;
        s_wdata = '0;
        e_wdata = '0;
      end else if (s2_valid_q) begin
        s_we = 1'b1;
        e_we = 1'b1;
      end else if (scan2_write_q && scan2_bank_q == BankBits'(b)) begin
        s_we = 1'b1;
        s_waddr = scan2_addr_q;
        s_wdata = scan2_word_q;
      end
    end

    dgs_ram_1r1w #(
        .Width($bits(word_t)),
        .Depth(Depth)
    ) u_start (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (s_we),
        .waddr_i(s_waddr),
        .wdata_i(s_wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(start_rdata[b])
    );

    dgs_ram_1r1w #(
        .Width($bits(word_t)),
        .Depth(Depth)
    ) u_end (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (e_we),
        .waddr_i(e_waddr),
        .wdata_i(e_wdata),
        .re_i   (re),
        .raddr_i(s_hit ? e_addr : raddr),
        .rdata_o(end_rdata[b])
    );

    assign bank_busy[b] = s1_valid_q || s2_valid_q;

    `DGS_ASSERT_NEVER(update_during_sweep, sweeping_q && s_hit, clk_i, rst_ni)
    `DGS_ASSERT_NEVER(update_during_scan, s_hit && scan_valid_i, clk_i, rst_ni)
    `DGS_ASSERT_NEVER(convert_during_update, s2_valid_q && scan2_write_q, clk_i, rst_ni)
    `DGS_ASSERT_NEVER(count_wrap, s2_valid_q && ((word_count(s_new, s2_slot_q
                      ) == '0) || (word_count(e_new, e2_slot_q) == '0)), clk_i, rst_ni)
  end

  // RUNNING SUM along the row
  logic [CountW-1:0] start_word, end_word, run_base;
  assign start_word = word_count(start_rdata[scan1_bank_q], scan1_slot_q);
  assign end_word   = word_count(end_rdata[scan1_bank_q], scan1_slot_q);
  assign run_base   = scan1_first_q ? '0 : run_q;
  assign scan_count = scan1_convert_q ? run_base + start_word : start_word;

  always_ff @(posedge clk_i) begin
    if (scan1_valid_q && scan1_convert_q) begin
      run_q <= scan_count - end_word;
    end
  end

  // Counts leave through a register, and a conversion writes its word back a clock later
  // with the other two counts as read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan2_valid_q <= 1'b0;
      scan2_write_q <= 1'b0;
    end else begin
      scan2_valid_q <= scan1_valid_q;
      scan2_write_q <= scan1_valid_q && scan1_convert_q;
    end
  end

  always_ff @(posedge clk_i) begin
    scan2_bank_q  <= scan1_bank_q;
    scan2_addr_q  <= scan1_addr_q;
    scan2_count_q <= scan_count;
    scan2_word_q  <= start_rdata[scan1_bank_q];
    for (int unsigned slot = 0; slot < WordCounts; slot++) begin
      if (scan1_slot_q == SlotW'(slot)) scan2_word_q[slot] <= scan_count;
    end
  end

  assign scan_valid_o = scan2_valid_q;
  assign scan_convert_o = scan2_write_q;
  assign scan_count_o = scan2_count_q;
  assign upd_busy_o   = upd_valid_i || (bank_busy != '0);

  // A conversion walks a row, and the next tile of its word comes 30 clocks later, so
  // no read of that word falls between the read and the delayed write
  `DGS_ASSERT_NEVER(
      convert_reread,
      scan_valid_i && ((scan2_write_q && (scan_word == scan2_addr_q) && (scan_ty_i[BankBits-1:0] == scan2_bank_q)) || (scan1_valid_q && scan1_convert_q && (scan_word == scan1_addr_q) && (scan_ty_i[BankBits-1:0] == scan1_bank_q))),
      clk_i, rst_ni)

endmodule
