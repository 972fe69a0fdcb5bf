// Scene record reader and unpacker, one record per clock, issued once per view.
`include "dgs_assert.svh"

module dgs_fetch (
    input  logic clk_i,
    input  logic rst_ni,
    input  dgs_pkg::job_t job_i,
    input  logic job_start_i,
    input  logic job_flush_i,
    output logic idle_o,
    // memory port client, reads
    output logic mem_rd_req_valid_o,
    input  logic mem_rd_req_ready_i,
    output dgs_pkg::rd_req_t mem_rd_req_o,
    input  logic mem_rd_valid_i,
    output logic mem_rd_ready_o,
    input  dgs_pkg::rd_beat_t mem_rd_beat_i,
    // unpacked Gaussian-views
    output logic geo_valid_o,
    input  logic geo_ready_i,
    output dgs_pkg::gauss_geo_t geo_o,
    output logic sh_valid_o,
    input  logic sh_ready_i,
    output dgs_pkg::gauss_sh_t sh_o,
    output logic perf_nonfinite_o
);

endmodule
