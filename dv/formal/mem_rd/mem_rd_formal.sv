module mem_rd_formal
  import dgs_pkg::*;
#(
    localparam int unsigned IdCount = MaxReadsInFlight,
    localparam int unsigned IdxW = $clog2(IdCount),
    localparam int unsigned SeqW = 4
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               arready_i,
    input logic                               rvalid_i,
    input logic [      IdxW-1:0]              rid_i,
    input logic [NumClients-1:0]              new_req_i,
    input logic [NumClients-1:0][        2:0] new_len_log_i,  // burst of 2^n beats
    input logic [NumClients-1:0]              rd_ready_i,
    input logic [NumClients-1:0][WeightW-1:0] weight_i
);

  localparam int unsigned Clients = NumClients - 1;  // the writer has no read share
  localparam int unsigned LenW = 4;
  localparam int unsigned TagW = 3 + SeqW + LenW;

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Weights chosen in the first clock and held
  logic [NumClients-1:0][WeightW-1:0] weight, weight_q;

  assign weight = weight_i;

  always_ff @(posedge clk_i) weight_q <= weight_i;

  always_comb begin
    if (started_q) assume (weight_i == weight_q);
  end

  // CLIENTS, a request holds until taken and carries its sequence number and length in its address
  logic [NumClients-1:0] req_valid, req_ready, rd_valid;
  rd_req_t [NumClients-1:0] req;
  rd_beat_t [NumClients-1:0] rd_beat;
  logic [NumClients-1:0] pend_q;
  logic [NumClients-1:0][LenW-1:0] pend_len_q, req_len;
  logic [NumClients-1:0][SeqW-1:0] req_seq_q;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      req_valid[c] = pend_q[c] || new_req_i[c];
      req_len[c] = pend_q[c] ? pend_len_q[c] : LenW'((5'd1 << new_len_log_i[c]) - 1'b1);
      req[c].addr = addr_t'({3'(c), req_seq_q[c], req_len[c], 12'h000});
      req[c].len = BurstLenW'(req_len[c]);
      req[c].narrow = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      req_seq_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        pend_q[c] <= req_valid[c] && !req_ready[c];
        pend_len_q[c] <= req_len[c];
        if (req_valid[c] && req_ready[c]) req_seq_q[c] <= req_seq_q[c] + 1'b1;
      end
    end
  end

  // DUT
  logic arvalid, rready, err_valid, idle;
  logic [AxiIdW-1:0] arid;
  addr_t araddr, err_addr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [AxiDataW-1:0] rdata;
  logic rlast;
  client_e err_client;

  dgs_mem_rd dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready_i),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_rvalid_i (rvalid_i),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (AxiIdW'(rid_i)),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (2'b00),
      .m_axi_rlast_i  (rlast),
      .rd_req_valid_i (req_valid),
      .rd_req_ready_o (req_ready),
      .rd_req_i       (req),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready_i),
      .rd_beat_o      (rd_beat),
      .weight_i       (weight),
      .err_valid_o    (err_valid),
      .err_client_o   (err_client),
      .err_addr_o     (err_addr),
      .stop_i         (1'b0),
      .idle_o         (idle)
  );

  // MEMORY, answers the IDs in flight in any order and interleaved, beat by beat
  logic [IdCount-1:0] flight_q;
  logic [IdCount-1:0][LenW-1:0] flight_len_q, flight_beat_q;
  logic [IdCount-1:0][TagW-1:0] flight_tag_q;  // client, sequence number and length
  logic ar_take, r_take;

  assign ar_take = arvalid && arready_i;
  assign r_take  = rvalid_i && rready;
  assign rdata   = AxiDataW'({flight_tag_q[rid_i], flight_beat_q[rid_i]});
  assign rlast   = (flight_beat_q[rid_i] == flight_len_q[rid_i]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      if (r_take) begin
        flight_beat_q[rid_i] <= flight_beat_q[rid_i] + 1'b1;
        if (rlast) flight_q[rid_i] <= 1'b0;
      end
      if (ar_take) begin
        flight_q[arid[IdxW-1:0]] <= 1'b1;
        flight_len_q[arid[IdxW-1:0]] <= LenW'(arlen);
        flight_beat_q[arid[IdxW-1:0]] <= '0;
        flight_tag_q[arid[IdxW-1:0]] <= araddr[12+:TagW];
      end
    end
  end

  // Requests follow the port's rules, the writer reads nothing
  always_comb begin
    if (!started_q) assume (!rst_ni);
    for (int c = 0; c < NumClients; c++) begin
      assume (new_len_log_i[c] <= 3'd4);
      if (new_req_i[c]) assume (rst_ni);
    end
    assume (!new_req_i[ClientWriter]);
    if (rvalid_i) assume (rst_ni && flight_q[rid_i]);
  end

  // SHARE SLOTS
  // Each grant reserves the next len + 1 slots of the client's share, counted here from the
  // request lengths alone. A beat must fill the slot of its own request and beat number, which
  // is the fill rule that the reorder buffer proof assumes.
  localparam int unsigned SlotW = 8;
  localparam int unsigned Depth = 1 << SeqW;
  localparam int unsigned ShareBeats[NumClients] = '{256, 256, 128, 128, 0};

  logic [NumClients-1:0][SlotW-1:0] next_slot_q;
  logic [NumClients-1:0][Depth-1:0][SlotW-1:0] first_slot_q;

  function automatic logic [SlotW-1:0] slot_after(input int client, input logic [SlotW-1:0] slot,
                                                  input logic [LenW:0] beats);
    logic [SlotW:0] sum;
    sum = (SlotW + 1)'(slot) + (SlotW + 1)'(beats);
    if (sum >= (SlotW + 1)'(ShareBeats[client])) sum -= (SlotW + 1)'(ShareBeats[client]);
    return SlotW'(sum);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_slot_q <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        if (req_valid[c] && req_ready[c]) begin
          first_slot_q[c][req_seq_q[c]] <= next_slot_q[c];
          next_slot_q[c] <= slot_after(c, next_slot_q[c], (LenW + 1)'(req_len[c]) + 1'b1);
        end
      end
    end
  end

  // Beat in the fill stage, named by the tag the memory returned with it
  logic [SeqW-1:0] fill_seq;
  logic [LenW-1:0] fill_len, fill_beat;
  logic [2:0] fill_client;
  logic [SlotW-1:0] fill_expect;

  assign {fill_client, fill_seq, fill_len} = dut.r1_beat_q.data[LenW+:TagW];
  assign fill_beat = dut.r1_beat_q.data[LenW-1:0];
  assign fill_expect = slot_after(
      int'(fill_client), first_slot_q[fill_client][fill_seq], (LenW + 1)'(fill_beat)
  );

  // IDs used before, and the fill of a request while an earlier one of its client is open
  logic [IdCount-1:0] used_q;
  logic [NumClients-1:0][SeqW-1:0] done_seq_q;  // requests whose last beat was filled

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      done_seq_q <= '0;
    end else begin
      if (ar_take) used_q[arid[IdxW-1:0]] <= 1'b1;
      if (dut.r1_valid_q && dut.r1_beat_q.last)
        done_seq_q[fill_client] <= done_seq_q[fill_client] + 1'b1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && started_q) begin
      if (ar_take) assert (!flight_q[arid[IdxW-1:0]] && (arid[AxiIdW-1:IdxW] == '0));
      assert (!err_valid);
      if (dut.r1_valid_q) begin
        assert (dut.r1_client_q == fill_client);
        assert (dut.r1_slot_q == fill_expect);
        assert (dut.r1_beat_q.last == (fill_beat == fill_len));
        assert (fill_seq != req_seq_q[fill_client]);
      end
      // Reach checks for the cover run
      cover (ar_take && used_q[arid[IdxW-1:0]]);
      cover (dut.r1_valid_q && fill_seq != done_seq_q[fill_client]);
    end
  end

endmodule
