// Binary32 to binary16 conversion, round to nearest even, one register stage.
`include "dgs_assert.svh"

module dgs_fp32_to_fp16 (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  dgs_pkg::fp32_t f_i,
    output logic [15:0]    h_o
);

endmodule
