// Binary32 compare, combinational; unordered when either operand is NaN.
`include "dgs_assert.svh"

module dgs_fp32_cmp (
    input  dgs_pkg::fp32_t a_i,
    input  dgs_pkg::fp32_t b_i,
    output logic          lt_o,
    output logic          eq_o,
    output logic          unordered_o
);

endmodule
