// Binary32 to signed fixed point with FracBits fraction bits, saturating, one register stage.
`include "dgs_assert.svh"

module dgs_fp32_to_fix #(
    parameter int unsigned Width = 32,
    parameter int unsigned FracBits = 16
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  dgs_pkg::fp32_t          f_i,
    output logic signed [Width-1:0] fix_o
);

endmodule
