// Binary32 square root by table and Newton step.
`include "dgs_assert.svh"

module dgs_fp32_sqrt (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  dgs_pkg::fp32_t a_i,
    output dgs_pkg::fp32_t y_o
);

endmodule
