// Coverage block against the float64 reference on random splats.
// Testbench arithmetic mixes int, longint and field widths, and the models update
// their queues with blocking assignments at the clock edge.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off VARHIDDEN */
module tb_binner_cover;
  import dgs_pkg::*;
  import binner_ref_pkg::*;
  import splat_gen_pkg::*;

  localparam int RowLanes = 4;
  localparam int NumSplats = 3000;
  localparam int Width = 1440;
  localparam int Height = 1000;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = !clk;

  localparam int HalfLanes = RowLanes / 2;

  logic in_valid, in_ready, out_valid, out_ready, out_last, in_pair;
  rec2d_t in_rec, in_rec_b;
  logic [15:0] in_user, out_user, in_user_b, out_user_b;
  logic [RowLanes-1:0] span_valid;
  tile_coord_t [RowLanes-1:0] ty, tx_lo, tx_hi;
  tile_coord_t tiles_x, tiles_y;
  assign tiles_x = tile_coord_t'((Width + 15) / 16);
  assign tiles_y = tile_coord_t'((Height + 15) / 16);

  dgs_binner_cover #(
      .RowLanes(RowLanes),
      .UserW   (16)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .k_sigma_i       (32'h40400000),
      .tiles_x_i       (tiles_x),
      .tiles_y_i       (tiles_y),
      .in_valid_i      (in_valid),
      .in_ready_o      (in_ready),
      .in_rec_i        (in_rec),
      .in_user_i       (in_user),
      .in_pair_i       (in_pair),
      .in_rec_b_i      (in_rec_b),
      .in_user_b_i     (in_user_b),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready),
      .out_user_o      (out_user),
      .out_user_b_o    (out_user_b),
      .out_last_o      (out_last),
      .out_span_valid_o(span_valid),
      .out_ty_o        (ty),
      .out_tx_lo_o     (tx_lo),
      .out_tx_hi_o     (tx_hi)
  );

  rec2d_t recs[NumSplats];
  splat_t splats[NumSplats];
  tile_map_t got[NumSplats];
  int done_count = 0;
  int takes = -1;  // set once the stimulus is done
  int errors = 0;
  longint extra = 0, need = 0, need_model = 0;

  function automatic rec2d_t pack(input proj_t p);
    rec2d_t r;
    r = '0;
    r.mean_x = p.mean_x;
    r.mean_y = p.mean_y;
    r.depth = p.depth;
    r.conic_a = to_float24(p.conic_a);
    r.conic_r = to_float24(p.conic_r);
    r.conic_e = to_float24(p.conic_e);
    r.radius = p.radius;
    r.valid = (p.cull == CullNone);
    return r;
  endfunction

  initial begin
    splat_t s;
    for (int i = 0; i < NumSplats; i++) begin
      if (i == 0) begin
        // needle at 45 degrees, eigenvalues 90,000 and 0.5
        s = scene_splat(Width, Height, 3.0);
        set_cov(s, 90000.0, 0.5, 3.14159265358979 / 4.0);
        s.u = 700.3;
        s.v = 500.7;
      end else if (i < NumSplats / 2) begin
        s = wild_splat(Width, Height);
      end else begin
        s = scene_splat(Width, Height, 3.0);
      end
      recs[i]   = pack(to_proj(s, i, 0, 0, 3.0));
      splats[i] = s;
    end
  end

  // STIMULUS, single records and pairs of records mixed at random
  initial begin
    int n;
    in_valid = 0;
    in_pair = 0;
    in_rec = '0;
    in_rec_b = '0;
    in_user = '0;
    in_user_b = '0;
    n = 0;
    repeat (5) @(posedge clk);
    rst_n = 1;
    repeat (5) @(posedge clk);
    for (int i = 0; i < NumSplats; i++) begin
      bit pair;
      pair = (i + 1 < NumSplats) && ($urandom_range(0, 1) == 1);
      in_valid <= 1;
      in_pair <= pair;
      in_rec <= recs[i];
      in_user <= 16'(i);
      in_rec_b <= pair ? recs[i+1] : '0;
      in_user_b <= pair ? 16'(i + 1) : 16'hffff;
      if (pair) i++;
      n++;
      @(posedge clk);
      while (!in_ready) @(posedge clk);
      if ($urandom_range(0, 3) == 0) begin
        in_valid <= 0;
        @(posedge clk);
      end
    end
    in_valid <= 0;
    takes = n;
  end

  always @(posedge clk) out_ready <= ($urandom_range(0, 4) != 0);

  // COLLECT
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      for (int l = 0; l < RowLanes; l++) begin
        if (span_valid[l]) begin
          int u;
          u = (l < HalfLanes) ? out_user : out_user_b;
          if (u >= NumSplats) begin
            errors++;
            $display("span of lane %0d without a record", l);
          end else begin
            for (int x = tx_lo[l]; x <= tx_hi[l]; x++) got[u][ty[l]][x] = 1;
          end
        end
      end
      if (out_last) done_count++;
    end
  end

  // CHECK
  initial begin
    tile_map_t req, alw, model;
    int cycles;
    cycles = 0;
    while ((takes < 0 || done_count < takes) && cycles < 200000) begin
      @(posedge clk);
      cycles++;
    end
    if (takes < 0 || done_count < takes)
      $fatal(1, "watchdog: %0d of %0d takes out", done_count, takes);
    for (int i = 0; i < NumSplats; i++) begin
      if (!recs[i].valid) begin
        foreach (got[i][y, x])
        if (got[i][y][x]) begin
          errors++;
          if (errors < 10) $display("record %0d culled but covers tile (%0d,%0d)", i, x, y);
        end
        continue;
      end
      req   = '{default: 0};
      alw   = '{default: 0};
      model = '{default: 0};
      required(f32_real(recs[i].mean_x), f32_real(recs[i].mean_y), f24_real(recs[i].conic_a),
               f24_real(recs[i].conic_r), f24_real(recs[i].conic_e), recs[i].radius, 3.0,
               int'(tiles_x), int'(tiles_y), req);
      allowed(f32_real(recs[i].mean_x), f32_real(recs[i].mean_y), f24_real(recs[i].conic_a),
              f24_real(recs[i].conic_r), f24_real(recs[i].conic_e), recs[i].radius, 3.0,
              int'(tiles_x), int'(tiles_y), alw);
      // Float64 conic before projection's binary32 rounding and the packing
      begin
        real det;
        splat_t m;
        m   = splats[i];
        det = m.sxx * m.syy - m.sxy * m.sxy;
        required(m.u, m.v, m.syy / det, -m.sxy / m.syy, 1.0 / m.syy, recs[i].radius, 3.0,
                 int'(tiles_x), int'(tiles_y), model);
      end
      foreach (model[y, x]) begin
        if (model[y][x]) need_model++;
        if (model[y][x] && !got[i][y][x]) begin
          errors++;
          if (errors < 10)
            $display("record %0d misses tile (%0d,%0d) of the unpacked model", i, x, y);
        end
      end
      foreach (req[y, x]) begin
        if (req[y][x]) need++;
        if (got[i][y][x] && !req[y][x]) extra++;
        if (req[y][x] && !got[i][y][x]) begin
          errors++;
          if (errors < 10) $display("record %0d misses tile (%0d,%0d)", i, x, y);
        end
        if (got[i][y][x] && !alw[y][x]) begin
          errors++;
          if (errors < 10) $display("record %0d covers tile (%0d,%0d) past the margin", i, x, y);
        end
      end
    end
    $display(
        "tb_binner_cover: %0d records, %0d required tiles (%0d unpacked), %0d extra tiles, %0d errors",
        NumSplats, need, need_model, extra, errors);
    if (errors != 0) $fatal(1, "tb_binner_cover FAILED");
    $finish;
  end

endmodule
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on MULTIDRIVEN */
/* verilator lint_on MULTIDRIVENPROC */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on VARHIDDEN */
