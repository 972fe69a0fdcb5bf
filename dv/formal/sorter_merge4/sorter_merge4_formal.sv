module sorter_merge4_formal
  import dgs_pkg::*;
#(
    parameter int unsigned Groups = 1,
    parameter bit BufferInRam = 1'b0,
    parameter int unsigned ValueW = 2,  // low key bits drawn by the solver, the rest zero
    localparam int unsigned CntW = $clog2(Groups + 1),
    localparam int unsigned PairW = 5
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          in_valid_i,
    input logic [       3:0][ValueW-1:0] in_value_i,
    input logic                          in_last_i,
    input logic                          out_ready_i,
    input logic [ValueW-1:0]             watch_i,
    input logic [ PairW-1:0]             watch_pair_i
);

  // The merge treats no key value apart, so the largest value drawn stands for the pad key.
  // With the upper bits zero, synthesis removes them before the solver runs.
  function automatic logic [KeyW-1:0] key_of(logic [ValueW-1:0] value);
    return KeyW'(value);
  endfunction

  // WATCHED KEY AND PAIR, held from the first clock
  logic [ValueW-1:0] watch;
  logic [ PairW-1:0] watch_pair;

  assign watch = watch_i;
  assign watch_pair = watch_pair_i;

  logic in_ready, out_valid, out_last;
  logic [3:0][KeyW-1:0] in_group, out_group;

  for (genvar j = 0; j < 4; j++) begin : g_key
    assign in_group[j] = key_of(in_value_i[j]);
  end

  dgs_sorter_merge4 #(
      .Groups     (Groups),
      .BufferInRam(BufferInRam)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_group_i (in_group),
      .in_last_i  (in_last_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_group_o(out_group),
      .out_last_o (out_last)
  );

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  logic [ValueW-1:0] watch_q;
  logic [ PairW-1:0] watch_pair_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
    watch_pair_q <= watch_pair_i;
  end

  // INPUT TILES
  // Tiles of any length in groups follow each other. A run is Groups groups or ends at the
  // tile's last group, runs are sorted, and runs 2k and 2k + 1 of a tile form pair k.
  logic in_fire, in_run_end, in_pair_end, in_second_q, in_held_q;
  logic [CntW-1:0] in_pos_q;
  logic [KeyW-1:0] in_prev_q;
  logic [3:0][ValueW-1:0] in_value_q;
  logic in_last_q;
  logic [PairW-1:0] in_pairs_q;

  assign in_fire = in_valid_i && in_ready;
  assign in_run_end = in_last_i || (in_pos_q == CntW'(Groups - 1));
  assign in_pair_end = in_fire && in_run_end && (in_second_q || in_last_i);

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assume ((watch_i == watch_q) && (watch_pair_i == watch_pair_q));
    if (in_valid_i) begin
      assume (in_value_i[0] <= in_value_i[1]);
      assume (in_value_i[1] <= in_value_i[2]);
      assume (in_value_i[2] <= in_value_i[3]);
      if (in_pos_q != '0) assume (in_prev_q <= in_group[0]);
    end
    if (in_held_q) begin
      assume (in_valid_i);
      assume (in_value_i == in_value_q);
      assume (in_last_i == in_last_q);
    end
    // Input pair indexes stay clear of the watched pair's wrap
    assume (in_pairs_q != '1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_second_q <= 1'b0;
      in_pos_q <= '0;
      in_pairs_q <= '0;
      in_held_q <= 1'b0;
    end else begin
      in_held_q <= in_valid_i && !in_ready;
      if (in_fire) begin
        in_pos_q <= in_run_end ? '0 : in_pos_q + 1'b1;
        in_second_q <= in_run_end ? (!in_second_q && !in_last_i) : in_second_q;
      end
      if (in_pair_end) in_pairs_q <= in_pairs_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    in_value_q <= in_value_i;
    in_last_q  <= in_last_i;
    if (in_fire) in_prev_q <= in_group[3];
  end

  // WATCHED PAIR ON THE INPUT
  logic [CntW+1:0] in_groups_q;
  logic [CntW+3:0] in_watch_q, out_watch_q;
  logic [2:0] in_count, out_count;
  logic in_watch_last_q;

  always_comb begin
    in_count  = '0;
    out_count = '0;
    for (int j = 0; j < 4; j++) begin
      if (in_value_i[j] == watch) in_count += 1'b1;
      if (out_group[j] == key_of(watch)) out_count += 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_groups_q <= '0;
      in_watch_q <= '0;
      in_watch_last_q <= 1'b0;
    end else if (in_fire && (in_pairs_q == watch_pair)) begin
      in_groups_q <= in_groups_q + 1'b1;
      in_watch_q <= in_watch_q + (CntW + 4)'(in_count);
      in_watch_last_q <= in_last_i;
    end
  end

  // OUTPUT RUNS
  // An output run ends at 2 x Groups groups or at the tile mark, and run k must be input
  // pair k: the same length, the same count of the watched key, the tile mark on its last
  // group exactly where the pair ends its tile, and sorted throughout.
  logic out_fire, out_run_end;
  logic [ CntW+1:0] out_pos_q;
  logic [PairW-1:0] out_runs_q;
  logic [ KeyW-1:0] out_prev_q;

  assign out_fire = out_valid && out_ready_i;
  assign out_run_end = out_fire && (out_last || (out_pos_q == (CntW + 2)'(2 * Groups - 1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pos_q   <= '0;
      out_runs_q  <= '0;
      out_watch_q <= '0;
    end else if (out_fire) begin
      out_pos_q <= out_run_end ? '0 : out_pos_q + 1'b1;
      if (out_run_end) out_runs_q <= out_runs_q + 1'b1;
      if (out_runs_q == watch_pair) out_watch_q <= out_watch_q + (CntW + 4)'(out_count);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_fire) out_prev_q <= out_group[3];
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q && out_valid) begin
      assert (out_group[0] <= out_group[1]);
      assert (out_group[1] <= out_group[2]);
      assert (out_group[2] <= out_group[3]);
      if (out_pos_q != '0) assert (out_prev_q <= out_group[0]);
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      // Every output group has been input
      assert (out_runs_q <= in_pairs_q);
      if (out_fire && (out_runs_q == watch_pair)) begin
        assert (in_pairs_q != watch_pair || (out_pos_q < in_groups_q));
        if (out_run_end) begin
          assert (in_pairs_q != watch_pair);
          assert (out_pos_q + 1'b1 == in_groups_q);
          assert (out_last == in_watch_last_q);
          assert (out_watch_q + (CntW + 4)'(out_count) == in_watch_q);
        end else begin
          assert (!out_last);
        end
      end
    end
  end

  // Reach check for the cover run, two tiles out, the first of them ending in a lone run
  logic out_tiles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_tiles_q <= 1'b0;
    else if (out_fire && out_last) out_tiles_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      cover (out_fire && out_last && out_tiles_q);
      cover (out_run_end && (out_runs_q == watch_pair) && (in_groups_q == (CntW + 2)'(2 * Groups))
             && (watch_pair == PairW'(2)));
    end
  end

endmodule
