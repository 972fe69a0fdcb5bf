// Binary16 to binary32 conversion, exact, combinational.
`include "dgs_assert.svh"

module dgs_fp16_to_fp32 (
    input  logic [15:0]    h_i,
    output dgs_pkg::fp32_t f_o
);

endmodule
