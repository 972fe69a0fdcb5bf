// Two-input merge node of the streaming merger, one key per clock.
`include "dgs_assert.svh"

module dgs_sorter_merge_node
  import dgs_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            clear_i,
    input  logic            enable_i,
    input  logic            a_valid_i,
    input  logic [KeyW-1:0] a_key_i,
    output logic            a_pop_o,
    input  logic            b_valid_i,
    input  logic [KeyW-1:0] b_key_i,
    output logic            b_pop_o,
    output logic            out_valid_o,
    input  logic            out_pop_i,
    output logic [KeyW-1:0] out_key_o
);

  logic space, fire, take_a;
  logic [1:0] count_unused;

  assign take_a = (a_key_i <= b_key_i);
  assign fire = enable_i && a_valid_i && b_valid_i && space;
  assign a_pop_o = fire && take_a;
  assign b_pop_o = fire && !take_a;

  dgs_fifo #(
      .Width(KeyW),
      .Depth(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (fire),
      .in_ready_o (space),
      .in_data_i  (take_a ? a_key_i : b_key_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_pop_i),
      .out_data_o (out_key_o),
      .count_o    (count_unused)
  );

  `DGS_ASSERT_NEVER(pop_empty_input, (a_pop_o && !a_valid_i) || (b_pop_o && !b_valid_i), clk_i,
                    rst_ni)

endmodule
