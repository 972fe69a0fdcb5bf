// Spherical-harmonics color of one Gaussian-view per clock.
`include "dgs_assert.svh"

module dgs_sh #(
    parameter int unsigned ShDegreeMax = 3
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  dgs_pkg::job_t job_i,
    input  logic job_start_i,
    input  logic job_flush_i,
    output logic idle_o,
    input  logic sh_valid_i,
    output logic sh_ready_o,
    input  dgs_pkg::gauss_sh_t sh_i,
    output logic color_valid_o,
    input  logic color_ready_i,
    output dgs_pkg::color_t color_o
);

endmodule
