// Write side of the memory port: AW issue, W beats in AW order and response routing.
`include "dgs_assert.svh"

module dgs_mem_wr
  import dgs_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // AXI4 AW, W and B
    output logic                                          m_axi_awvalid_o,
    input  logic                                          m_axi_awready_i,
    output logic     [    AxiIdW-1:0]                     m_axi_awid_o,
    output addr_t                                         m_axi_awaddr_o,
    output logic     [           7:0]                     m_axi_awlen_o,
    output logic                                          m_axi_wvalid_o,
    input  logic                                          m_axi_wready_i,
    output logic     [  AxiDataW-1:0]                     m_axi_wdata_o,
    output logic     [  AxiStrbW-1:0]                     m_axi_wstrb_o,
    output logic                                          m_axi_wlast_o,
    input  logic                                          m_axi_bvalid_i,
    output logic                                          m_axi_bready_o,
    input  logic     [    AxiIdW-1:0]                     m_axi_bid_i,
    input  logic     [           1:0]                     m_axi_bresp_i,
    // clients
    input  logic     [NumClients-1:0]                     wr_req_valid_i,
    output logic     [NumClients-1:0]                     wr_req_ready_o,
    input  wr_req_t  [NumClients-1:0]                     wr_req_i,
    input  logic     [NumClients-1:0]                     wr_valid_i,
    output logic     [NumClients-1:0]                     wr_ready_o,
    input  wr_beat_t [NumClients-1:0]                     wr_beat_i,
    output logic     [NumClients-1:0]                     wr_resp_valid_o,
    output logic     [NumClients-1:0]                     wr_resp_err_o,
    output logic     [NumClients-1:0][WrOutstandingW-1:0] wr_outstanding_o,
    input  logic     [NumClients-1:0][       WeightW-1:0] weight_i,
    // error responses
    output logic                                          err_valid_o,
    output client_e                                       err_client_o,
    output addr_t                                         err_addr_o,
    // job stop, for the request checks
    input  logic                                          stop_i,
    output logic                                          idle_o
);

  localparam int unsigned ClientW = 3;
  localparam int unsigned BeatIdxW = 4;
  localparam int unsigned SlotW = $clog2(MaxWritesInFlight);
  localparam int unsigned TotalW = $clog2(MaxWritesInFlight + 1);

  typedef struct packed {
    logic [ClientW-1:0]  client;
    addr_t               addr;
    logic [BeatIdxW-1:0] len;
  } aw_entry_t;

  typedef struct packed {
    logic [ClientW-1:0]  client;
    logic [BeatIdxW-1:0] len;
  } w_order_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } w_entry_t;

  // REQUEST ARBITRATION
  logic [NumClients-1:0] eligible, grant;
  logic [ClientW-1:0] grant_idx;
  logic grant_valid;
  logic [TotalW-1:0] total_d, total_q;
  logic aw_room, order_room;
  wr_req_t granted_req;
  logic [2:0] aw_count;
  logic [1:0] w_count;
  logic [$clog2(MaxWritesInFlight+1)-1:0] order_count;
  logic unused_inputs;

  // Nothing is accepted in reset or in the first clock after it
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // The AW queue is checked for room with the staged grant counted, and
  // total_q already counts it, which also leaves room in the W order FIFO
  logic issue_valid_q;

  assign aw_room = (aw_count + 3'(issue_valid_q)) < 3'd4;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      eligible[c] = active_q && wr_req_valid_i[c] && aw_room &&
          (total_q < TotalW'(MaxWritesInFlight));
    end
  end

  dgs_mem_arb #(
      .Clients(NumClients),
      .WeightW(WeightW)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .weight_i   (weight_i),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (grant_valid)
  );

  assign wr_req_ready_o = grant;

  always_comb begin
    granted_req = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      granted_req = granted_req | (grant[c] ? wr_req_i[c] : '0);
    end
  end

  // ISSUE STAGE
  // The grant is registered before it reaches the AW queue, the W order FIFO
  // and the slot chains, so that a client's valid only has to pass the
  // arbiter in its clock. The ready and the outstanding counts stay on the grant.
  logic [NumClients-1:0] issue_grant_q;
  logic [ClientW-1:0] issue_client_q;
  addr_t issue_addr_q;
  logic [BeatIdxW-1:0] issue_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_grant_q <= '0;
    end else begin
      issue_valid_q <= grant_valid;
      issue_grant_q <= grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_valid) begin
      issue_client_q <= grant_idx;
      issue_addr_q <= granted_req.addr;
      issue_len_q <= BeatIdxW'(granted_req.len);
    end
  end

  // AW QUEUE, the client index is the AXI ID so that responses of a client stay in order
  aw_entry_t aw_in, aw_out;
  logic aw_fifo_valid;
  logic aw_space;

  assign aw_in = '{client: issue_client_q, addr: issue_addr_q, len: issue_len_q};

  dgs_fifo #(
      .Width($bits(aw_entry_t)),
      .Depth(4)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (issue_valid_q),
      .in_ready_o (aw_space),
      .in_data_i  (aw_in),
      .out_valid_o(aw_fifo_valid),
      .out_ready_i(m_axi_awready_i),
      .out_data_o (aw_out),
      .count_o    (aw_count)
  );

  assign m_axi_awvalid_o = aw_fifo_valid;
  assign m_axi_awid_o = AxiIdW'(aw_out.client);
  assign m_axi_awaddr_o = aw_out.addr;
  assign m_axi_awlen_o = 8'(aw_out.len);

  // W ORDER
  w_order_t order_in, order_head;
  logic order_valid;
  logic order_pop;
  logic w_room;
  logic w_take;
  logic [BeatIdxW-1:0] beat_d, beat_q;
  logic beat_final;
  w_entry_t w_in, w_out;
  logic w_fifo_valid;

  assign order_in = '{client: issue_client_q, len: issue_len_q};

  dgs_fifo #(
      .Width($bits(w_order_t)),
      .Depth(MaxWritesInFlight)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (issue_valid_q),
      .in_ready_o (order_room),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  logic [NumClients-1:0] head_sel;
  wr_beat_t head_beat;

  always_comb begin
    head_beat = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      head_sel[c] = (order_head.client == ClientW'(c));
      head_beat   = head_beat | (head_sel[c] ? wr_beat_i[c] : '0);
    end
  end

  assign wr_ready_o = (order_valid && w_room) ? head_sel : '0;
  assign w_take = order_valid && w_room && ((head_sel & wr_valid_i) != '0);
  assign beat_final = (beat_q == order_head.len);
  assign order_pop = w_take && beat_final;
  assign beat_d = w_take ? (beat_final ? '0 : beat_q + 1'b1) : beat_q;
  assign w_in = '{data: head_beat.data, strb: head_beat.strb, last: beat_final};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q <= beat_d;
    end
  end

  dgs_fifo #(
      .Width($bits(w_entry_t)),
      .Depth(2)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (w_take),
      .in_ready_o (w_room),
      .in_data_i  (w_in),
      .out_valid_o(w_fifo_valid),
      .out_ready_i(m_axi_wready_i),
      .out_data_o (w_out),
      .count_o    (w_count)
  );

  assign m_axi_wvalid_o = w_fifo_valid;
  assign m_axi_wdata_o  = w_out.data;
  assign m_axi_wstrb_o  = w_out.strb;
  // The FIFO's storage is not reset, so WLAST is gated to stay known while WVALID is low
  assign m_axi_wlast_o  = w_fifo_valid & w_out.last;

  // REQUEST ADDRESSES
  // Every write in flight holds one of 32 slots, and each client's slots are
  // chained in issue order. This keeps the address RAM at the port's limit of
  // writes in flight, where a ring per client would need 5 x 32 words.
  addr_t resp_addr;
  logic b0_valid_q;
  logic [ClientW-1:0] b0_client_q;
  logic b0_err_q;

  logic [MaxWritesInFlight-1:0] slot_free_d, slot_free_q;
  logic [MaxWritesInFlight-1:0][SlotW-1:0] slot_next_d, slot_next_q;
  logic [NumClients-1:0][SlotW-1:0] head_d, head_q, tail_d, tail_q;
  logic [SlotW-1:0] alloc_slot, done_slot, bid_slot;
  logic [NumClients-1:0][WrOutstandingW-1:0] outstanding_q;

  // Lowest free slot
  always_comb begin
    alloc_slot = '0;
    for (int s = MaxWritesInFlight - 1; s >= 0; s--) begin
      if (slot_free_q[s]) begin
        alloc_slot = SlotW'(s);
      end
    end
  end

  always_comb begin
    slot_free_d = slot_free_q;
    slot_next_d = slot_next_q;
    head_d = head_q;
    tail_d = tail_q;
    done_slot = '0;
    bid_slot = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      logic pop, push, empty_after_pop;
      pop = b0_valid_q && (b0_client_q == ClientW'(c));
      push = issue_grant_q[c];
      // The outstanding count already holds the staged write
      empty_after_pop = ((outstanding_q[c] - WrOutstandingW'(push)) == WrOutstandingW'(pop));
      if (pop) begin
        done_slot = head_q[c];
        slot_free_d[head_q[c]] = 1'b1;
        head_d[c] = slot_next_q[head_q[c]];
      end
      // A response never belongs to a write issued in the same clock, so the
      // read address leaves out the issue stage
      if (m_axi_bid_i[ClientW-1:0] == ClientW'(c)) begin
        bid_slot = head_d[c];
      end
      if (push) begin
        slot_free_d[alloc_slot] = 1'b0;
        tail_d[c] = alloc_slot;
        if (empty_after_pop) begin
          head_d[c] = alloc_slot;
        end else begin
          slot_next_d[tail_q[c]] = alloc_slot;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= '1;
      slot_next_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      slot_free_q <= slot_free_d;
      slot_next_q <= slot_next_d;
      head_q <= head_d;
      tail_q <= tail_d;
    end
  end

  dgs_ram_1r1w #(
      .Width(AddrW),
      .Depth(MaxWritesInFlight)
  ) u_addr_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (issue_valid_q),
      .waddr_i(alloc_slot),
      .wdata_i(issue_addr_q),
      .re_i   (m_axi_bvalid_i && active_q),
      .raddr_i(bid_slot),
      .rdata_o(resp_addr)
  );

  // B STAGE, routed by ID
  assign m_axi_bready_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b0_valid_q <= 1'b0;
    end else begin
      b0_valid_q <= m_axi_bvalid_i && active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_bvalid_i && active_q) begin
      b0_client_q <= m_axi_bid_i[ClientW-1:0];
      b0_err_q <= m_axi_bresp_i[1];
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      wr_resp_valid_o[c] = b0_valid_q && (b0_client_q == ClientW'(c));
      wr_resp_err_o[c]   = wr_resp_valid_o[c] && b0_err_q;
    end
  end

  assign err_valid_o  = b0_valid_q && b0_err_q;
  assign err_client_o = client_e'(b0_client_q);
  assign err_addr_o   = resp_addr;

  // OUTSTANDING COUNTS
  logic [NumClients-1:0][WrOutstandingW-1:0] outstanding_d;

  always_comb begin
    outstanding_d = outstanding_q;
    total_d = total_q;
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (grant[c] && !(wr_resp_valid_o[c])) begin
        outstanding_d[c] = outstanding_q[c] + 1'b1;
      end else if (!grant[c] && wr_resp_valid_o[c]) begin
        outstanding_d[c] = outstanding_q[c] - 1'b1;
      end
    end
    if (grant_valid && !b0_valid_q) begin
      total_d = total_q + 1'b1;
    end else if (!grant_valid && b0_valid_q) begin
      total_d = total_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      total_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
      total_q <= total_d;
    end
  end

  assign wr_outstanding_o = outstanding_q;

  logic [NumClients-1:0] outstanding_nonzero;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      outstanding_nonzero[c] = (outstanding_q[c] != '0);
    end
  end
  assign idle_o = (total_q == '0) && (aw_count == '0) && (order_count == '0) && (w_count == '0) &&
      !b0_valid_q;

  // IDs above the client range and bit 0 of BRESP carry nothing here
  assign unused_inputs = ^{m_axi_bid_i[AxiIdW-1:ClientW], m_axi_bresp_i[0]};

  // CHECKS
`ifndef SYNTHESIS
  // Burst lengths in AW order, kept only to check WLAST on the bus
  int unsigned check_lens [$];
  int unsigned check_beat;
  int unsigned check_len;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_lens.delete();
      check_beat <= 0;
    end else begin
      if (grant_valid) begin
        check_lens.push_back(int'(granted_req.len));
      end
      if (m_axi_wvalid_o && m_axi_wready_i) begin
        if (m_axi_wlast_o) begin
          check_beat <= 0;
          void'(check_lens.pop_front());
        end else begin
          check_beat <= check_beat + 1;
        end
      end
    end
  end

  always_comb begin
    check_len = (check_lens.size() != 0) ? check_lens[0] : 0;
  end

  `DGS_ASSERT(
      wlast_on_last_beat,
      m_axi_wvalid_o |-> ((check_lens.size() != 0) && (m_axi_wlast_o == (check_beat == check_len))),
      clk_i, rst_ni)
`endif

  // The binner withdraws an offered write at a stop, every other client holds it
  localparam logic [NumClients-1:0] StopWithdraw = NumClients'(1) << ClientBinner;

  for (genvar c = 0; c < NumClients; c++) begin : g_client_checks
    `DGS_ASSERT_HANDSHAKE_STOP(client_req, wr_req_valid_i[c], wr_req_ready_o[c], wr_req_i[c],
                               stop_i && StopWithdraw[c], clk_i, rst_ni)
    `DGS_ASSERT_HANDSHAKE(client_beat, wr_valid_i[c], wr_ready_o[c], wr_beat_i[c], clk_i, rst_ni)
    `DGS_ASSERT(req_len_legal,
                wr_req_valid_i[c] |-> (wr_req_i[c].len inside {8'd0, 8'd1, 8'd3, 8'd7, 8'd15}),
                clk_i, rst_ni)
    `DGS_ASSERT(req_aligned,
                wr_req_valid_i[c] |->
                ((wr_req_i[c].addr[11:0] & {2'b00, wr_req_i[c].len[3:0], 6'h3f}) == '0),
                clk_i, rst_ni)
  end

  `DGS_ASSERT(client_last_matches, w_take |-> (head_beat.last == beat_final), clk_i, rst_ni)
  `DGS_ASSERT_HANDSHAKE(axi_aw, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o,
                                                                   m_axi_awlen_o}, clk_i, rst_ni)
  `DGS_ASSERT_HANDSHAKE(axi_w, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                m_axi_wlast_o}, clk_i, rst_ni)
  `DGS_ASSERT(
      aw_no_4k_cross,
      m_axi_awvalid_o |-> ((13'(m_axi_awaddr_o[11:0]) + ((13'(m_axi_awlen_o) + 13'd1) << 6)) <= 13'h1000),
      clk_i, rst_ni)
  `DGS_ASSERT(
      aw_aligned,
      m_axi_awvalid_o |-> ((m_axi_awaddr_o[11:0] & {2'b00, m_axi_awlen_o[3:0], 6'h3f}) == '0),
      clk_i, rst_ni)
  `DGS_ASSERT(bid_in_flight, b0_valid_q |-> ((wr_resp_valid_o & ~outstanding_nonzero) == '0),
              clk_i, rst_ni)
  `DGS_ASSERT(bid_range, (m_axi_bvalid_i && active_q) |-> (int'(m_axi_bid_i) < NumClients), clk_i,
              rst_ni)
  `DGS_ASSERT(total_in_range, total_q <= TotalW'(MaxWritesInFlight), clk_i, rst_ni)
  `DGS_ASSERT(slot_count, $countones(slot_free_q)
              == (MaxWritesInFlight - int'(total_q) + int'(issue_valid_q)), clk_i, rst_ni)
  `DGS_ASSERT(alloc_slot_free, issue_valid_q |-> slot_free_q[alloc_slot], clk_i, rst_ni)
  `DGS_ASSERT_NEVER(issue_overflow, issue_valid_q && !(aw_space && order_room), clk_i, rst_ni)
  `DGS_ASSERT(done_slot_busy, b0_valid_q |-> !slot_free_q[done_slot], clk_i, rst_ni)

endmodule
