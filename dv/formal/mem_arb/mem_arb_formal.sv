module mem_arb_formal
  import dgs_pkg::*;
#(
    parameter int unsigned WeightBits = 2
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [NumClients-1:0] req_i
);

  localparam int unsigned IdxW = $clog2(NumClients);
  localparam int unsigned WaitW = 8;

  // Registers without reset or next value start anywhere and hold, as solver constants
  logic [NumClients-1:0][WeightBits-1:0] weight;
  logic [IdxW-1:0] watched;

  always_ff @(posedge clk_i) begin
    weight  <= weight;
    watched <= watched;
  end

  logic [NumClients-1:0] grant;
  logic [IdxW-1:0] grant_idx;
  logic grant_valid;

  dgs_mem_arb #(
      .Clients(NumClients),
      .WeightW(WeightBits)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .weight_i   (weight),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (grant_valid)
  );

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (watched < IdxW'(NumClients));
  end

  // WAIT BOUND, grants to the others while the watched client is eligible
  logic [WaitW-1:0] bound, waited_q;

  always_comb begin
    bound = '0;
    for (int c = 0; c < NumClients; c++) begin
      if (IdxW'(c) != watched) begin
        bound += (weight[c] == '0) ? WaitW'(1) : WaitW'(weight[c]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else if (!req_i[watched] || grant[watched]) begin
      waited_q <= '0;
    end else begin
      waited_q <= waited_q + 1'b1;
    end
  end

  // Grants still owed to others before the watched client's turn
  logic [WaitW-1:0] owed, current_weight;
  logic between;

  always_comb begin
    current_weight = (weight[dut.current_q] == '0) ? WaitW'(1) : WaitW'(weight[dut.current_q]);
    owed = current_weight - WaitW'(dut.used_q);
    between = 1'b1;
    for (int k = 1; k < NumClients; k++) begin
      logic [IdxW:0] c;
      c = {1'b0, dut.current_q} + (IdxW + 1)'(k);
      if (c >= (IdxW + 1)'(NumClients)) c -= (IdxW + 1)'(NumClients);
      if (c[IdxW-1:0] == watched) between = 1'b0;
      if (between) owed += (weight[c[IdxW-1:0]] == '0) ? WaitW'(1) : WaitW'(weight[c[IdxW-1:0]]);
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      assert (waited_q <= bound);
      assert (WaitW'(dut.used_q) <= current_weight);
      if (dut.current_q == watched)
        assert (waited_q == '0);
        else assert (waited_q + owed <= bound);
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~req_i) == '0);
      assert ((req_i == '0) || grant_valid);
      assert (grant_valid == (grant != '0));
      assert (!grant_valid || (grant == (NumClients'(1) << grant_idx)));
      assert (dut.current_q < IdxW'(NumClients));
    end
  end

endmodule
