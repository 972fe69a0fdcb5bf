// Joins projected splats and their colors by order.
`include "dgs_assert.svh"

module dgs_binner_join
  import dgs_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   clear_i,
    input  logic   proj_valid_i,
    output logic   proj_ready_o,
    input  proj_t  proj_i,
    input  logic   color_valid_i,
    output logic   color_ready_o,
    input  color_t color_i,
    output logic   out_valid_o,
    input  logic   out_ready_i,
    output proj_t  out_proj_o,
    output color_t out_color_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  logic proj_out_valid, color_out_valid, pop;
  logic [CountW-1:0] proj_count, color_count;

  dgs_fifo #(
      .Width($bits(proj_t)),
      .Depth(Depth)
  ) u_proj_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (proj_valid_i),
      .in_ready_o (proj_ready_o),
      .in_data_i  (proj_i),
      .out_valid_o(proj_out_valid),
      .out_ready_i(pop),
      .out_data_o (out_proj_o),
      .count_o    (proj_count)
  );

  dgs_fifo #(
      .Width($bits(color_t)),
      .Depth(Depth)
  ) u_color_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (color_valid_i),
      .in_ready_o (color_ready_o),
      .in_data_i  (color_i),
      .out_valid_o(color_out_valid),
      .out_ready_i(pop),
      .out_data_o (out_color_o),
      .count_o    (color_count)
  );

  assign out_valid_o = proj_out_valid && color_out_valid;
  assign pop = out_valid_o && out_ready_i;

  `DGS_ASSERT(join_idx_match, out_valid_o |-> (out_proj_o.idx == out_color_o.idx), clk_i, rst_ni)
  `DGS_ASSERT(join_view_match, out_valid_o |-> (out_proj_o.view == out_color_o.view), clk_i, rst_ni)
  `DGS_ASSERT(join_last_match, out_valid_o |-> (out_proj_o.last == out_color_o.last), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(join_counts_unused,
                    (proj_count > CountW'(Depth)) || (color_count > CountW'(Depth)), clk_i, rst_ni)

endmodule
