module sorter_merge_node_formal
  import dgs_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            clear_i,
    input logic            enable_i,
    input logic            a_offer_i,
    input logic            b_offer_i,
    input logic [KeyW-1:0] a_next_i,
    input logic [KeyW-1:0] b_next_i,
    input logic            out_pop_i
);

  localparam int unsigned CountW = 4;

  // Registers without reset or next value start anywhere and hold, as solver constants
  logic [KeyW-1:0] watched;

  always_ff @(posedge clk_i) watched <= watched;

  logic a_valid, b_valid, a_pop, b_pop, out_valid, out_pop;
  logic [KeyW-1:0] a_key_q, b_key_q, out_key;

  dgs_sorter_merge_node dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .enable_i   (enable_i),
      .a_valid_i  (a_valid),
      .a_key_i    (a_key_q),
      .a_pop_o    (a_pop),
      .b_valid_i  (b_valid),
      .b_key_i    (b_key_q),
      .b_pop_o    (b_pop),
      .out_valid_o(out_valid),
      .out_pop_i  (out_pop),
      .out_key_o  (out_key)
  );

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // SORTED INPUT STREAMS, a key holds until popped and the next one is not smaller
  logic a_held_q, b_held_q;

  assign a_valid = a_offer_i || a_held_q;
  assign b_valid = b_offer_i || b_held_q;
  assign out_pop = out_pop_i && out_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_held_q <= 1'b0;
      b_held_q <= 1'b0;
    end else begin
      a_held_q <= a_valid && !a_pop && !clear_i;
      b_held_q <= b_valid && !b_pop && !clear_i;
    end
  end

  // A clear starts a new tile, whose streams may start anywhere
  logic fresh_q;

  always_ff @(posedge clk_i) begin
    if (a_pop || clear_i || !started_q) a_key_q <= a_next_i;
    if (b_pop || clear_i || !started_q) b_key_q <= b_next_i;
  end

  always_comb begin
    if (started_q && a_pop && !clear_i) assume (a_next_i >= a_key_q);
    if (started_q && b_pop && !clear_i) assume (b_next_i >= b_key_q);
  end

  // OUTPUT ORDER AND WATCHED KEY COUNTS
  logic [KeyW-1:0] last_q;
  logic have_last_q;
  logic [CountW-1:0] in_count_q, out_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_last_q <= 1'b0;
      in_count_q  <= '0;
      out_count_q <= '0;
    end else if (clear_i) begin
      have_last_q <= 1'b0;
      in_count_q  <= '0;
      out_count_q <= '0;
    end else begin
      if (out_pop) have_last_q <= 1'b1;
      in_count_q <= in_count_q + CountW'(a_pop && (a_key_q == watched)) +
          CountW'(b_pop && (b_key_q == watched));
      out_count_q <= out_count_q + CountW'(out_pop && (out_key == watched));
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_pop) last_q <= out_key;
  end

  // FIFO CONTENTS, for the induction
  logic [1:0] held;
  logic [KeyW-1:0] head, second, tail, newest;
  logic [CountW-1:0] watched_held;

  assign held = dut.u_out.count_q;
  assign head = dut.u_out.mem_q[dut.u_out.rd_ptr_q];
  assign second = dut.u_out.mem_q[~dut.u_out.rd_ptr_q];
  assign tail = (held == 2'd2) ? second : head;
  assign newest = (held != '0) ? tail : last_q;
  assign watched_held = CountW'((held != '0) && (head == watched)) +
      CountW'((held == 2'd2) && (second == watched));

  always_comb begin
    if (rst_ni && started_q) begin
      assert (held <= 2'd2);
      assert (dut.u_out.wr_ptr_q == (dut.u_out.rd_ptr_q ^ held[0]));
      if (held == 2'd2) assert (head <= second);
      if (have_last_q && (held != '0)) assert (last_q <= head);
      if (have_last_q || (held != '0)) begin
        assert (newest <= a_key_q);
        assert (newest <= b_key_q);
      end
      assert (in_count_q == out_count_q + watched_held);
    end
  end

  // Every key taken leaves in order, once
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q && out_pop && have_last_q && !clear_i) begin
      assert (last_q <= out_key);
    end
  end

endmodule
