// Signed fixed point with FracBits fraction bits to binary32, round to nearest even, one register stage.
`include "dgs_assert.svh"

module dgs_fix_to_fp32 #(
    parameter int unsigned Width = 32,
    parameter int unsigned FracBits = 16
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic signed [Width-1:0] fix_i,
    output dgs_pkg::fp32_t          f_o
);

endmodule
