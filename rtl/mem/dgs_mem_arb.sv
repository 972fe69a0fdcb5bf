// Weighted round-robin grant among the memory clients.
`include "dgs_assert.svh"

module dgs_mem_arb #(
    parameter int unsigned Clients = dgs_pkg::NumClients,
    parameter int unsigned WeightW = dgs_pkg::WeightW,
    localparam int unsigned IdxW = (Clients > 1) ? $clog2(Clients) : 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [Clients-1:0]              req_i,
    input  logic [Clients-1:0][WeightW-1:0] weight_i,
    output logic [Clients-1:0]              grant_o,
    output logic [   IdxW-1:0]              grant_idx_o,
    output logic                            valid_o
);

  logic [IdxW-1:0] current_d, current_q;
  logic [WeightW-1:0] used_d, used_q;
  logic [WeightW-1:0] current_weight;
  logic stay;
  logic found;
  logic [IdxW-1:0] next_idx;

  // One-hot selects, so that no index runs past the client count
  logic [WeightW-1:0] weight_raw;
  logic current_req;

  always_comb begin
    weight_raw  = '0;
    current_req = 1'b0;
    for (int unsigned c = 0; c < Clients; c++) begin
      if (current_q == IdxW'(c)) begin
        weight_raw  = weight_i[c];
        current_req = req_i[c];
      end
    end
  end

  // A weight of zero gives one grant per turn
  assign current_weight = (weight_raw == '0) ? WeightW'(1) : weight_raw;
  assign stay = current_req && (used_q < current_weight);

  // NEXT REQUESTER AFTER THE CURRENT ONE
  always_comb begin
    found = 1'b0;
    next_idx = current_q;
    for (int unsigned k = 1; k <= Clients; k++) begin
      int unsigned candidate;
      candidate = int'(current_q) + k;
      if (candidate >= Clients) begin
        candidate = candidate - Clients;
      end
      for (int unsigned c = 0; c < Clients; c++) begin
        if (!found && (candidate == c) && req_i[c]) begin
          found = 1'b1;
          next_idx = IdxW'(c);
        end
      end
    end
  end

  // GRANT
  always_comb begin
    current_d = current_q;
    used_d = used_q;
    grant_idx_o = current_q;
    valid_o = 1'b0;
    if (stay) begin
      valid_o = 1'b1;
      used_d  = used_q + 1'b1;
    end else if (found) begin
      valid_o = 1'b1;
      grant_idx_o = next_idx;
      current_d = next_idx;
      used_d = WeightW'(1);
    end
  end

  always_comb begin
    grant_o = '0;
    grant_o[grant_idx_o] = valid_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
      used_q <= '0;
    end else begin
      current_q <= current_d;
      used_q <= used_d;
    end
  end

  `DGS_ASSERT(grant_onehot, $onehot0(grant_o), clk_i, rst_ni)
  `DGS_ASSERT(grant_requested, (grant_o & ~req_i) == '0, clk_i, rst_ni)
  `DGS_ASSERT(grant_when_requested, (req_i != '0) |-> valid_o, clk_i, rst_ni)
  `DGS_ASSERT(current_in_range, int'(current_q) < Clients, clk_i, rst_ni)

endmodule
