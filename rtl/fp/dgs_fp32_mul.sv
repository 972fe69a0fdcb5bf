// Binary32 multiplier in two stages, round to nearest even, subnormals flushed.
`include "dgs_assert.svh"

module dgs_fp32_mul (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  dgs_pkg::fp32_t a_i,
    input  dgs_pkg::fp32_t b_i,
    output dgs_pkg::fp32_t y_o
);

endmodule
