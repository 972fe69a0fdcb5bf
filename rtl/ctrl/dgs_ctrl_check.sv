// Parameter checks of the staged job, registered ahead of the submit.
`include "dgs_assert.svh"

module dgs_ctrl_check
  import dgs_pkg::*;
#(
    parameter int unsigned ShDegreeMax = 3
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  job_t        job_i,
    input  logic [31:0] gauss_count_i,
    output logic        valid_o
);

  localparam int unsigned TileBytes = 64;
  localparam int unsigned TileBytesFp16Color = 128;
  localparam int unsigned StrideW = 32;
  localparam logic [30:0] DilationMin = 31'h3A80_0000;  // 2^-10

  // Bytes of one row of tiles in a plane of 4-byte pixels
  logic [StrideW-1:0] row_bytes;
  assign row_bytes = StrideW'((32'(job_i.width) + 32'd15) >> 4) * StrideW'(TileBytes);

  function automatic logic plane_ok(logic [6:0] base, logic [StrideW-1:0] stride,
                                    logic [StrideW-1:0] min_stride, int unsigned align);
    logic [6:0] mask;
    mask = 7'(align - 1);
    return ((base[6:0] & mask) == '0) && ((stride[6:0] & mask) == '0) && (stride >= min_stride);
  endfunction

  // The check against the build's SH degree is constant in a build of degree 3
  logic sh_build_ok;

  if (ShDegreeMax >= 3) begin : g_sh_any
    assign sh_build_ok = 1'b1;
  end else begin : g_sh_capped
    assign sh_build_ok = (job_i.sh_degree <= 2'(ShDegreeMax));
  end

  // Only the checked fields are read here
  logic unused_job;
  assign unused_job = ^job_i;

  // STAGE ONE, separate checks
  logic views_ok_d, views_ok_q;
  logic sh_ok_d, sh_ok_q;
  logic size_ok_d, size_ok_q;
  logic count_ok_d, count_ok_q;
  logic buffers_ok_d, buffers_ok_q;
  logic strip_ok_d, strip_ok_q;
  logic dilation_ok_d, dilation_ok_q;
  logic [1:0] view_ok_d, view_ok_q;

  always_comb begin
    views_ok_d = (job_i.view_count == 2'd1) || (job_i.view_count == 2'd2);
    sh_ok_d = sh_build_ok && !((job_i.rec_fmt == RecFp32) && (job_i.sh_degree > 2'd1));
    size_ok_d = (job_i.width != '0) && (job_i.height != '0) &&
        (job_i.width <= ViewDimW'(MaxViewDim)) && (job_i.height <= ViewDimW'(MaxViewDim));
    count_ok_d = (gauss_count_i != '0) && (gauss_count_i <= MaxGaussians);
    buffers_ok_d = (job_i.scene_base[5:0] == '0) && (job_i.keybuf_base[7:0] == '0) &&
        (job_i.keybuf_size != '0) && (job_i.keybuf_size[8:0] == '0) &&
        (job_i.spill_base[5:0] == '0) && (job_i.spill_size != '0) &&
        (job_i.spill_size[5:0] == '0);
    strip_ok_d = (job_i.strip_height != '0);
    // Positive binary32 values order as integers, and the exponent test excludes both
    // infinity and NaN.
    dilation_ok_d = !job_i.dilation[31] && (job_i.dilation[30:0] >= DilationMin) &&
        (job_i.dilation[30:23] != 8'hFF);
    for (int unsigned v = 0; v < 2; v++) begin
      logic color_ok, depth_ok, trans_ok;
      if (job_i.out_fmt == OutFp16) begin
        color_ok = plane_ok(
          job_i.view[v].color_base[6:0],
          job_i.view[v].color_stride,
          row_bytes << 1,
          TileBytesFp16Color
        );
      end else begin
        color_ok = plane_ok(job_i.view[v].color_base[6:0], job_i.view[v].color_stride, row_bytes,
                            TileBytes);
      end
      depth_ok =
          plane_ok(job_i.view[v].depth_base[6:0], job_i.view[v].depth_stride, row_bytes, TileBytes);
      trans_ok =
          plane_ok(job_i.view[v].trans_base[6:0], job_i.view[v].trans_stride, row_bytes, TileBytes);
      view_ok_d[v] = (v >= int'(job_i.view_count)) ||
          ((job_i.view[v].rec2d_base[9:0] == '0) && (color_ok || !job_i.color_en) &&
           (depth_ok || !job_i.depth_en) && (trans_ok || !job_i.trans_en));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      views_ok_q <= 1'b0;
      sh_ok_q <= 1'b0;
      size_ok_q <= 1'b0;
      count_ok_q <= 1'b0;
      buffers_ok_q <= 1'b0;
      strip_ok_q <= 1'b0;
      dilation_ok_q <= 1'b0;
      view_ok_q <= '0;
    end else begin
      views_ok_q <= views_ok_d;
      sh_ok_q <= sh_ok_d;
      size_ok_q <= size_ok_d;
      count_ok_q <= count_ok_d;
      buffers_ok_q <= buffers_ok_d;
      strip_ok_q <= strip_ok_d;
      dilation_ok_q <= dilation_ok_d;
      view_ok_q <= view_ok_d;
    end
  end

  // STAGE TWO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= views_ok_q && sh_ok_q && size_ok_q && count_ok_q && buffers_ok_q && strip_ok_q &&
          dilation_ok_q && (view_ok_q == '1);
    end
  end

  `DGS_ASSERT_KNOWN(valid_known, valid_o, clk_i, rst_ni)
  `DGS_ASSERT(dilation_checked, !dilation_ok_q |=> !valid_o, clk_i, rst_ni)

endmodule
