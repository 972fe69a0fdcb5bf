// Splat fetch: record cache, miss tracking and the ping-pong splat queue.
`include "dgs_assert.svh"

module dgs_splat_fetch (
    input  logic clk_i,
    input  logic rst_ni,
    input  dgs_pkg::job_t job_i,
    input  logic job_start_i,
    input  logic job_flush_i,
    output logic idle_o,
    input  logic [1:0] key_valid_i,
    output logic [1:0] key_ready_o,
    input  dgs_pkg::key_tok_t [1:0] key_tok_i,
    // memory port client, reads
    output logic mem_rd_req_valid_o,
    input  logic mem_rd_req_ready_i,
    output dgs_pkg::rd_req_t mem_rd_req_o,
    input  logic mem_rd_valid_i,
    output logic mem_rd_ready_o,
    input  dgs_pkg::rd_beat_t mem_rd_beat_i,
    // ping-pong splat queue, half p holds tiles whose sequence tag has parity p
    output logic [1:0] splat_valid_o,
    input  logic [1:0] splat_ready_i,
    output dgs_pkg::splat_tok_t [1:0] splat_tok_o,
    input  logic term_valid_i,
    input  dgs_pkg::tile_seq_t term_seq_i,
    output logic perf_gather_o
);

endmodule
