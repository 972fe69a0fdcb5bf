// Pipelined square root of a non-negative custom float, one root bit per stage.
`include "dgs_assert.svh"

module dgs_binner_sqrt
  import dgs_binner_pkg::*;
(
    input  logic clk_i,
    input  logic en_i,
    input  cf_t  a_i,
    output cf_t  y_o
);

  localparam int unsigned Stages = MantW;
  localparam int unsigned RadW = 2 * MantW;
  localparam int unsigned RemW = MantW + 4;

  // STAGE STATE
  logic [RadW-1:0] rad_q[Stages+1];
  logic [RemW-1:0] rem_q[Stages+1];
  logic [MantW-1:0] root_q[Stages+1];
  logic signed [ExpW-1:0] exp_q[Stages+1];
  logic zero_q[Stages+1];

  // An odd exponent moves one bit into the radicand
  assign rad_q[0] = a_i.exp[0] ? {a_i.mant, {MantW{1'b0}}} : {1'b0, a_i.mant, {(MantW - 1) {1'b0}}};
  assign exp_q[0] = a_i.exp >>> 1;
  assign rem_q[0] = '0;
  assign root_q[0] = '0;
  assign zero_q[0] = a_i.zero || a_i.sign;

  for (genvar s = 0; s < Stages; s++) begin : g_stage
    logic [RemW-1:0] trial;
    logic [RemW-1:0] test;
    logic take;
    assign trial = {rem_q[s][RemW-3:0], rad_q[s][RadW-1-:2]};
    assign test  = RemW'({root_q[s], 2'b01});
    assign take  = (trial >= test);
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        rad_q[s+1]  <= {rad_q[s][RadW-3:0], 2'b00};
        rem_q[s+1]  <= take ? trial - test : trial;
        root_q[s+1] <= {root_q[s][MantW-2:0], take};
        exp_q[s+1]  <= exp_q[s];
        zero_q[s+1] <= zero_q[s];
      end
    end
  end

  assign y_o.zero = zero_q[Stages];
  assign y_o.sign = 1'b0;
  assign y_o.exp  = exp_q[Stages];
  assign y_o.mant = root_q[Stages];

endmodule
