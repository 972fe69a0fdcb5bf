// Read side of the memory port: ID pool, AR issue and the reorder buffer shares.
`include "dgs_assert.svh"

module dgs_mem_rd
  import dgs_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // AXI4 AR and R
    output logic                                   m_axi_arvalid_o,
    input  logic                                   m_axi_arready_i,
    output logic     [    AxiIdW-1:0]              m_axi_arid_o,
    output addr_t                                  m_axi_araddr_o,
    output logic     [           7:0]              m_axi_arlen_o,
    output logic     [           2:0]              m_axi_arsize_o,
    input  logic                                   m_axi_rvalid_i,
    output logic                                   m_axi_rready_o,
    input  logic     [    AxiIdW-1:0]              m_axi_rid_i,
    input  logic     [  AxiDataW-1:0]              m_axi_rdata_i,
    input  logic     [           1:0]              m_axi_rresp_i,
    input  logic                                   m_axi_rlast_i,
    // clients
    input  logic     [NumClients-1:0]              rd_req_valid_i,
    output logic     [NumClients-1:0]              rd_req_ready_o,
    input  rd_req_t  [NumClients-1:0]              rd_req_i,
    output logic     [NumClients-1:0]              rd_valid_o,
    input  logic     [NumClients-1:0]              rd_ready_i,
    output rd_beat_t [NumClients-1:0]              rd_beat_o,
    input  logic     [NumClients-1:0][WeightW-1:0] weight_i,
    // error beats
    output logic                                   err_valid_o,
    output client_e                                err_client_o,
    output addr_t                                  err_addr_o,
    // job stop, for the request checks
    input  logic                                   stop_i,
    output logic                                   idle_o
);

  // Share depth per client in beats, in whole 128-word register files
  localparam int unsigned RobBeats[NumClients] = '{256, 256, 128, 128, 0};
  localparam int unsigned SlotW = 8;
  localparam int unsigned FreeW = 9;
  localparam int unsigned IdCount = MaxReadsInFlight;
  localparam int unsigned IdxW = $clog2(IdCount);
  localparam int unsigned BurstBeatsW = 5;
  localparam int unsigned BeatIdxW = 4;
  localparam int unsigned ClientW = 3;
  localparam int unsigned SizeFull = 6;
  localparam int unsigned SizeNarrow = 5;
  localparam int unsigned ArDepth = 4;

  typedef struct packed {
    logic [IdxW-1:0]     id;
    addr_t               addr;
    logic [BeatIdxW-1:0] len;
    logic                narrow;
  } ar_entry_t;

  // REQUEST ARBITRATION
  logic [NumClients-1:0] eligible, grant;
  logic [ClientW-1:0] grant_idx;
  logic grant_valid;
  logic [NumClients-1:0][SlotW-1:0] alloc_slot;
  logic [NumClients-1:0][FreeW-1:0] rob_free;
  logic [NumClients-1:0] rob_empty;
  logic [IdCount-1:0] id_free_d, id_free_q;
  logic [IdxW-1:0] alloc_id;
  logic id_available;
  logic ar_room;
  logic ar_fifo_valid;
  ar_entry_t ar_in, ar_out;
  logic [$clog2(ArDepth+1)-1:0] ar_count;
  logic ar_in_ready;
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

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      eligible[c] = active_q && rd_req_valid_i[c] && (RobBeats[c] != 0) && id_available && ar_room &&
          (rob_free[c] >= FreeW'(rd_req_i[c].len) + 1'b1);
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

  assign rd_req_ready_o = grant;

  // Each client's request and share slot are registered as they stand, and the
  // issue stage selects the granted one behind the registers. The grant, which
  // a request length reaches through the share check and the arbiter, then
  // only has to reach the one-hot grant register in its clock.
  rd_req_t [NumClients-1:0] req_q;
  logic [NumClients-1:0][SlotW-1:0] slot_q;

  always_ff @(posedge clk_i) begin
    slot_q <= alloc_slot;
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (rd_req_valid_i[c]) begin
        req_q[c] <= rd_req_i[c];
      end
    end
  end

  // ID POOL, lowest free ID found by a tree of IdxW levels
  function automatic logic [IdxW:0] first_free(logic [IdCount-1:0] free);
    logic [IdCount-1:0] found;
    logic [IdCount-1:0][IdxW-1:0] index;
    found = free;
    for (int unsigned i = 0; i < IdCount; i++) begin
      index[i] = IdxW'(i);
    end
    for (int unsigned level = 1; level <= IdxW; level++) begin
      for (int unsigned i = 0; i < (IdCount >> level); i++) begin
        index[i] = found[2*i] ? index[2*i] : index[2*i+1];
        found[i] = found[2*i] || found[2*i+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  assign {id_available, alloc_id} = first_free(id_free_q);

  // ISSUE STAGE, the table, the address RAM and the AR queue are written one clock after the grant
  logic issue_valid_q;
  logic [IdxW-1:0] issue_id_q;
  logic [ClientW-1:0] issue_client_q;
  logic [NumClients-1:0] issue_grant_q;
  logic [SlotW-1:0] issue_slot;
  rd_req_t issue_req;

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
      issue_id_q <= alloc_id;
      issue_client_q <= grant_idx;
    end
  end

  always_comb begin
    issue_req  = '0;
    issue_slot = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      issue_req  = issue_req | (issue_grant_q[c] ? req_q[c] : '0);
      issue_slot = issue_slot | (issue_grant_q[c] ? slot_q[c] : '0);
    end
  end

  // ID TABLE
  logic [IdCount-1:0][ClientW-1:0] id_client_q;
  logic [IdCount-1:0][SlotW-1:0] id_slot_q;
  logic [IdCount-1:0][BeatIdxW-1:0] id_len_q;
  logic [IdCount-1:0][BeatIdxW-1:0] id_beat_q;

  // AR QUEUE, with room for the request in the issue stage
  assign ar_in = '{
          id: issue_id_q,
          addr: issue_req.addr,
          len: BeatIdxW'(issue_req.len),
          narrow: issue_req.narrow
      };
  assign ar_room = (int'(ar_count) + int'(issue_valid_q)) < ArDepth;

  dgs_fifo #(
      .Width($bits(ar_entry_t)),
      .Depth(ArDepth)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (issue_valid_q),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_in),
      .out_valid_o(ar_fifo_valid),
      .out_ready_i(m_axi_arready_i),
      .out_data_o (ar_out),
      .count_o    (ar_count)
  );

  assign m_axi_arvalid_o = ar_fifo_valid;
  assign m_axi_arid_o = AxiIdW'(ar_out.id);
  assign m_axi_araddr_o = ar_out.addr;
  assign m_axi_arlen_o = 8'(ar_out.len);
  assign m_axi_arsize_o = ar_out.narrow ? 3'(SizeNarrow) : 3'(SizeFull);

  // Every beat has a reserved slot, so R is never stalled
  assign m_axi_rready_o = active_q;

  // REQUEST ADDRESS PER ID, read back for error capture
  addr_t id_addr;

  dgs_ram_1r1w #(
      .Width(AddrW),
      .Depth(IdCount)
  ) u_addr_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (issue_valid_q),
      .waddr_i(issue_id_q),
      .wdata_i(issue_req.addr),
      .re_i   (m_axi_rvalid_i && active_q),
      .raddr_i(m_axi_rid_i[IdxW-1:0]),
      .rdata_o(id_addr)
  );

  // R STAGE 0, registered beat
  logic r0_valid_q;
  logic [IdxW-1:0] r0_id_q;
  logic [AxiDataW-1:0] r0_data_q;
  logic r0_err_q;
  logic r0_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r0_valid_q <= 1'b0;
    end else begin
      r0_valid_q <= m_axi_rvalid_i && active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && active_q) begin
      r0_id_q   <= m_axi_rid_i[IdxW-1:0];
      r0_data_q <= m_axi_rdata_i;
      r0_err_q  <= m_axi_rresp_i[1];
      r0_last_q <= m_axi_rlast_i;
    end
  end

  // R STAGE 0, table lookup
  logic [ClientW-1:0] r0_client;
  logic [SlotW-1:0] r0_slot, r0_slot_next;
  logic r0_final;

  always_comb begin
    r0_client = id_client_q[r0_id_q];
    r0_slot = id_slot_q[r0_id_q];
    r0_final = (id_beat_q[r0_id_q] == id_len_q[r0_id_q]);
    r0_slot_next = r0_slot + 1'b1;
    for (int unsigned c = 0; c < NumClients; c++) begin
      if ((r0_client == ClientW'(c)) && (RobBeats[c] != 0) && (r0_slot == SlotW'(RobBeats[c] - 1)))
      begin
        r0_slot_next = '0;
      end
    end
  end

  always_comb begin
    id_free_d = id_free_q;
    if (grant_valid) begin
      id_free_d[alloc_id] = 1'b0;
    end
    if (r0_valid_q && r0_final) begin
      id_free_d[r0_id_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_free_q <= '1;
    end else begin
      id_free_q <= id_free_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid_q) begin
      id_client_q[issue_id_q] <= issue_client_q;
      id_slot_q[issue_id_q] <= issue_slot;
      id_len_q[issue_id_q] <= BeatIdxW'(issue_req.len);
      id_beat_q[issue_id_q] <= '0;
    end
    if (r0_valid_q) begin
      id_slot_q[r0_id_q] <= r0_slot_next;
      id_beat_q[r0_id_q] <= id_beat_q[r0_id_q] + 1'b1;
    end
  end

  // R STAGE 1, write into the client's share
  logic r1_valid_q;
  logic [ClientW-1:0] r1_client_q;
  logic [SlotW-1:0] r1_slot_q;
  rd_beat_t r1_beat_q;
  addr_t r1_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= r0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r0_valid_q) begin
      r1_client_q <= r0_client;
      r1_slot_q   <= r0_slot;
      r1_beat_q   <= '{data: r0_data_q, last: r0_final, err: r0_err_q};
      r1_addr_q   <= id_addr;
    end
  end

  assign err_valid_o  = r1_valid_q && r1_beat_q.err;
  assign err_client_o = client_e'(r1_client_q);
  assign err_addr_o   = r1_addr_q;

  // SHARES
  for (genvar c = 0; c < NumClients; c++) begin : g_share
    if (RobBeats[c] != 0) begin : g_rob
      localparam int unsigned ShareSlotW = $clog2(RobBeats[c]);
      localparam int unsigned ShareFreeW = $clog2(RobBeats[c] + 1);
      logic [ShareSlotW-1:0] share_alloc;
      logic [ShareFreeW-1:0] share_free;

      dgs_mem_rob #(
          .Beats(RobBeats[c])
      ) u_rob (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .reserve_i      (grant[c]),
          .reserve_beats_i(BurstBeatsW'(rd_req_i[c].len) + 1'b1),
          .alloc_slot_o   (share_alloc),
          .free_o         (share_free),
          .fill_i         (r1_valid_q && (r1_client_q == ClientW'(c))),
          .fill_slot_i    (ShareSlotW'(r1_slot_q)),
          .fill_beat_i    (r1_beat_q),
          .rd_valid_o     (rd_valid_o[c]),
          .rd_ready_i     (rd_ready_i[c]),
          .rd_beat_o      (rd_beat_o[c]),
          .empty_o        (rob_empty[c])
      );

      assign alloc_slot[c] = SlotW'(share_alloc);
      assign rob_free[c]   = FreeW'(share_free);
    end else begin : g_none
      assign alloc_slot[c] = '0;
      assign rob_free[c]   = '0;
      assign rob_empty[c]  = 1'b1;
      assign rd_valid_o[c] = 1'b0;
      assign rd_beat_o[c]  = '0;
    end
  end

  assign idle_o = (id_free_q == '1) && !issue_valid_q && (ar_count == '0) && !r0_valid_q && !r1_valid_q &&
      (rob_empty == '1);

  // The writer has no read side, and bit 0 of RRESP only tells EXOKAY from OKAY
  assign unused_inputs = ^{m_axi_rresp_i[0], rd_ready_i[ClientWriter]};

  // CHECKS
  // Splat fetch withdraws an offered read at a stop, every other client holds it
  localparam logic [NumClients-1:0] StopWithdraw = NumClients'(1) << ClientSplat;

  for (genvar c = 0; c < NumClients; c++) begin : g_client_checks
    `DGS_ASSERT_HANDSHAKE_STOP(client_req, rd_req_valid_i[c], rd_req_ready_o[c], rd_req_i[c],
                               stop_i && StopWithdraw[c], clk_i, rst_ni)
    `DGS_ASSERT(req_len_legal,
                rd_req_valid_i[c] |-> (rd_req_i[c].len inside {8'd0, 8'd1, 8'd3, 8'd7, 8'd15}),
                clk_i, rst_ni)
    `DGS_ASSERT(req_aligned,
                (rd_req_valid_i[c] && !rd_req_i[c].narrow) |->
                ((rd_req_i[c].addr[11:0] & {2'b00, rd_req_i[c].len[3:0], 6'h3f}) == '0),
                clk_i, rst_ni)
    `DGS_ASSERT(narrow_single,
                (rd_req_valid_i[c] && rd_req_i[c].narrow) |->
                ((rd_req_i[c].len == '0) && (rd_req_i[c].addr[4:0] == '0)),
                clk_i, rst_ni)
    `DGS_ASSERT_NEVER(no_share, rd_req_valid_i[c] && (RobBeats[c] == 0), clk_i, rst_ni)
  end

  `DGS_ASSERT_HANDSHAKE(axi_ar, m_axi_arvalid_o, m_axi_arready_i, {
                        m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o}, clk_i, rst_ni)
  `DGS_ASSERT(
      ar_no_4k_cross,
      m_axi_arvalid_o |-> ((13'(m_axi_araddr_o[11:0]) + ((13'(m_axi_arlen_o) + 13'd1) << m_axi_arsize_o)) <= 13'h1000),
      clk_i, rst_ni)
  `DGS_ASSERT(
      ar_aligned,
      m_axi_arvalid_o |-> ((m_axi_araddr_o[11:0] & (((12'(m_axi_arlen_o) + 12'd1) << m_axi_arsize_o) - 12'd1)) == '0),
      clk_i, rst_ni)
  `DGS_ASSERT(rid_in_flight, r0_valid_q |-> !id_free_q[r0_id_q], clk_i, rst_ni)
  `DGS_ASSERT(rid_width, (m_axi_rvalid_i && active_q) |-> (m_axi_rid_i[AxiIdW-1:IdxW] == '0),
              clk_i, rst_ni)
  `DGS_ASSERT(rlast_matches, r0_valid_q |-> (r0_last_q == r0_final), clk_i, rst_ni)
  `DGS_ASSERT(alloc_id_free, grant_valid |-> id_free_q[alloc_id], clk_i, rst_ni)
  `DGS_ASSERT(ar_push_room, issue_valid_q |-> ar_in_ready, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(issue_table_clash, issue_valid_q && r0_valid_q && (issue_id_q == r0_id_q),
                    clk_i, rst_ni)

endmodule
