// Tile sorter: tile order, on-chip sort and two streaming mergers.
`include "dgs_assert.svh"

module dgs_sorter #(
    parameter int unsigned SortEntries = 4096
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  dgs_pkg::job_t job_i,
    input  logic job_start_i,
    input  logic job_flush_i,
    output logic idle_o,
    input  logic band_valid_i,
    output logic band_ready_o,
    input  dgs_pkg::band_t band_i,
    output logic release_valid_o,
    output logic release_half_o,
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
    // key streams, stream p carries tiles whose sequence tag has parity p
    output logic [1:0] key_valid_o,
    input  logic [1:0] key_ready_i,
    output dgs_pkg::key_tok_t [1:0] key_tok_o,
    input  logic term_valid_i,
    input  dgs_pkg::tile_seq_t term_seq_i,
    output logic err_spill_o,
    output logic err_listcap_o
);

endmodule
