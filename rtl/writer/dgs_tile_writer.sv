// Tile writer: background compositing, format conversion and row bursts.
`include "dgs_assert.svh"

module dgs_tile_writer (
    input  logic clk_i,
    input  logic rst_ni,
    input  dgs_pkg::job_t job_i,
    input  logic job_start_i,
    input  logic job_flush_i,
    output logic idle_o,
    input  logic pix_valid_i,
    output logic pix_ready_o,
    input  dgs_pkg::pix_row_t pix_i,
    // memory port client, writes
    output logic mem_wr_req_valid_o,
    input  logic mem_wr_req_ready_i,
    output dgs_pkg::wr_req_t mem_wr_req_o,
    output logic mem_wr_valid_o,
    input  logic mem_wr_ready_i,
    output dgs_pkg::wr_beat_t mem_wr_beat_o,
    input  logic mem_wr_resp_valid_i,
    input  logic mem_wr_resp_err_i,
    input  logic [dgs_pkg::WrOutstandingW-1:0] mem_wr_outstanding_i,
    output logic job_done_o,
    output logic perf_tile_o
);

endmodule
