module sorter_merge_core_formal
  import dgs_pkg::*;
#(
    parameter int unsigned MaxGroups = 2,
    parameter int unsigned ValueW = 2,  // low key bits drawn by the solver, the rest zero
    localparam int unsigned CntW = $clog2(MaxGroups + 1),
    localparam int unsigned RunKeys = 4 * MaxGroups
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic [        3:0]             a_offer_i,
    input logic [        3:0]             b_offer_i,
    input logic                           out_ready_i,
    input logic [RunKeys-1:0][ValueW-1:0] a_next_i,
    input logic [RunKeys-1:0][ValueW-1:0] b_next_i
);

  // Registers without reset or next value start anywhere and hold, as solver constants
  logic [CntW-1:0] groups;

  always_ff @(posedge clk_i) groups <= groups;

  logic [3:0] a_valid, b_valid, a_pop, b_pop;
  logic [3:0][KeyW-1:0] a_key, b_key;
  logic out_valid;
  logic [3:0][KeyW-1:0] out_group;

  dgs_sorter_merge_core #(
      .MaxGroups(MaxGroups)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .groups_i   (groups),
      .a_valid_i  (a_valid),
      .a_key_i    (a_key),
      .a_pop_o    (a_pop),
      .b_valid_i  (b_valid),
      .b_key_i    (b_key),
      .b_pop_o    (b_pop),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_group_o(out_group)
  );

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // RUN SOURCES
  // Each pair is two sorted runs of 4 x groups keys, key k in lane k mod 4. The next pair is
  // offered only once every key of the current pair has been merged out.
  logic [RunKeys-1:0][ValueW-1:0] a_run_q, b_run_q;
  logic [3:0][CntW-1:0] a_sent_q, b_sent_q;
  logic [CntW:0] out_groups_q;
  logic pair_out;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume ((groups != '0) && (groups <= CntW'(MaxGroups)));
    for (int k = 0; k < RunKeys; k++) begin
      if (k > 0) begin
        assume (a_run_q[k-1] <= a_run_q[k]);
        assume (b_run_q[k-1] <= b_run_q[k]);
      end
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_lane
    assign a_valid[i] = a_offer_i[i] && (a_sent_q[i] != groups);
    assign b_valid[i] = b_offer_i[i] && (b_sent_q[i] != groups);
    assign a_key[i]   = KeyW'(a_run_q[4*a_sent_q[i]+i]);
    assign b_key[i]   = KeyW'(b_run_q[4*b_sent_q[i]+i]);
  end

  assign pair_out = out_valid && out_ready_i && (out_groups_q + 1'b1 == (CntW + 1)'(2 * groups));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_sent_q <= '0;
      b_sent_q <= '0;
      out_groups_q <= '0;
    end else if (pair_out) begin
      a_sent_q <= '0;
      b_sent_q <= '0;
      out_groups_q <= '0;
    end else begin
      for (int i = 0; i < 4; i++) begin
        a_sent_q[i] <= a_sent_q[i] + CntW'(a_pop[i]);
        b_sent_q[i] <= b_sent_q[i] + CntW'(b_pop[i]);
      end
      if (out_valid && out_ready_i) out_groups_q <= out_groups_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_out || !started_q) begin
      a_run_q <= a_next_i;
      b_run_q <= b_next_i;
    end
  end

  // SORT ORDER, within a group and from one group to the next of a pair
  logic [KeyW-1:0] last_q;

  always_ff @(posedge clk_i) begin
    if (out_valid && out_ready_i) last_q <= out_group[3];
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q && out_valid) begin
      assert (out_group[0] <= out_group[1]);
      assert (out_group[1] <= out_group[2]);
      assert (out_group[2] <= out_group[3]);
      if (out_groups_q != '0) assert (last_q <= out_group[0]);
    end
  end

  // Keys of the pair are all merged out before the next pair is offered
  always_comb begin
    if (rst_ni && started_q) begin
      assert (out_groups_q <= (CntW + 1)'(2 * groups));
    end
  end

  // Reach check for the cover run, a pair of the largest runs merged out
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) cover (pair_out && (groups == CntW'(MaxGroups)));
  end

endmodule
