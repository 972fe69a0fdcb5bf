// Simulation copies of the memory port's formal properties, bound into the arbiter, the read side and the shares.
`include "dgs_assert.svh"

module dgs_mem_arb_props #(
    parameter  int unsigned Clients = dgs_pkg::NumClients,
    parameter  int unsigned WeightW = dgs_pkg::WeightW,
    localparam int unsigned IdxW    = (Clients > 1) ? $clog2(Clients) : 1
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [Clients-1:0]              req_i,
    input logic [Clients-1:0][WeightW-1:0] weight_i,
    input logic [Clients-1:0]              grant_o
);

  localparam int unsigned WaitW = WeightW + IdxW + 1;

  // Grants to the others while a client stays eligible, restarted when the weights change
  logic [Clients-1:0][WaitW-1:0] waited_q;
  logic [Clients-1:0][WaitW-1:0] bound;
  logic [Clients-1:0][WeightW-1:0] weight_q;
  logic weight_changed;

  assign weight_changed = (weight_i != weight_q);

  always_comb begin
    for (int c = 0; c < Clients; c++) begin
      bound[c] = '0;
      for (int k = 0; k < Clients; k++) begin
        if (k != c) bound[c] += (weight_i[k] == '0) ? WaitW'(1) : WaitW'(weight_i[k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
      weight_q <= '0;
    end else begin
      weight_q <= weight_i;
      for (int c = 0; c < Clients; c++) begin
        if (!req_i[c] || grant_o[c] || weight_changed) waited_q[c] <= '0;
        else waited_q[c] <= waited_q[c] + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < Clients; c++) begin : g_client
    `DGS_ASSERT(wait_bounded, !weight_changed |-> (waited_q[c] <= bound[c]), clk_i, rst_ni)
  end

endmodule

module dgs_mem_rob_props #(
    parameter  int unsigned Beats = 160,
    localparam int unsigned SlotW = $clog2(Beats),
    localparam int unsigned FreeW = $clog2(Beats + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             reserve_i,
    input logic [      4:0] reserve_beats_i,
    input logic [SlotW-1:0] alloc_q,
    input logic [FreeW-1:0] free_q,
    input logic             drain,
    input logic [SlotW-1:0] head_q,
    input logic [Beats-1:0] filled_q
);

  // Slots from reservation until their beat leaves the RAM
  logic [Beats-1:0] reserved_q;
  logic overlap;

  always_comb begin
    overlap = 1'b0;
    for (int k = 0; k < 16; k++) begin
      if ((k < int'(reserve_beats_i)) && reserved_q[(int'(alloc_q)+k)%Beats]) overlap = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      if (drain) reserved_q[head_q] <= 1'b0;
      if (reserve_i) begin
        for (int k = 0; k < 16; k++) begin
          if (k < int'(reserve_beats_i)) reserved_q[(int'(alloc_q)+k)%Beats] <= 1'b1;
        end
      end
    end
  end

  `DGS_ASSERT_NEVER(reserve_over_held, reserve_i && overlap, clk_i, rst_ni)
  `DGS_ASSERT(drain_reserved, drain |-> (reserved_q[head_q] && filled_q[head_q]), clk_i, rst_ni)
  `DGS_ASSERT(free_matches, (int'(free_q) + $countones(reserved_q)) == Beats, clk_i, rst_ni)

endmodule

module dgs_mem_rd_props
  import dgs_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      m_axi_arvalid_o,
    input logic                      m_axi_arready_i,
    input logic     [    AxiIdW-1:0] m_axi_arid_o,
    input logic                      m_axi_rvalid_i,
    input logic                      m_axi_rready_o,
    input logic     [    AxiIdW-1:0] m_axi_rid_i,
    input logic                      m_axi_rlast_i,
    input logic     [NumClients-1:0] rd_req_ready_o,
    input rd_req_t  [NumClients-1:0] rd_req_i,
    input logic     [NumClients-1:0] rd_valid_o,
    input logic     [NumClients-1:0] rd_ready_i,
    input rd_beat_t [NumClients-1:0] rd_beat_o
);

  localparam int unsigned IdCount = 1 << AxiIdW;
  localparam int unsigned SeqW = 9;  // above the 256 single-beat requests a share can hold
  localparam int unsigned LenW = 4;

  // IDs between their AR and the last R beat
  logic [IdCount-1:0] flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      if (m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i) flight_q[m_axi_rid_i] <= 1'b0;
      if (m_axi_arvalid_o && m_axi_arready_i) flight_q[m_axi_arid_o] <= 1'b1;
    end
  end

  `DGS_ASSERT_NEVER(id_reused, m_axi_arvalid_o && m_axi_arready_i && flight_q[m_axi_arid_o], clk_i,
                    rst_ni)

  // Burst lengths per client in grant order, checked against the beats returned
  for (genvar c = 0; c < NumClients; c++) begin : g_client
    logic [(1<<SeqW)-1:0][LenW-1:0] len_q;
    logic [SeqW-1:0] granted_q, returned_q;
    logic [LenW-1:0] beat_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        granted_q  <= '0;
        returned_q <= '0;
        beat_q     <= '0;
      end else begin
        if (rd_req_ready_o[c]) granted_q <= granted_q + 1'b1;
        if (rd_valid_o[c] && rd_ready_i[c]) begin
          beat_q <= rd_beat_o[c].last ? '0 : beat_q + 1'b1;
          if (rd_beat_o[c].last) returned_q <= returned_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_req_ready_o[c]) len_q[granted_q] <= LenW'(rd_req_i[c].len);
    end

    `DGS_ASSERT(beat_granted, rd_valid_o[c] |-> (returned_q != granted_q), clk_i, rst_ni)
    `DGS_ASSERT(bursts_in_order,
                rd_valid_o[c] |-> (rd_beat_o[c].last == (beat_q == len_q[returned_q])), clk_i,
                rst_ni)
  end

endmodule

bind dgs_mem_arb dgs_mem_arb_props #(
    .Clients(Clients),
    .WeightW(WeightW)
) u_props (.*);
bind dgs_mem_rob dgs_mem_rob_props #(.Beats(Beats)) u_props (.*);
bind dgs_mem_rd dgs_mem_rd_props u_props (.*);
