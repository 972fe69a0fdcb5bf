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

`ifdef SYNTHESIS
  assign rst_no = release_q;
`else
  // A reset input that is low from the first instant, such as the output of
  // the block's synchronizer when its own start value is low, gives the
  // register no falling edge in a two-state simulation, which then keeps its
  // random start value until the first clock, while the clear of the cell
  // holds it low at once. The simulation model masks the output with the
  // input, as the cell's clear does; synthesis takes the register alone.
  assign rst_no = release_q && rst_ni;
`endif

  `DGS_ASSERT_KNOWN(output_known, rst_no, clk_i, rst_ni)

endmodule
