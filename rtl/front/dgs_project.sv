// Projection of one Gaussian-view per clock in binary32.
`include "dgs_assert.svh"

module dgs_project (
    input  logic clk_i,
    input  logic rst_ni,
    input  dgs_pkg::job_t job_i,
    input  logic job_start_i,
    input  logic job_flush_i,
    output logic idle_o,
    input  logic geo_valid_i,
    output logic geo_ready_o,
    input  dgs_pkg::gauss_geo_t geo_i,
    output logic proj_valid_o,
    input  logic proj_ready_i,
    output dgs_pkg::proj_t proj_o,
    output logic perf_proj_o,
    output logic perf_cull_o
);

endmodule
