// Reset synchronizer wrapper: asynchronous assertion, two-flop release.
`include "dgs_assert.svh"

module dgs_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  `DGS_ASSERT_KNOWN(output_known, rst_no, clk_i, rst_ni)

endmodule
