// Simulation copies of the combining buffer's formal properties, bound into every bank.
`include "dgs_assert.svh"

module dgs_binner_wcb_props
  import dgs_pkg::*;
#(
    parameter int unsigned KeyIdxW = 29
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    clear_i,
    input addr_t                   half_base_i,
    input logic                    in_valid_i,
    input logic                    in_ready_o,
    input logic                    err_over_o,
    input logic                    flush_all_i,
    input logic                    flush_done_o,
    input logic                    req_valid_o,
    input logic                    req_ready_i,
    input wr_req_t                 req_o,
    input logic                    beat_valid_o,
    input logic                    beat_ready_i,
    input wr_beat_t                beat_o,
    input logic                    take_key,
    input logic     [KeyIdxW-1:0]  s2_pos_q,
    input logic     [   KeyW-1:0]  s2_key_q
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

  // KEY AT EACH POSITION, as the bank placed it, compared with every strobed lane
  // The check runs in the clocked block because its map is an associative array, so a wrong lane
  // is reported one clock after its beat.
  logic [KeyW-1:0] placed_key[int unsigned];
  int unsigned burst_pos_q, beat_idx_q;
  logic lane_wrong_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_key.delete();
      lane_wrong_q <= 1'b0;
    end else if (clear_i) begin
      placed_key.delete();
      lane_wrong_q <= 1'b0;
    end else begin
      lane_wrong_q <= 1'b0;
      if (take_key) placed_key[int'(s2_pos_q)] = s2_key_q;
      if (req_valid_o && req_ready_i) begin
        burst_pos_q <= int'((req_o.addr - half_base_i) >> 3);
        beat_idx_q  <= 0;
      end else if (beat_valid_o && beat_ready_i) begin
        beat_idx_q <= beat_idx_q + 1;
        for (int j = 0; j < LineKeys; j++) begin
          int unsigned position;
          position = burst_pos_q + LineKeys * beat_idx_q + j;
          if (beat_o.strb[j*KeyBytes] && (!placed_key.exists(position) ||
                                          placed_key[position] != beat_o.data[j*KeyW+:KeyW])) begin
            lane_wrong_q <= 1'b1;
          end
        end
      end
    end
  end

  `DGS_ASSERT_NEVER(lane_not_placed_key, lane_wrong_q, clk_i, rst_ni)
  `DGS_ASSERT(key_written_once, !clear_i |-> (written_q + lanes <= kept_q), clk_i, rst_ni)
  `DGS_ASSERT(no_key_left, (flushing_q && flush_done_o && !clear_i) |-> (written_q == kept_q),
              clk_i, rst_ni)

endmodule

bind dgs_binner_wcb dgs_binner_wcb_props #(.KeyIdxW(KeyIdxW)) u_props (.*);
