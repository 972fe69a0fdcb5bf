// Fixed delay line for a valid bit, reset and cleared as control state.
`include "dgs_assert.svh"

module dgs_valid_delay #(
    parameter int unsigned Depth = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clear_i,
    input  logic valid_i,
    output logic valid_o
);

  if (Depth == 0) begin : g_wire
    logic unused_inputs;
    assign unused_inputs = clk_i ^ rst_ni ^ clear_i;
    assign valid_o = valid_i;
  end else begin : g_flops
    logic [Depth-1:0] stage_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q <= '0;
      end else if (clear_i) begin
        stage_q <= '0;
      end else begin
        stage_q <= Depth'({stage_q, valid_i});
      end
    end

    assign valid_o = stage_q[Depth-1];

    // CHECKS
    `DGS_ASSERT(clear_empties, clear_i |=> !valid_o, clk_i, rst_ni)
  end

endmodule
