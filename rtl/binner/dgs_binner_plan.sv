// Band planning: converts the counters row by row and cuts the views into bands.
`include "dgs_assert.svh"

module dgs_binner_plan
  import dgs_pkg::*;
#(
    parameter int unsigned CountW   = 20,
    parameter int unsigned MaxBands = 2 * MaxTilesDim
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     start_i,
    input  logic                     two_views_i,
    input  tile_coord_t              tiles_x_i,
    input  tile_coord_t              tiles_y_i,
    input  logic        [       7:0] band_cap_i,
    input  logic        [      31:0] half_bytes_i,
    // counter scans
    output logic                     scan_valid_o,
    output logic                     scan_first_o,
    output logic                     scan_view_o,
    output tile_coord_t              scan_ty_o,
    output tile_coord_t              scan_tx_o,
    input  logic                     scan_valid_i,
    input  logic        [CountW-1:0] scan_count_i,
    // result
    output logic                     done_o,
    output logic                     err_keybuf_o,
    output logic        [       7:0] band_count_o,
    input  logic        [       7:0] band_index_i,
    output band_t                    band_o,
    output logic        [      13:0] band_tiles_o
);

  localparam int unsigned BytesW = 40;

  typedef struct packed {
    logic        view;
    tile_coord_t first_row;
    tile_coord_t rows;
  } band_entry_t;

  typedef struct packed {
    logic        view;
    tile_coord_t first_row;
    tile_coord_t rows;
    logic [13:0] tiles;
  } open_band_t;

  // ROW WALK
  logic walking_q;
  logic view_q;
  tile_coord_t ty_q, tx_q;
  logic row_end;

  assign row_end = (tx_q == tiles_x_i - 1'b1);
  assign scan_valid_o = walking_q;
  assign scan_first_o = (tx_q == '0);
  assign scan_view_o = view_q;
  assign scan_ty_o = ty_q;
  assign scan_tx_o = tx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q <= 1'b0;
      view_q <= 1'b0;
      ty_q <= '0;
      tx_q <= '0;
    end else if (clear_i) begin
      walking_q <= 1'b0;
    end else if (start_i) begin
      walking_q <= 1'b1;
      view_q <= 1'b0;
      ty_q <= '0;
      tx_q <= '0;
    end else if (walking_q) begin
      if (row_end) begin
        tx_q <= '0;
        if (ty_q == tiles_y_i - 1'b1) begin
          ty_q <= '0;
          if (view_q || !two_views_i) begin
            walking_q <= 1'b0;
          end
          view_q <= 1'b1;
        end else begin
          ty_q <= ty_q + 1'b1;
        end
      end else begin
        tx_q <= tx_q + 1'b1;
      end
    end
  end

  // The scan answers two clocks later, so the row position travels alongside
  logic [1:0] tag_valid_q;
  logic [1:0] tag_row_end_q, tag_view_q;
  tile_coord_t tag_ty_q[2];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[0] && !clear_i, walking_q && !clear_i};
    end
  end
  always_ff @(posedge clk_i) begin
    tag_row_end_q <= {tag_row_end_q[0], row_end};
    tag_view_q <= {tag_view_q[0], view_q};
    tag_ty_q[0] <= ty_q;
    tag_ty_q[1] <= tag_ty_q[0];
  end

  // ROW BYTES, lists padded to 64 bytes
  logic [BytesW-1:0] row_bytes_q, row_bytes_next;
  logic row_done_q;
  logic row_view_q;
  tile_coord_t row_ty_q;
  assign row_bytes_next = row_bytes_q + ((BytesW'(scan_count_i) + BytesW'(7)) >> 3 << 6);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_bytes_q <= '0;
      row_done_q  <= 1'b0;
    end else if (clear_i || start_i) begin
      row_bytes_q <= '0;
      row_done_q  <= 1'b0;
    end else begin
      row_done_q <= 1'b0;
      if (scan_valid_i && tag_valid_q[1]) begin
        if (tag_row_end_q[1]) begin
          row_bytes_q <= '0;
          row_done_q  <= 1'b1;
        end else begin
          row_bytes_q <= row_bytes_next;
        end
      end
    end
  end

  logic [BytesW-1:0] done_bytes_q;
  always_ff @(posedge clk_i) begin
    if (scan_valid_i && tag_row_end_q[1]) begin
      done_bytes_q <= row_bytes_next;
      row_view_q <= tag_view_q[1];
      row_ty_q <= tag_ty_q[1];
    end
  end

  // BAND CUTS
  band_entry_t bands_q[MaxBands];
  logic [7:0] count_q;
  logic open_q;
  open_band_t cur_q;
  logic [BytesW-1:0] list_bytes_q;
  logic [13:0] tiles_with_row;
  logic [BytesW-1:0] table_with_row, table_alone, need_with_row, need_alone;
  logic fits, cap_hit, view_end, keybuf_q, planning_q;

  assign tiles_with_row = cur_q.tiles + 14'(tiles_x_i);
  assign table_with_row = (BytesW'(tiles_with_row) + BytesW'(7)) >> 3 << 6;
  assign table_alone = (BytesW'(tiles_x_i) + BytesW'(7)) >> 3 << 6;
  assign need_with_row = table_with_row + list_bytes_q + done_bytes_q;
  assign need_alone = table_alone + done_bytes_q;
  assign fits = open_q && (need_with_row <= BytesW'(half_bytes_i)) && (cur_q.view == row_view_q);
  assign cap_hit = (band_cap_i != '0) && ({1'b0, cur_q.rows} == band_cap_i);
  assign view_end = (row_ty_q == tiles_y_i - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      open_q <= 1'b0;
      keybuf_q <= 1'b0;
      planning_q <= 1'b0;
    end else if (clear_i) begin
      count_q <= '0;
      open_q <= 1'b0;
      keybuf_q <= 1'b0;
      planning_q <= 1'b0;
    end else if (start_i) begin
      count_q <= '0;
      open_q <= 1'b0;
      keybuf_q <= 1'b0;
      planning_q <= 1'b1;
    end else begin
      if (planning_q && !walking_q && (tag_valid_q == '0) && !row_done_q) begin
        planning_q <= 1'b0;
      end
      if (row_done_q && !keybuf_q) begin
        if (need_alone > BytesW'(half_bytes_i)) begin
          keybuf_q <= 1'b1;
        end else if (fits && !cap_hit) begin
          cur_q.rows   <= cur_q.rows + 1'b1;
          cur_q.tiles  <= tiles_with_row;
          list_bytes_q <= list_bytes_q + done_bytes_q;
          if (view_end) begin
            open_q <= 1'b0;
            bands_q[count_q] <= '{
                view: cur_q.view,
                first_row: cur_q.first_row,
                rows: cur_q.rows + 1'b1
            };
            count_q <= count_q + 1'b1;
          end
        end else begin
          if (open_q) begin
            bands_q[count_q] <= '{
                view: cur_q.view,
                first_row: cur_q.first_row,
                rows: cur_q.rows
            };
          end
          if (view_end) begin
            open_q <= 1'b0;
            bands_q[count_q+8'(open_q)] <= '{
                view: row_view_q,
                first_row: row_ty_q,
                rows: tile_coord_t'(1)
            };
            count_q <= count_q + 8'(open_q) + 1'b1;
          end else begin
            open_q <= 1'b1;
            count_q <= count_q + 8'(open_q);
            cur_q <= '{
                view: row_view_q,
                first_row: row_ty_q,
                rows: tile_coord_t'(1),
                tiles: 14'(tiles_x_i)
            };
            list_bytes_q <= done_bytes_q;
          end
        end
      end
    end
  end

  assign done_o = !planning_q && !start_i;
  assign err_keybuf_o = keybuf_q;
  assign band_count_o = count_q;
  band_entry_t entry;
  assign entry = (band_index_i < 8'(MaxBands)) ? bands_q[band_index_i] : '0;
  assign band_o = '{
          view: entry.view,
          first_row: entry.first_row,
          rows: entry.rows,
          half: band_index_i[0],
          last: (band_index_i == count_q - 1'b1)
      };
  assign band_tiles_o = 14'(entry.rows) * 14'(tiles_x_i);

  `DGS_ASSERT_NEVER(band_table_full, row_done_q && (count_q >= 8'(MaxBands - 1)), clk_i, rst_ni)

endmodule
