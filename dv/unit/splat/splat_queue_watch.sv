// Watched entry of a splat fetch queue region, bound into every region in the testbench.
module dgs_splat_queue_watch #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 256
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             in_valid_i,
    input logic             in_ready_o,
    input logic [Width-1:0] in_data_i,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic [Width-1:0] out_data_o
);

  localparam int unsigned HeadDepth = 4;
  localparam int unsigned Bound = Depth + HeadDepth + 3;  // ready clocks until the watched pop

  // Entries are numbered from the last flush, and one number drawn at random is watched. It
  // must leave once, with its data, within a bounded number of ready clocks, unless a flush
  // (a termination or a job flush) drops it.
  logic push, pop;
  longint push_count_q, pop_count_q, watch_q, wait_q;
  logic armed_q;
  logic [Width-1:0] watch_data_q;

  assign push = in_valid_i && in_ready_o && !flush_i;
  assign pop  = out_valid_o && out_ready_i && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_count_q <= 0;
      pop_count_q <= 0;
      watch_q <= longint'($urandom_range(Depth + HeadDepth));
      armed_q <= 1'b0;
      wait_q <= 0;
    end else if (flush_i) begin
      push_count_q <= 0;
      pop_count_q <= 0;
      watch_q <= longint'($urandom_range(Depth + HeadDepth));
      armed_q <= 1'b0;
      wait_q <= 0;
    end else begin
      push_count_q <= push_count_q + longint'(push);
      pop_count_q  <= pop_count_q + longint'(pop);
      if (push && (push_count_q == watch_q)) begin
        armed_q <= 1'b1;
        watch_data_q <= in_data_i;
      end
      if (pop && (pop_count_q == watch_q)) begin
        armed_q <= 1'b0;
      end
      if (!armed_q) begin
        wait_q <= 0;
      end else if (out_ready_i) begin
        wait_q <= wait_q + 1;
      end
    end
  end

  watched_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pop && (pop_count_q == watch_q)) |-> (armed_q && (out_data_o == watch_data_q)))
  else $error("%m: the watched entry left with other data or was never pushed");

  no_extra_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> (pop_count_q < push_count_q))
  else $error("%m: an entry left that was not pushed");

  watched_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q <= longint'(Bound))
  else $error("%m: the watched entry did not leave within %0d ready clocks", Bound);

endmodule

bind dgs_splat_queue dgs_splat_queue_watch #(
    .Width(Width),
    .Depth(Depth)
) u_watch (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o)
);
