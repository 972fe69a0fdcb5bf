// Reset release register of a distribution tree: asynchronous assertion, release one clock later.
`include "dgs_assert.svh"

module dgs_rst_stage (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
    end else begin
      release_q <= 1'b1;
    end
  end

  assign rst_no = release_q;

  `DGS_ASSERT_KNOWN(output_known, rst_no, clk_i, rst_ni)

endmodule
