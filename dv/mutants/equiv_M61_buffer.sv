// Run buffer cut out of the M61 equivalence proof, its outputs left undriven.
module dgs_sorter_run_buffer
  import dgs_pkg::*;
#(
    parameter int unsigned Groups = 1,
    parameter bit InRam = 1'b0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  logic [3:0][KeyW-1:0] in_group_i,
    output logic [3:0]           out_valid_o,
    input  logic [3:0]           out_pop_i,
    output logic [3:0][KeyW-1:0] out_key_o
);

  // The proof script makes undriven nets free in every clock before any optimization
  logic                 ready;
  logic [3:0]           valid;
  logic [3:0][KeyW-1:0] key;

  assign in_ready_o  = ready;
  assign out_valid_o = valid;
  assign out_key_o   = key;

endmodule
