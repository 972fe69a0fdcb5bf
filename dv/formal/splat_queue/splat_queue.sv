// Proof harness of one queue region of splat fetch, with watched entries marked by their data.
module splat_queue_harness (
    input logic       clk,
    input logic       in_valid,
    input logic [1:0] in_data,
    input logic       out_ready,
    input logic       flush
);

  localparam int unsigned Depth = 4;
  localparam int unsigned HeadDepth = 4;
  localparam int unsigned Bound = Depth + HeadDepth + 3;  // ready clocks until a watched pop
  localparam int unsigned WaitW = 4;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic in_ready, out_valid;
  logic [1:0] out_data;

  dgs_splat_queue #(
      .Width(2),
      .Depth(Depth)
  ) u_queue (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  // WATCHED ENTRIES
  // Data 1 and 2 mark the first and the second watched entry, and every other entry carries 0.
  // A flush stands for a termination or a job flush and may drop them.
  logic push, pop;
  logic [2:1] pushed_q, pending_q;
  logic [2:1][WaitW-1:0] wait_q;

  assign push = in_valid && in_ready && !flush;
  assign pop  = out_valid && out_ready && !flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_q <= '0;
      pending_q <= '0;
      wait_q <= '0;
    end else begin
      for (int m = 1; m <= 2; m++) begin
        if (push && (in_data == 2'(m))) begin
          pushed_q[m]  <= 1'b1;
          pending_q[m] <= 1'b1;
        end
        if (pop && (out_data == 2'(m))) begin
          pending_q[m] <= 1'b0;
        end
        if (flush) begin
          pending_q[m] <= 1'b0;
        end
        if (!pending_q[m] || flush) begin
          wait_q[m] <= '0;
        end else if (out_ready && (wait_q[m] != '1)) begin
          wait_q[m] <= wait_q[m] + 1'b1;
        end
      end
    end
  end

  // ENVIRONMENT, as splat fetch drives a region
  always_comb begin
    if (rst_n) begin
      assume (!(in_valid && !in_ready));
      assume (!(flush && out_ready));
      assume (in_data != 2'd3);
      assume (!(in_valid && (in_data == 2'd1) && pushed_q[1]));
      assume (!(in_valid && (in_data == 2'd2) && (pushed_q[2] || !pushed_q[1])));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // a watched entry leaves only while it is pending, so never twice and never after a flush
      assert (!(pop && (out_data == 2'd1) && !pending_q[1]));
      assert (!(pop && (out_data == 2'd2) && !pending_q[2]));
      // in order
      assert (!(pop && (out_data == 2'd2) && pending_q[1]));
      // and it does leave, within a bounded number of ready clocks
      assert (wait_q[1] <= WaitW'(Bound));
      assert (wait_q[2] <= WaitW'(Bound));
    end
  end

endmodule
