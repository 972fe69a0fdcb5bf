// Tile binner: record packing, coverage counts, band planning and key scatter.
`include "dgs_assert.svh"

module dgs_binner (
    input  logic clk_i,
    input  logic rst_ni,
    input  dgs_pkg::job_t job_i,
    input  logic job_start_i,
    input  logic job_flush_i,
    output logic idle_o,
    input  logic proj_valid_i,
    output logic proj_ready_o,
    input  dgs_pkg::proj_t proj_i,
    input  logic color_valid_i,
    output logic color_ready_o,
    input  dgs_pkg::color_t color_i,
    // memory port client, reads
    output logic mem_rd_req_valid_o,
    input  logic mem_rd_req_ready_i,
    output dgs_pkg::rd_req_t mem_rd_req_o,
    input  logic mem_rd_valid_i,
    output logic mem_rd_ready_o,
    input  dgs_pkg::rd_beat_t mem_rd_beat_i,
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
    // band hand-off
    output logic band_valid_o,
    input  logic band_ready_i,
    output dgs_pkg::band_t band_o,
    input  logic release_valid_i,
    input  logic release_half_i,
    // errors and counters
    input  logic mem_err_seen_i,
    output logic err_keybuf_o,
    output logic err_internal_o,
    output logic perf_pass1_o,
    output logic [3:0] perf_keys_o,
    output logic perf_band_o
);

endmodule
