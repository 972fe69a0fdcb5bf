// Simulation copies of the memory port's formal properties, bound into the arbiter, both sides and the shares.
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

module dgs_mem_wr_props
  import dgs_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          m_axi_awvalid_o,
    input logic                                          m_axi_awready_i,
    input logic     [    AxiIdW-1:0]                     m_axi_awid_o,
    input addr_t                                         m_axi_awaddr_o,
    input logic                                          m_axi_wvalid_o,
    input logic                                          m_axi_wready_i,
    input logic     [  AxiDataW-1:0]                     m_axi_wdata_o,
    input logic     [  AxiStrbW-1:0]                     m_axi_wstrb_o,
    input logic                                          m_axi_wlast_o,
    input logic     [NumClients-1:0]                     wr_req_valid_i,
    input logic     [NumClients-1:0]                     wr_req_ready_o,
    input wr_req_t  [NumClients-1:0]                     wr_req_i,
    input logic     [NumClients-1:0]                     wr_valid_i,
    input logic     [NumClients-1:0]                     wr_ready_o,
    input wr_beat_t [NumClients-1:0]                     wr_beat_i,
    input logic     [NumClients-1:0]                     wr_resp_valid_o,
    input logic     [NumClients-1:0][WrOutstandingW-1:0] wr_outstanding_o,
    input logic     [NumClients-1:0][       WeightW-1:0] weight_i,
    input addr_t                                         err_addr_o,
    input logic                                          issue_valid_q,
    input logic     [           4:0]                     alloc_slot,
    input logic                                          b0_valid_q,
    input logic     [           4:0]                     done_slot
);

  localparam int unsigned Slots = MaxWritesInFlight;
  localparam int unsigned OrderW = 6;  // above the writes that can be in flight
  localparam int unsigned PtrW = 5;
  localparam int unsigned IdxW = $clog2(NumClients);
  localparam int unsigned WaitW = WeightW + IdxW + 1;

  // SLOTS held from issue until the response leaves
  logic [Slots-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (b0_valid_q) held_q[done_slot] <= 1'b0;
      if (issue_valid_q) held_q[alloc_slot] <= 1'b1;
    end
  end

  `DGS_ASSERT_NEVER(slot_reused, issue_valid_q && held_q[alloc_slot], clk_i, rst_ni)
  `DGS_ASSERT(slot_released_held, b0_valid_q |-> held_q[done_slot], clk_i, rst_ni)

  // GRANT ORDER, followed by the AW channel, the client beats and the W channel
  logic [(1<<OrderW)-1:0][IdxW-1:0] order_client_q;
  logic [(1<<OrderW)-1:0] order_last_q;
  logic [(1<<OrderW)-1:0][AddrW-1:0] order_addr_q;
  logic [OrderW-1:0] order_in_q, order_aw_q, order_beat_q, order_w_q;
  logic [7:0] order_len_q[1<<OrderW];
  logic [7:0] beat_idx_q;
  logic grant_any, beat_any;
  logic [IdxW-1:0] grant_client, beat_client;

  always_comb begin
    grant_any = 1'b0;
    grant_client = '0;
    beat_any = 1'b0;
    beat_client = '0;
    for (int c = 0; c < NumClients; c++) begin
      if (wr_req_valid_i[c] && wr_req_ready_o[c]) begin
        grant_any = 1'b1;
        grant_client = IdxW'(c);
      end
      if (wr_valid_i[c] && wr_ready_o[c]) begin
        beat_any = 1'b1;
        beat_client = IdxW'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_in_q <= '0;
      order_aw_q <= '0;
      order_beat_q <= '0;
      beat_idx_q <= '0;
    end else begin
      if (grant_any) begin
        order_client_q[order_in_q] <= grant_client;
        order_addr_q[order_in_q] <= wr_req_i[grant_client].addr;
        order_len_q[order_in_q] <= wr_req_i[grant_client].len;
        order_in_q <= order_in_q + 1'b1;
      end
      if (m_axi_awvalid_o && m_axi_awready_i) order_aw_q <= order_aw_q + 1'b1;
      if (beat_any) begin
        beat_idx_q <= (beat_idx_q == order_len_q[order_beat_q]) ? '0 : beat_idx_q + 1'b1;
        if (beat_idx_q == order_len_q[order_beat_q]) order_beat_q <= order_beat_q + 1'b1;
      end
    end
  end

  `DGS_ASSERT(aw_in_grant_order,
              (m_axi_awvalid_o && m_axi_awready_i) |->
              ((order_aw_q != order_in_q) &&
               (m_axi_awid_o == AxiIdW'(order_client_q[order_aw_q])) &&
               (m_axi_awaddr_o == order_addr_q[order_aw_q])), clk_i, rst_ni)
  `DGS_ASSERT(beat_in_grant_order,
              beat_any |-> ((order_beat_q != order_in_q) &&
                            ($onehot(wr_valid_i & wr_ready_o)) &&
                            (beat_client == order_client_q[order_beat_q])), clk_i, rst_ni)

  // Beats taken from the clients leave on W unchanged and in order
  localparam int unsigned BeatRing = 4;
  logic [BeatRing-1:0][AxiDataW-1:0] beat_data_q;
  logic [BeatRing-1:0][AxiStrbW-1:0] beat_strb_q;
  logic [BeatRing-1:0] beat_last_q;
  logic [1:0] beat_in_q, beat_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_in_q  <= '0;
      beat_out_q <= '0;
    end else begin
      if (beat_any) begin
        beat_data_q[beat_in_q] <= wr_beat_i[beat_client].data;
        beat_strb_q[beat_in_q] <= wr_beat_i[beat_client].strb;
        beat_last_q[beat_in_q] <= (beat_idx_q == order_len_q[order_beat_q]);
        beat_in_q <= beat_in_q + 1'b1;
      end
      if (m_axi_wvalid_o && m_axi_wready_i) beat_out_q <= beat_out_q + 1'b1;
    end
  end

  `DGS_ASSERT(w_beat_kept,
              (m_axi_wvalid_o && m_axi_wready_i) |->
              ((beat_out_q != beat_in_q) && (m_axi_wdata_o == beat_data_q[beat_out_q]) &&
               (m_axi_wstrb_o == beat_strb_q[beat_out_q]) &&
               (m_axi_wlast_o == beat_last_q[beat_out_q])), clk_i, rst_ni)

  // RESPONSES, each to its own client in that client's grant order
  logic [NumClients-1:0][WeightW-1:0] weight_q;
  logic weight_changed;

  assign weight_changed = (weight_i != weight_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) weight_q <= '0;
    else weight_q <= weight_i;
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    logic [(1<<PtrW)-1:0][AddrW-1:0] addr_q;
    logic [PtrW:0] granted_q, answered_q;
    logic [WaitW-1:0] bound, waited_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        granted_q  <= '0;
        answered_q <= '0;
      end else begin
        if (wr_req_valid_i[c] && wr_req_ready_o[c]) granted_q <= granted_q + 1'b1;
        if (wr_resp_valid_o[c]) answered_q <= answered_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_req_valid_i[c] && wr_req_ready_o[c]) addr_q[granted_q[PtrW-1:0]] <= wr_req_i[c].addr;
    end

    `DGS_ASSERT(resp_in_client_order,
                wr_resp_valid_o[c] |-> ((answered_q != granted_q) &&
                                        (err_addr_o == addr_q[answered_q[PtrW-1:0]])), clk_i,
                rst_ni)
    `DGS_ASSERT(outstanding_counted,
                wr_outstanding_o[c] == WrOutstandingW'(granted_q - answered_q), clk_i, rst_ni)

    // Grants to the other clients while this one requests, restarted when the weights change
    always_comb begin
      bound = '0;
      for (int k = 0; k < NumClients; k++) begin
        if (k != c) bound += (weight_i[k] == '0) ? WaitW'(1) : WaitW'(weight_i[k]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q <= '0;
      end else begin
        if (!wr_req_valid_i[c] || wr_req_ready_o[c] || weight_changed) waited_q <= '0;
        else if (grant_any) waited_q <= waited_q + 1'b1;
      end
    end

    `DGS_ASSERT(grant_wait_bounded, !weight_changed |-> (waited_q <= bound), clk_i, rst_ni)
  end

endmodule

bind dgs_mem_arb dgs_mem_arb_props #(
    .Clients(Clients),
    .WeightW(WeightW)
) u_props (.*);
bind dgs_mem_rob dgs_mem_rob_props #(.Beats(Beats)) u_props (.*);
bind dgs_mem_rd dgs_mem_rd_props u_props (.*);
bind dgs_mem_wr dgs_mem_wr_props u_props (.*);
