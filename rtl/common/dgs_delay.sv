// Fixed delay line of datapath flops without reset.
`include "dgs_assert.svh"

module dgs_delay #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  if (Depth == 0) begin : g_wire
    logic unused_clk;
    assign unused_clk = clk_i;
    assign q_o = d_i;
  end else begin : g_flops
    logic [Width-1:0] stage_q[Depth];

    always_ff @(posedge clk_i) begin
      stage_q[0] <= d_i;
      for (int i = 1; i < Depth; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end

    assign q_o = stage_q[Depth-1];
  end

endmodule
