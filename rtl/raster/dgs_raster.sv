// Setup and blend array.
`include "dgs_assert.svh"

module dgs_raster #(
    parameter int unsigned Lanes = 256
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  dgs_pkg::job_t job_i,
    input  logic job_start_i,
    input  logic job_flush_i,
    output logic idle_o,
    input  logic [1:0] splat_valid_i,
    output logic [1:0] splat_ready_o,
    input  dgs_pkg::splat_tok_t [1:0] splat_tok_i,
    output logic term_valid_o,
    output dgs_pkg::tile_seq_t term_seq_o,
    output logic pix_valid_o,
    input  logic pix_ready_i,
    output dgs_pkg::pix_row_t pix_o,
    output logic perf_work_o,
    output logic perf_accept_o,
    output logic perf_pair_o,
    output logic perf_term_o
);

endmodule
