// AXI4 manager shared by the five memory clients.
`include "dgs_assert.svh"

module dgs_mem_port (
    input logic clk_i,
    input logic rst_ni,
    // AXI4 manager
    output logic m_axi_awvalid_o,
    input logic m_axi_awready_i,
    output logic [dgs_pkg::AxiIdW-1:0] m_axi_awid_o,
    output dgs_pkg::addr_t m_axi_awaddr_o,
    output logic [7:0] m_axi_awlen_o,
    output logic [2:0] m_axi_awsize_o,
    output logic [1:0] m_axi_awburst_o,
    output logic [3:0] m_axi_awcache_o,
    output logic [2:0] m_axi_awprot_o,
    output logic m_axi_wvalid_o,
    input logic m_axi_wready_i,
    output logic [dgs_pkg::AxiDataW-1:0] m_axi_wdata_o,
    output logic [dgs_pkg::AxiStrbW-1:0] m_axi_wstrb_o,
    output logic m_axi_wlast_o,
    input logic m_axi_bvalid_i,
    output logic m_axi_bready_o,
    input logic [dgs_pkg::AxiIdW-1:0] m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,
    output logic m_axi_arvalid_o,
    input logic m_axi_arready_i,
    output logic [dgs_pkg::AxiIdW-1:0] m_axi_arid_o,
    output dgs_pkg::addr_t m_axi_araddr_o,
    output logic [7:0] m_axi_arlen_o,
    output logic [2:0] m_axi_arsize_o,
    output logic [1:0] m_axi_arburst_o,
    output logic [3:0] m_axi_arcache_o,
    output logic [2:0] m_axi_arprot_o,
    input logic m_axi_rvalid_i,
    output logic m_axi_rready_o,
    input logic [dgs_pkg::AxiIdW-1:0] m_axi_rid_i,
    input logic [dgs_pkg::AxiDataW-1:0] m_axi_rdata_i,
    input logic [1:0] m_axi_rresp_i,
    input logic m_axi_rlast_i,
    // clients, indexed by dgs_pkg::client_e
    input logic [dgs_pkg::NumClients-1:0] rd_req_valid_i,
    output logic [dgs_pkg::NumClients-1:0] rd_req_ready_o,
    input dgs_pkg::rd_req_t [dgs_pkg::NumClients-1:0] rd_req_i,
    output logic [dgs_pkg::NumClients-1:0] rd_valid_o,
    input logic [dgs_pkg::NumClients-1:0] rd_ready_i,
    output dgs_pkg::rd_beat_t [dgs_pkg::NumClients-1:0] rd_beat_o,
    input logic [dgs_pkg::NumClients-1:0] wr_req_valid_i,
    output logic [dgs_pkg::NumClients-1:0] wr_req_ready_o,
    input dgs_pkg::wr_req_t [dgs_pkg::NumClients-1:0] wr_req_i,
    input logic [dgs_pkg::NumClients-1:0] wr_valid_i,
    output logic [dgs_pkg::NumClients-1:0] wr_ready_o,
    input dgs_pkg::wr_beat_t [dgs_pkg::NumClients-1:0] wr_beat_i,
    output logic [dgs_pkg::NumClients-1:0] wr_resp_valid_o,
    output logic [dgs_pkg::NumClients-1:0] wr_resp_err_o,
    output logic [dgs_pkg::NumClients-1:0][dgs_pkg::WrOutstandingW-1:0] wr_outstanding_o,
    // weights and error capture
    input logic [dgs_pkg::NumClients-1:0][dgs_pkg::WeightW-1:0] rd_weight_i,
    input logic [dgs_pkg::NumClients-1:0][dgs_pkg::WeightW-1:0] wr_weight_i,
    input logic job_start_i,
    input logic job_flush_i,
    output logic mem_err_o,
    output dgs_pkg::client_e mem_err_client_o,
    output logic mem_err_write_o,
    output dgs_pkg::addr_t mem_err_addr_o,
    output logic idle_o
);

  import dgs_pkg::*;

  logic rd_err_valid, wr_err_valid;
  client_e rd_err_client, wr_err_client;
  addr_t rd_err_addr, wr_err_addr;
  logic rd_idle, wr_idle;

  // READS
  dgs_mem_rd u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (rd_req_ready_o),
      .rd_req_i       (rd_req_i),
      .rd_valid_o     (rd_valid_o),
      .rd_ready_i     (rd_ready_i),
      .rd_beat_o      (rd_beat_o),
      .weight_i       (rd_weight_i),
      .err_valid_o    (rd_err_valid),
      .err_client_o   (rd_err_client),
      .err_addr_o     (rd_err_addr),
      .stop_i         (job_flush_i),
      .idle_o         (rd_idle)
  );

  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o  = 3'b000;

  // WRITES
  dgs_mem_wr u_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .wr_req_valid_i  (wr_req_valid_i),
      .wr_req_ready_o  (wr_req_ready_o),
      .wr_req_i        (wr_req_i),
      .wr_valid_i      (wr_valid_i),
      .wr_ready_o      (wr_ready_o),
      .wr_beat_i       (wr_beat_i),
      .wr_resp_valid_o (wr_resp_valid_o),
      .wr_resp_err_o   (wr_resp_err_o),
      .wr_outstanding_o(wr_outstanding_o),
      .weight_i        (wr_weight_i),
      .err_valid_o     (wr_err_valid),
      .err_client_o    (wr_err_client),
      .err_addr_o      (wr_err_addr),
      .stop_i          (job_flush_i),
      .idle_o          (wr_idle)
  );

  assign m_axi_awsize_o  = 3'd6;
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o  = 3'b000;

  // FAILED TRANSFERS
  // One pulse per failed read beat or write response, the read first when
  // both fail in one clock, so that the control unit can capture again after
  // a clear in the middle of a job.
  logic err_q;
  client_e err_client_q;
  logic err_write_q;
  addr_t err_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= 1'b0;
      err_client_q <= ClientFetch;
      err_write_q <= 1'b0;
      err_addr_q <= '0;
    end else begin
      err_q <= rd_err_valid || wr_err_valid;
      if (rd_err_valid || wr_err_valid) begin
        err_client_q <= rd_err_valid ? rd_err_client : wr_err_client;
        err_write_q <= !rd_err_valid;
        err_addr_q <= rd_err_valid ? rd_err_addr : wr_err_addr;
      end
    end
  end

  assign mem_err_o = err_q;
  assign mem_err_client_o = err_client_q;
  assign mem_err_write_o = err_write_q;
  assign mem_err_addr_o = err_addr_q;

  assign idle_o = rd_idle && wr_idle;

  `DGS_ASSERT(err_follows_transfer, $past(rd_err_valid || wr_err_valid) == err_q, clk_i, rst_ni)
  `DGS_ASSERT(err_read_first, $past(rd_err_valid) |-> (err_q && !err_write_q), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(start_while_busy, job_start_i && !idle_o, clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(idle_known, idle_o, clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(arvalid_known, m_axi_arvalid_o, clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(awvalid_known, m_axi_awvalid_o, clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(wvalid_known, m_axi_wvalid_o, clk_i, rst_ni)

endmodule
