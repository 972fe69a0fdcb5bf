// Pipelined reciprocal of a custom float, one quotient bit per stage.
`include "dgs_assert.svh"

module dgs_binner_recip
  import dgs_binner_pkg::*;
(
    input  logic clk_i,
    input  logic en_i,
    input  cf_t  a_i,
    output cf_t  y_o
);

  localparam int unsigned Stages = MantW + 1;
  localparam int unsigned RemW = MantW + 2;

  // STAGE STATE
  logic [RemW-1:0] rem_q[Stages+1];
  logic [MantW:0] quot_q[Stages+1];
  logic [MantW-1:0] div_q[Stages+1];
  cf_t head_q[Stages+1];

  assign rem_q[0]  = RemW'(1) << (MantW - 1);
  assign quot_q[0] = '0;
  assign div_q[0]  = a_i.mant;
  assign head_q[0] = a_i;

  // Numerator 2^(2*MantW-1) over a mantissa in [2^(MantW-1), 2^MantW)
  for (genvar s = 0; s < Stages; s++) begin : g_stage
    logic [RemW-1:0] trial;
    logic take;
    assign trial = (s == 0) ? rem_q[s] : {rem_q[s][RemW-2:0], 1'b0};
    assign take  = (trial >= RemW'(div_q[s]));
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        rem_q[s+1]  <= take ? trial - RemW'(div_q[s]) : trial;
        quot_q[s+1] <= {quot_q[s][MantW-1:0], take};
        div_q[s+1]  <= div_q[s];
        head_q[s+1] <= head_q[s];
      end
    end
  end

  // NORMALIZE
  always_comb begin
    y_o.zero = 1'b0;
    y_o.sign = head_q[Stages].sign;
    if (quot_q[Stages][MantW]) begin
      y_o.exp  = -head_q[Stages].exp;
      y_o.mant = quot_q[Stages][MantW:1];
    end else begin
      y_o.exp  = -head_q[Stages].exp - 1'b1;
      y_o.mant = quot_q[Stages][MantW-1:0];
    end
    if (head_q[Stages].zero) begin
      y_o.exp  = ExpW'(ExpHuge);
      y_o.mant = {1'b1, {(MantW - 1) {1'b0}}};
    end
  end

endmodule
