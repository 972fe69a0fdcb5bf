// Tile sequencer walking a band in strip-serpentine order.
`include "dgs_assert.svh"

module dgs_sorter_seq
  import dgs_pkg::*;
#(
    localparam int unsigned TileIdxW = 13
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic  [ViewDimW-1:0] width_i,
    input  logic  [         7:0] strip_height_i,
    input  logic                 band_valid_i,
    output logic                 band_ready_o,
    input  band_t                band_i,
    output logic                 tile_valid_o,
    input  logic                 tile_ready_i,
    output tile_t                tile_o,
    output logic  [TileIdxW-1:0] tile_index_o,    // row-major index inside the band
    output logic                 tile_half_o,
    output logic                 tile_band_end_o  // final tile of the band
);

  localparam int unsigned RowW = 9;

  logic active_q, active_d;
  band_t band_q;
  logic [TileCoordW-1:0] x_q, x_d, y_q, y_d;
  logic [RowW-1:0] strip_top_q, strip_top_d, strip_end_q, strip_end_d;
  logic down_q, down_d, right_q, right_d;
  tile_seq_t seq_q, seq_d;

  logic [TileCoordW-1:0] tiles_x_q, x_last;
  logic [RowW-1:0] band_end, height, next_end;
  logic column_done, row_done, band_done;
  logic take_band, advance;

  // BAND GEOMETRY, the width is a job field and stable while bands arrive
  always_ff @(posedge clk_i) begin
    tiles_x_q <= TileCoordW'((width_i + ViewDimW'(TileDim - 1)) >> 4);
  end

  assign x_last = tiles_x_q - 1'b1;
  assign band_end = RowW'(band_q.first_row) + RowW'(band_q.rows);
  assign height = (strip_height_i == '0) ? RowW'(1) : RowW'(strip_height_i);
  assign next_end = (strip_end_q + height > band_end) ? band_end : strip_end_q + height;

  assign column_done = down_q ? (RowW'(y_q) == strip_end_q - 1'b1) : (RowW'(y_q) == strip_top_q);
  assign row_done = right_q ? (x_q == x_last) : (x_q == '0);
  assign band_done = column_done && row_done && (strip_end_q == band_end);

  assign band_ready_o = !active_q && !clear_i;
  assign take_band = band_valid_i && band_ready_o;
  assign advance = tile_valid_o && tile_ready_i;

  // WALK
  always_comb begin
    active_d = active_q;
    x_d = x_q;
    y_d = y_q;
    strip_top_d = strip_top_q;
    strip_end_d = strip_end_q;
    down_d = down_q;
    right_d = right_q;
    seq_d = seq_q;
    if (take_band) begin
      active_d = 1'b1;
      x_d = '0;
      y_d = band_i.first_row;
      strip_top_d = RowW'(band_i.first_row);
      strip_end_d = (RowW'(band_i.rows) > height) ? RowW'(band_i.first_row) + height :
          RowW'(band_i.first_row) + RowW'(band_i.rows);
      down_d = 1'b1;
      right_d = 1'b1;
    end else if (advance) begin
      seq_d = seq_q + 1'b1;
      if (!column_done) begin
        y_d = down_q ? y_q + 1'b1 : y_q - 1'b1;
      end else if (!row_done) begin
        x_d = right_q ? x_q + 1'b1 : x_q - 1'b1;
        down_d = !down_q;
      end else if (strip_end_q == band_end) begin
        active_d = 1'b0;
      end else begin
        strip_top_d = strip_end_q;
        strip_end_d = next_end;
        y_d = TileCoordW'(strip_end_q);
        down_d = 1'b1;
        right_d = !right_q;
      end
    end
    if (clear_i) begin
      active_d = 1'b0;
      seq_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      seq_q <= '0;
    end else begin
      active_q <= active_d;
      seq_q <= seq_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_band) begin
      band_q <= band_i;
    end
    x_q <= x_d;
    y_q <= y_d;
    strip_top_q <= strip_top_d;
    strip_end_q <= strip_end_d;
    down_q <= down_d;
    right_q <= right_d;
  end

  // TILE OUT
  assign tile_valid_o = active_q;
  assign tile_o.view = band_q.view;
  assign tile_o.tx = x_q;
  assign tile_o.ty = y_q;
  assign tile_o.seq = seq_q;
  assign tile_o.last = band_q.last && band_done;
  assign tile_index_o = TileIdxW'(y_q - band_q.first_row) * TileIdxW'(tiles_x_q) + TileIdxW'(x_q);
  assign tile_half_o = band_q.half;
  assign tile_band_end_o = band_done;

  `DGS_ASSERT(tile_out_hold,
              (tile_valid_o && !tile_ready_i && !clear_i) |=> (tile_valid_o && $stable(tile_o)),
              clk_i, rst_ni)
  `DGS_ASSERT_NEVER(band_rows_zero, take_band && (band_i.rows == '0), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(row_outside_band, active_q && (RowW'(y_q) >= band_end), clk_i, rst_ni)

endmodule
