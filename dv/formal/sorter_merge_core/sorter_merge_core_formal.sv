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
    input logic [RunKeys-1:0][ValueW-1:0] b_next_i,
    input logic [   CntW-1:0]             a_groups_next_i,
    input logic [   CntW-1:0]             b_groups_next_i,
    input logic                           last_next_i,
    input logic                           a_tell_i,         // give A's count before its end
    input logic                           b_tell_i,
    input logic [ ValueW-1:0]             watch_i           // held from the first clock
);

  logic [ValueW-1:0] watch, watch_q;

  assign watch = watch_i;

  always_ff @(posedge clk_i) watch_q <= watch_i;

  logic [3:0] a_valid, b_valid, a_pop, b_pop;
  logic [3:0][KeyW-1:0] a_key, b_key;
  logic [CntW-1:0] a_groups, b_groups;
  logic out_valid, out_last, pair_end_unused, last_q;
  logic [3:0][KeyW-1:0] out_group;

  dgs_sorter_merge_core #(
      .MaxGroups(MaxGroups)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .a_groups_i (a_groups),
      .b_groups_i (b_groups),
      .last_i     (last_q),
      .a_valid_i  (a_valid),
      .a_key_i    (a_key),
      .a_pop_o    (a_pop),
      .b_valid_i  (b_valid),
      .b_key_i    (b_key),
      .b_pop_o    (b_pop),
      .pair_end_o (pair_end_unused),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_group_o(out_group),
      .out_last_o (out_last)
  );

  function automatic logic [KeyW-1:0] key_of(logic [ValueW-1:0] value);
    return KeyW'(value);
  endfunction

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // RUN SOURCES
  // Each pair is a sorted run A of 1 to MaxGroups groups and a sorted run B of 0 to MaxGroups,
  // key k in lane k mod 4. The next pair is offered only once every key of the current pair
  // has been merged out. A count reads MaxGroups until the solver gives it or the run's last
  // key has been handed over, as in the merge stage.
  logic [RunKeys-1:0][ValueW-1:0] a_run_q, b_run_q;
  logic [CntW-1:0] a_groups_q, b_groups_q;
  logic a_told_q, b_told_q, a_all_sent, b_all_sent;
  logic [3:0][CntW-1:0] a_sent_q, b_sent_q;
  logic [CntW:0] out_groups_q, pair_groups;
  logic pair_out;

  assign pair_groups = (CntW + 1)'(a_groups_q) + (CntW + 1)'(b_groups_q);

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assume (watch_i == watch_q);
    assume ((a_groups_q != '0) && (a_groups_q <= CntW'(MaxGroups)));
    assume (b_groups_q <= CntW'(MaxGroups));
    for (int k = 0; k < RunKeys; k++) begin
      if (k > 0) begin
        assume (a_run_q[k-1] <= a_run_q[k]);
        assume (b_run_q[k-1] <= b_run_q[k]);
      end
    end
  end

  always_comb begin
    a_all_sent = 1'b1;
    b_all_sent = 1'b1;
    for (int i = 0; i < 4; i++) begin
      a_all_sent &= (a_sent_q[i] == a_groups_q);
      b_all_sent &= (b_sent_q[i] == b_groups_q);
    end
  end

  assign a_groups = (a_told_q || a_all_sent) ? a_groups_q : CntW'(MaxGroups);
  assign b_groups = (b_told_q || b_all_sent) ? b_groups_q : CntW'(MaxGroups);

  for (genvar i = 0; i < 4; i++) begin : g_lane
    assign a_valid[i] = a_offer_i[i] && (a_sent_q[i] != a_groups_q);
    assign b_valid[i] = b_offer_i[i] && (b_sent_q[i] != b_groups_q);
    assign a_key[i]   = key_of(a_run_q[4*a_sent_q[i]+i]);
    assign b_key[i]   = key_of(b_run_q[4*b_sent_q[i]+i]);
  end

  assign pair_out = out_valid && out_ready_i && (out_groups_q + 1'b1 == pair_groups);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_sent_q <= '0;
      b_sent_q <= '0;
      out_groups_q <= '0;
      a_told_q <= 1'b0;
      b_told_q <= 1'b0;
    end else if (pair_out) begin
      a_sent_q <= '0;
      b_sent_q <= '0;
      out_groups_q <= '0;
      a_told_q <= 1'b0;
      b_told_q <= 1'b0;
    end else begin
      for (int i = 0; i < 4; i++) begin
        a_sent_q[i] <= a_sent_q[i] + CntW'(a_pop[i]);
        b_sent_q[i] <= b_sent_q[i] + CntW'(b_pop[i]);
      end
      if (out_valid && out_ready_i) out_groups_q <= out_groups_q + 1'b1;
      if (a_tell_i) a_told_q <= 1'b1;
      if (b_tell_i) b_told_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_out || !started_q) begin
      a_run_q <= a_next_i;
      b_run_q <= b_next_i;
      a_groups_q <= a_groups_next_i;
      b_groups_q <= b_groups_next_i;
      last_q <= last_next_i;
    end
  end

  // WATCHED KEY, as often out of the pair as in its two runs
  logic [CntW+2:0] watch_in, watch_out_q, watch_group;

  always_comb begin
    watch_in = '0;
    for (int k = 0; k < RunKeys; k++) begin
      if ((k < 4 * int'(a_groups_q)) && (a_run_q[k] == watch)) watch_in += 1'b1;
      if ((k < 4 * int'(b_groups_q)) && (b_run_q[k] == watch)) watch_in += 1'b1;
    end
    watch_group = '0;
    for (int j = 0; j < 4; j++) begin
      if (out_group[j] == key_of(watch)) watch_group += 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_out_q <= '0;
    end else if (pair_out) begin
      watch_out_q <= '0;
    end else if (out_valid && out_ready_i) begin
      watch_out_q <= watch_out_q + watch_group;
    end
  end

  // SORT ORDER, within a group and from one group to the next of a pair
  logic [KeyW-1:0] last_key_q;

  always_ff @(posedge clk_i) begin
    if (out_valid && out_ready_i) last_key_q <= out_group[3];
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q && out_valid) begin
      assert (out_group[0] <= out_group[1]);
      assert (out_group[1] <= out_group[2]);
      assert (out_group[2] <= out_group[3]);
      if (out_groups_q != '0) assert (last_key_q <= out_group[0]);
    end
  end

  // Keys of the pair are all merged out before the next pair is offered, and the tile mark
  // comes with the pair's last group alone
  always_comb begin
    if (rst_ni && started_q) begin
      assert (out_groups_q < pair_groups);
      if (out_valid) assert (out_last == (last_q && (out_groups_q + 1'b1 == pair_groups)));
      if (pair_out) assert (watch_out_q + watch_group == watch_in);
    end
  end

  // Reach check for the cover run, a lone run and a pair with a short second run
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      cover (pair_out && (a_groups_q == CntW'(MaxGroups)) && (b_groups_q == CntW'(MaxGroups)));
      cover (pair_out && (b_groups_q == '0) && last_q);
      cover (pair_out && (b_groups_q != '0) && (b_groups_q < a_groups_q) && !b_told_q);
    end
  end

endmodule
