// Shift register with a common advance enable and a reset valid bit per stage.
`include "dgs_assert.svh"

module dgs_binner_delay #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             valid_i,
    input  logic [Width-1:0] d_i,
    output logic             valid_o,
    output logic [Width-1:0] q_o
);

  logic [Width-1:0] stage_q [Depth];
  logic [Depth-1:0] valid_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      stage_q[0] <= d_i;
      for (int i = 1; i < Depth; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= Depth'({valid_q, valid_i});
    end
  end

  assign q_o = stage_q[Depth-1];
  assign valid_o = valid_q[Depth-1];

endmodule
