// Simulation copies of the combining buffer's formal properties, bound into every bank.
`include "dgs_assert.svh"

module dgs_binner_wcb_props
  import dgs_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     clear_i,
    input logic     in_valid_i,
    input logic     in_ready_o,
    input logic     err_over_o,
    input logic     flush_all_i,
    input logic     flush_done_o,
    input logic     beat_valid_o,
    input logic     beat_ready_i,
    input wr_beat_t beat_o
);

  localparam int unsigned CountW = 32;
  localparam int unsigned LineKeys = AxiDataW / KeyW;

  // Keys kept, keys written with a strobe, and a band-end flush in progress
  logic [CountW-1:0] kept_q, written_q, lanes;
  logic flushing_q;

  always_comb begin
    lanes = '0;
    if (beat_valid_o && beat_ready_i) begin
      for (int j = 0; j < LineKeys; j++) lanes += CountW'(beat_o.strb[j*KeyBytes]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= '0;
      written_q <= '0;
      flushing_q <= 1'b0;
    end else if (clear_i) begin
      kept_q <= '0;
      written_q <= '0;
      flushing_q <= 1'b0;
    end else begin
      kept_q <= kept_q + CountW'(in_valid_i && in_ready_o) - CountW'(err_over_o);
      written_q <= written_q + lanes;
      if (flush_all_i) flushing_q <= 1'b1;
      else if (flush_done_o) flushing_q <= 1'b0;
    end
  end

  `DGS_ASSERT(key_written_once, !clear_i |-> (written_q + lanes <= kept_q), clk_i, rst_ni)
  `DGS_ASSERT(no_key_left, (flushing_q && flush_done_o && !clear_i) |-> (written_q == kept_q),
              clk_i, rst_ni)

endmodule

bind dgs_binner_wcb dgs_binner_wcb_props u_props (.*);
