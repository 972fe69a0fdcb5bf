module mem_wr_formal
  import dgs_pkg::*;
#(
    parameter  bit          GrantBound = 1'b0,  // the grant bound instead of the other checks
    parameter  int unsigned WeightBits = WeightW,
    localparam int unsigned SeqW       = 4,
    localparam int unsigned LenW       = 4
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               awready_i,
    input logic                               wready_i,
    input logic                               bvalid_i,
    input logic [           2:0]              bid_i,
    input logic                               berr_i,
    input logic [NumClients-1:0]              new_req_i,
    input logic [NumClients-1:0][        2:0] new_len_log_i,  // burst of 2^n beats
    input logic [NumClients-1:0]              beat_offer_i,
    input logic [NumClients-1:0][WeightW-1:0] weight_i,
    input logic [           2:0]              watched_i
);

  localparam int unsigned ClientW = 3;
  localparam int unsigned TagW = ClientW + SeqW + LenW;
  localparam int unsigned OrderW = 4;
  localparam int unsigned IdxW = $clog2(NumClients);
  localparam int unsigned WaitW = 8;

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Weights and the watched client chosen in the first clock and held
  logic [NumClients-1:0][WeightW-1:0] weight, weight_q;
  logic [2:0] watched, watched_q;

  assign weight  = weight_i;
  assign watched = watched_i;

  always_ff @(posedge clk_i) begin
    weight_q  <= weight_i;
    watched_q <= watched_i;
  end

  always_comb begin
    if (started_q) assume (weight_i == weight_q && watched_i == watched_q);
    assume (watched_i < 3'(NumClients));
    for (int c = 0; c < NumClients; c++) assume (weight_i[c] < (WeightW + 1)'(1 << WeightBits));
  end

  // CLIENTS
  // A request holds until taken and carries its client, sequence number and length in its
  // address. Beats follow the client's granted requests in order, each tagged with the same
  // fields and its beat number.
  logic [NumClients-1:0] req_valid, req_ready, beat_valid, beat_ready, resp_valid, resp_err;
  wr_req_t [NumClients-1:0] req;
  wr_beat_t [NumClients-1:0] beat;
  logic [NumClients-1:0][WrOutstandingW-1:0] outstanding;
  logic [NumClients-1:0] pend_q, beat_open_q;
  logic [NumClients-1:0][LenW-1:0] pend_len_q, req_len;
  logic [NumClients-1:0][SeqW-1:0] granted_q, beaten_q, responded_q;
  logic [NumClients-1:0][LenW-1:0] beat_idx_q;
  logic [NumClients-1:0][(1<<SeqW)-1:0][LenW-1:0] len_q;

  function automatic logic [TagW-1:0] tag_of(input int client, input logic [SeqW-1:0] seq,
                                             input logic [LenW-1:0] len);
    return {ClientW'(client), seq, len};
  endfunction

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      req_valid[c] = pend_q[c] || new_req_i[c];
      req_len[c] = pend_q[c] ? pend_len_q[c] : LenW'((5'd1 << new_len_log_i[c]) - 1'b1);
      req[c].addr = addr_t'({tag_of(c, granted_q[c], req_len[c]), 12'h000});
      req[c].len = BurstLenW'(req_len[c]);
      beat_valid[c] = (beat_open_q[c] || beat_offer_i[c]) && (beaten_q[c] != granted_q[c]);
      beat[c].data = AxiDataW'({tag_of(c, beaten_q[c], len_q[c][beaten_q[c]]), beat_idx_q[c]});
      beat[c].strb = AxiStrbW'({beat_idx_q[c], tag_of(c, beaten_q[c], len_q[c][beaten_q[c]])});
      beat[c].last = (beat_idx_q[c] == len_q[c][beaten_q[c]]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      beat_open_q <= '0;
      granted_q <= '0;
      beaten_q <= '0;
      beat_idx_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        pend_q[c] <= req_valid[c] && !req_ready[c];
        pend_len_q[c] <= req_len[c];
        beat_open_q[c] <= beat_valid[c] && !beat_ready[c];
        if (req_valid[c] && req_ready[c]) begin
          granted_q[c] <= granted_q[c] + 1'b1;
          len_q[c][granted_q[c]] <= req_len[c];
        end
        if (beat_valid[c] && beat_ready[c]) begin
          beat_idx_q[c] <= beat[c].last ? '0 : beat_idx_q[c] + 1'b1;
          if (beat[c].last) beaten_q[c] <= beaten_q[c] + 1'b1;
        end
      end
    end
  end

  // DUT
  logic awvalid, wvalid, wlast, bready, err_valid, idle;
  logic [AxiIdW-1:0] awid;
  addr_t awaddr, err_addr;
  logic [7:0] awlen;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  client_e err_client;

  dgs_mem_wr dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready_i),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready_i),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_bvalid_i  (bvalid_i),
      .m_axi_bready_o  (bready),
      .m_axi_bid_i     (AxiIdW'(bid_i)),
      .m_axi_bresp_i   ({berr_i, 1'b0}),
      .wr_req_valid_i  (req_valid),
      .wr_req_ready_o  (req_ready),
      .wr_req_i        (req),
      .wr_valid_i      (beat_valid),
      .wr_ready_o      (beat_ready),
      .wr_beat_i       (beat),
      .wr_resp_valid_o (resp_valid),
      .wr_resp_err_o   (resp_err),
      .wr_outstanding_o(outstanding),
      .weight_i        (weight),
      .err_valid_o     (err_valid),
      .err_client_o    (err_client),
      .err_addr_o      (err_addr),
      .stop_i          (1'b0),
      .idle_o          (idle)
  );

  // GRANT ORDER, which the AW and W channels must both follow
  logic [(1<<OrderW)-1:0][TagW-1:0] order_q;
  logic [OrderW-1:0] order_in_q, order_aw_q, order_w_q;
  logic [LenW-1:0] w_beat_q;
  logic [TagW-1:0] aw_expect, w_expect;
  logic grant_any, aw_take, w_take, b_take;
  logic [IdxW-1:0] grant_client;

  always_comb begin
    grant_any = 1'b0;
    grant_client = '0;
    for (int c = 0; c < NumClients; c++) begin
      if (req_valid[c] && req_ready[c]) begin
        grant_any = 1'b1;
        grant_client = IdxW'(c);
      end
    end
  end

  assign aw_take   = awvalid && awready_i;
  assign w_take    = wvalid && wready_i;
  assign b_take    = bvalid_i && bready;
  assign aw_expect = order_q[order_aw_q];
  assign w_expect  = order_q[order_w_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_in_q <= '0;
      order_aw_q <= '0;
      order_w_q  <= '0;
      w_beat_q   <= '0;
    end else begin
      if (grant_any) begin
        order_q[order_in_q] <= tag_of(int'(grant_client), granted_q[grant_client],
                                      req_len[grant_client]);
        order_in_q <= order_in_q + 1'b1;
      end
      if (aw_take) order_aw_q <= order_aw_q + 1'b1;
      if (w_take) begin
        w_beat_q <= wlast ? '0 : w_beat_q + 1'b1;
        if (wlast) order_w_q <= order_w_q + 1'b1;
      end
    end
  end

  // MEMORY
  // Takes AW and W at random and answers a write of an ID once both its AW and its last W beat
  // are in, in order within the ID as AXI requires.
  logic [NumClients-1:0][SeqW-1:0] aw_in_q, w_in_q, b_out_q;
  logic [NumClients-1:0] b_allowed;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      b_allowed[c] = (aw_in_q[c] != b_out_q[c]) && (w_in_q[c] != b_out_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_in_q <= '0;
      w_in_q  <= '0;
      b_out_q <= '0;
    end else begin
      if (aw_take) aw_in_q[awid[ClientW-1:0]] <= aw_in_q[awid[ClientW-1:0]] + 1'b1;
      if (w_take && wlast) begin
        w_in_q[w_expect[TagW-1-:ClientW]] <= w_in_q[w_expect[TagW-1-:ClientW]] + 1'b1;
      end
      if (b_take) b_out_q[bid_i] <= b_out_q[bid_i] + 1'b1;
    end
  end

  // The environment keeps to the port's rules and the harness's counters do not wrap
  logic [OrderW-1:0] order_open;

  assign order_open = order_in_q - order_w_q;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    for (int c = 0; c < NumClients; c++) begin
      assume (new_len_log_i[c] <= 3'd4);
      if (new_req_i[c]) assume (rst_ni && (granted_q[c] - responded_q[c]) < SeqW'(7));
    end
    if (new_req_i != '0) assume (order_open < OrderW'(8) && (order_in_q - order_aw_q) < OrderW'(8));
    if (bvalid_i) assume (rst_ni && (int'(bid_i) < NumClients) && b_allowed[bid_i]);
  end

  // RESPONSES, expected in each client's grant order with the response code the memory gave
  logic b0_valid_q, b0_err_q;
  logic [ClientW-1:0] b0_client_q;
  logic [TagW-1:0] resp_expect;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b0_valid_q  <= 1'b0;
      responded_q <= '0;
    end else begin
      b0_valid_q <= b_take;
      for (int c = 0; c < NumClients; c++) begin
        if (resp_valid[c]) responded_q[c] <= responded_q[c] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    b0_client_q <= bid_i;
    b0_err_q <= berr_i;
  end

  assign resp_expect = tag_of(
      int'(b0_client_q), responded_q[b0_client_q], len_q[b0_client_q][responded_q[b0_client_q]]
  );

  // SLOTS held from issue until the response leaves
  localparam int unsigned Slots = MaxWritesInFlight;

  logic [Slots-1:0] held_q, used_q;
  logic other_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      used_q <= '0;
    end else begin
      if (dut.b0_valid_q) held_q[dut.done_slot] <= 1'b0;
      if (dut.issue_valid_q) begin
        held_q[dut.alloc_slot] <= 1'b1;
        used_q[dut.alloc_slot] <= 1'b1;
      end
    end
  end

  always_comb begin
    other_open = 1'b0;
    for (int c = 0; c < NumClients; c++) begin
      if ((3'(c) != b0_client_q) && (granted_q[c] != responded_q[c])) other_open = 1'b1;
    end
  end

  // WAIT BOUND, grants to the other clients while the watched client requests
  logic [WaitW-1:0] bound, waited_q, owed, current_weight;
  logic between;

  always_comb begin
    bound = '0;
    for (int c = 0; c < NumClients; c++) begin
      if (3'(c) != watched) bound += (weight[c] == '0) ? WaitW'(1) : WaitW'(weight[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else if (!req_valid[watched] || req_ready[watched]) begin
      waited_q <= '0;
    end else if (grant_any) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  // Grants still owed to the others before the watched client's turn, as in the arbiter proof
  always_comb begin
    current_weight = (weight[dut.u_arb.current_q] == '0) ? WaitW'(1) :
        WaitW'(weight[dut.u_arb.current_q]);
    owed = current_weight - WaitW'(dut.u_arb.used_q);
    between = 1'b1;
    for (int k = 1; k < NumClients; k++) begin
      logic [IdxW:0] c;
      c = {1'b0, dut.u_arb.current_q} + (IdxW + 1)'(k);
      if (c >= (IdxW + 1)'(NumClients)) c -= (IdxW + 1)'(NumClients);
      if (3'(c[IdxW-1:0]) == watched) between = 1'b0;
      if (between) owed += (weight[c[IdxW-1:0]] == '0) ? WaitW'(1) : WaitW'(weight[c[IdxW-1:0]]);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && started_q) begin
      if (GrantBound) begin
        assert (waited_q <= bound);
        assert (WaitW'(dut.u_arb.used_q) <= current_weight);
        assert (dut.u_arb.current_q < IdxW'(NumClients));
        if (3'(dut.u_arb.current_q) == watched) assert (waited_q == '0);
        else assert (waited_q + owed <= bound);
        cover (req_ready[watched] && (waited_q == WaitW'(3)));
      end else begin
        // Slots and IDs
        if (dut.issue_valid_q) assert (!held_q[dut.alloc_slot]);
        if (dut.b0_valid_q) assert (held_q[dut.done_slot]);
        if (aw_take) begin
          assert (order_aw_q != order_in_q);
          assert (awaddr == addr_t'({aw_expect, 12'h000}));
          assert (awid == AxiIdW'(aw_expect[TagW-1-:ClientW]));
          assert (awlen == 8'(aw_expect[LenW-1:0]));
        end

        // W beats in grant order, each beat of each burst once
        if (w_take) begin
          assert (order_w_q != order_in_q);
          assert (wdata == AxiDataW'({w_expect, w_beat_q}));
          assert (wstrb == AxiStrbW'({w_beat_q, w_expect}));
          assert (wlast == (w_beat_q == w_expect[LenW-1:0]));
        end

        // Responses to their own client, in its order, once each
        assert (resp_valid == (b0_valid_q ? (NumClients'(1) << b0_client_q) : '0));
        if (b0_valid_q) begin
          assert (responded_q[b0_client_q] != granted_q[b0_client_q]);
          assert (err_addr == addr_t'({resp_expect, 12'h000}));
          assert (resp_err[b0_client_q] == b0_err_q);
          assert (err_valid == b0_err_q);
          if (b0_err_q) assert (err_client == client_e'(b0_client_q));
        end
        for (int c = 0; c < NumClients; c++) begin
          assert (outstanding[c] == WrOutstandingW'(granted_q[c] - responded_q[c]));
        end

        // Reach checks for the cover run
        cover (dut.issue_valid_q && used_q[dut.alloc_slot]);
        cover (b0_valid_q && (responded_q[b0_client_q] == SeqW'(1)) && other_open);
      end
    end
  end

endmodule
