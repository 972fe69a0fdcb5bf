// Output accumulator banks: finished pixel state, even and odd sums joined, streamed as rows.
`include "dgs_assert.svh"

module dgs_raster_out
  import dgs_pkg::*;
  import dgs_raster_pkg::*;
#(
    parameter  int unsigned Lanes  = 256,
    localparam int unsigned Groups = TilePixels / Lanes
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  capture_i,
    input  tile_t                 capture_tile_i,
    input  ctl_t                  ctl_trans_i,     // slot at stage StT
    input  ctl_t                  ctl_acc_i,       // slot at stage StAcc
    input  fp32_t     [Lanes-1:0] trans_old_i,
    input  acc_pair_t [Lanes-1:0] acc_old_i,
    output logic                  bank_free_o,
    output logic                  bank_sel_o,      // bank of the next capture
    output logic                  idle_o,
    output logic                  pix_valid_o,
    input  logic                  pix_ready_i,
    output pix_row_t              pix_o
);

  localparam int unsigned RowW = 5;

  // BANKS
  // Two banks, so that a tile can finish while the previous one is still streaming.
  fp32_t trans_bank_q[2][TilePixels];
  acc_pair_t acc_bank_q[2][TilePixels];
  logic [1:0] busy_q, full_q;
  tile_t [1:0] tile_q;
  logic wr_sel_q, rd_sel_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < TilePixels; p++) begin
      if (ctl_trans_i.marker && ctl_trans_i.capture && (32'(ctl_trans_i.phase) == p / Lanes)) begin
        trans_bank_q[ctl_trans_i.bank][p] <= trans_old_i[p%Lanes];
      end
      if (ctl_acc_i.marker && ctl_acc_i.capture && (32'(ctl_acc_i.phase) == p / Lanes)) begin
        acc_bank_q[ctl_acc_i.bank][p] <= acc_old_i[p%Lanes];
      end
    end
  end

  // ROW ISSUE
  // Rows are issued one per clock into the adders, which cannot stall. A row that
  // finds the output register full is dropped and issued again.
  logic [RowW-1:0] issue_row_q, need_row_q;
  logic issue;
  logic r1_valid_q;
  logic [3:0] r1_row_q;
  acc_pair_t [TileDim-1:0] r1_acc_q;
  fp32_t [TileDim-1:0] r1_trans_q;

  assign issue = full_q[rd_sel_q] && !issue_row_q[RowW-1];

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < TileDim; c++) begin
      r1_acc_q[c]   <= acc_bank_q[rd_sel_q][{issue_row_q[3:0], 4'(c)}];
      r1_trans_q[c] <= trans_bank_q[rd_sel_q][{issue_row_q[3:0], 4'(c)}];
    end
    r1_row_q <= issue_row_q[3:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= issue && !flush_i;
    end
  end

  // JOIN EVEN AND ODD
  pix_t [TileDim-1:0] row_sum;
  fp32_t [TileDim-1:0][3:0] sum;
  fp32_t [TileDim-1:0] trans_sum;
  logic out_valid;
  logic [3:0] out_row;

  for (genvar c = 0; c < TileDim; c++) begin : g_col
    for (genvar ch = 0; ch < 4; ch++) begin : g_ch
      dgs_fp32_add u_join (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .a_i   (r1_acc_q[c].even[ch]),
          .b_i   (r1_acc_q[c].odd[ch]),
          .y_o   (sum[c][ch])
      );
    end

    assign row_sum[c].red = sum[c][0];
    assign row_sum[c].green = sum[c][1];
    assign row_sum[c].blue = sum[c][2];
    assign row_sum[c].depth_sum = sum[c][3];
    assign row_sum[c].trans = trans_sum[c];
  end

  dgs_delay #(
      .Width(32 * TileDim),
      .Depth(FpAddLat)
  ) u_trans_delay (
      .clk_i(clk_i),
      .d_i  (r1_trans_q),
      .q_o  (trans_sum)
  );

  dgs_delay #(
      .Width(4),
      .Depth(FpAddLat)
  ) u_row_delay (
      .clk_i(clk_i),
      .d_i  (r1_row_q),
      .q_o  (out_row)
  );

  logic [FpAddLat-1:0] valid_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
    end else if (flush_i) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[FpAddLat-2:0], r1_valid_q};
    end
  end

  assign out_valid = valid_pipe_q[FpAddLat-1];

  // OUTPUT REGISTER
  logic h_valid_q;
  pix_row_t h_q;
  logic load, replay, last_load;

  assign load = out_valid && (RowW'(out_row) == need_row_q) && !need_row_q[RowW-1] &&
      (!h_valid_q || pix_ready_i);
  assign replay = out_valid && (RowW'(out_row) == need_row_q) && !load;
  assign last_load = load && (need_row_q == RowW'(TileDim - 1));

  always_ff @(posedge clk_i) begin
    if (load) begin
      h_q.tile <= tile_q[rd_sel_q];
      h_q.row  <= out_row;
      h_q.pix  <= row_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_valid_q   <= 1'b0;
      busy_q      <= '0;
      full_q      <= '0;
      wr_sel_q    <= 1'b0;
      rd_sel_q    <= 1'b0;
      issue_row_q <= '0;
      need_row_q  <= '0;
      tile_q      <= '0;
    end else if (flush_i) begin
      h_valid_q   <= 1'b0;
      busy_q      <= '0;
      full_q      <= '0;
      wr_sel_q    <= 1'b0;
      rd_sel_q    <= 1'b0;
      issue_row_q <= '0;
      need_row_q  <= '0;
    end else begin
      if (load) begin
        h_valid_q <= 1'b1;
      end else if (pix_ready_i) begin
        h_valid_q <= 1'b0;
      end

      if (capture_i) begin
        busy_q[wr_sel_q] <= 1'b1;
        tile_q[wr_sel_q] <= capture_tile_i;
        wr_sel_q <= !wr_sel_q;
      end

      if (busy_q[ctl_acc_i.bank] && ctl_acc_i.marker && ctl_acc_i.capture &&
          (32'(ctl_acc_i.phase) == Groups - 1)) begin
        full_q[ctl_acc_i.bank] <= 1'b1;
      end

      if (replay) begin
        issue_row_q <= need_row_q;
      end else if (issue) begin
        issue_row_q <= issue_row_q + 1'b1;
      end
      if (load) begin
        need_row_q <= need_row_q + 1'b1;
      end
      if (last_load) begin
        full_q[rd_sel_q] <= 1'b0;
        busy_q[rd_sel_q] <= 1'b0;
        rd_sel_q <= !rd_sel_q;
        issue_row_q <= '0;
        need_row_q <= '0;
      end
    end
  end

  assign pix_valid_o = h_valid_q;
  assign pix_o = h_q;
  assign bank_free_o = !busy_q[wr_sel_q];
  assign bank_sel_o = wr_sel_q;
  assign idle_o = (busy_q == '0) && !h_valid_q;

  logic unused_ctl;
  assign unused_ctl = ^{ctl_trans_i, ctl_acc_i};

  // ASSERTIONS
  `DGS_ASSERT(PixHold,
              (pix_valid_o && !pix_ready_i && !flush_i) |=> (flush_i || (pix_valid_o && $stable
              (pix_o))), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(CaptureWhileBusy, capture_i && busy_q[wr_sel_q], clk_i, rst_ni)
  `DGS_ASSERT(FillBusyBank,
              (ctl_acc_i.marker && ctl_acc_i.capture && !flush_i) |-> busy_q[ctl_acc_i.bank],
              clk_i, rst_ni)
  `DGS_ASSERT(RowsInOrder, load |-> (out_row == need_row_q[3:0]), clk_i, rst_ni)

endmodule
