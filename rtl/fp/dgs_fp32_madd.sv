// Binary32 multiply then add, each step rounded: y = (a * b) + c.
`include "dgs_assert.svh"

module dgs_fp32_madd (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  dgs_pkg::fp32_t a_i,
    input  dgs_pkg::fp32_t b_i,
    input  dgs_pkg::fp32_t c_i,
    output dgs_pkg::fp32_t y_o
);

endmodule
