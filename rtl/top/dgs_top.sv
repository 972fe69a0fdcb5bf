// Top level of the Gaussian splatting renderer.
`include "dgs_assert.svh"
`include "dgs_config.svh"

module dgs_top
  import dgs_pkg::*;
#(
    parameter int unsigned Lanes = `DGS_LANES,
    parameter int unsigned SortEntries = `DGS_SORT_ENTRIES,
    parameter int unsigned ShDegreeMax = `DGS_SH_DEGREE_MAX
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // AXI4-Lite control port
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic [  AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic [            2:0] s_axil_awprot_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    input  logic [  AxilDataW-1:0] s_axil_wdata_i,
    input  logic [AxilDataW/8-1:0] s_axil_wstrb_i,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,
    output logic [            1:0] s_axil_bresp_o,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    input  logic [  AxilAddrW-1:0] s_axil_araddr_i,
    input  logic [            2:0] s_axil_arprot_i,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    output logic [  AxilDataW-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,
    // AXI4 memory port
    output logic                   m_axi_awvalid_o,
    input  logic                   m_axi_awready_i,
    output logic [     AxiIdW-1:0] m_axi_awid_o,
    output logic [      AddrW-1:0] m_axi_awaddr_o,
    output logic [            7:0] m_axi_awlen_o,
    output logic [            2:0] m_axi_awsize_o,
    output logic [            1:0] m_axi_awburst_o,
    output logic [            3:0] m_axi_awcache_o,
    output logic [            2:0] m_axi_awprot_o,
    output logic                   m_axi_wvalid_o,
    input  logic                   m_axi_wready_i,
    output logic [   AxiDataW-1:0] m_axi_wdata_o,
    output logic [   AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                   m_axi_wlast_o,
    input  logic                   m_axi_bvalid_i,
    output logic                   m_axi_bready_o,
    input  logic [     AxiIdW-1:0] m_axi_bid_i,
    input  logic [            1:0] m_axi_bresp_i,
    output logic                   m_axi_arvalid_o,
    input  logic                   m_axi_arready_i,
    output logic [     AxiIdW-1:0] m_axi_arid_o,
    output logic [      AddrW-1:0] m_axi_araddr_o,
    output logic [            7:0] m_axi_arlen_o,
    output logic [            2:0] m_axi_arsize_o,
    output logic [            1:0] m_axi_arburst_o,
    output logic [            3:0] m_axi_arcache_o,
    output logic [            2:0] m_axi_arprot_o,
    input  logic                   m_axi_rvalid_i,
    output logic                   m_axi_rready_o,
    input  logic [     AxiIdW-1:0] m_axi_rid_i,
    input  logic [   AxiDataW-1:0] m_axi_rdata_i,
    input  logic [            1:0] m_axi_rresp_i,
    input  logic                   m_axi_rlast_i,
    output logic                   irq_o
);

  // RESET
  logic rst_n;

  dgs_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // JOB CONTROL
  job_t job;
  logic job_start;
  logic job_flush;
  logic job_done;
  logic [NumUnits-1:0] unit_idle;
  logic err_keybuf, err_internal, err_spill;
  logic mem_err, mem_err_write;
  client_e mem_err_client;
  addr_t   mem_err_addr;
  logic [NumClients-1:0][WeightW-1:0] rd_weight, wr_weight;
  logic perf_proj, perf_cull, perf_nonfinite, perf_pass1, perf_band;
  logic [3:0] perf_keys;
  logic perf_work, perf_accept, perf_pair, perf_term, perf_gather, perf_tile;

  // MEMORY CLIENTS
  logic [NumClients-1:0] rd_req_valid, rd_req_ready, rd_valid, rd_ready;
  rd_req_t  [NumClients-1:0] rd_req;
  rd_beat_t [NumClients-1:0] rd_beat;
  logic [NumClients-1:0] wr_req_valid, wr_req_ready, wr_valid, wr_ready;
  logic [NumClients-1:0] wr_resp_valid, wr_resp_err;
  wr_req_t [NumClients-1:0] wr_req;
  wr_beat_t [NumClients-1:0] wr_beat;
  logic [NumClients-1:0][WrOutstandingW-1:0] wr_outstanding;

  // UNIT STREAMS
  logic geo_valid, geo_ready, sh_valid, sh_ready;
  gauss_geo_t geo;
  gauss_sh_t  sh;
  logic proj_valid, proj_ready, color_valid, color_ready;
  proj_t  proj;
  color_t color;
  logic band_valid, band_ready, release_valid, release_half;
  band_t band;
  logic [1:0] key_valid, key_ready;
  key_tok_t [1:0] key_tok;
  logic [1:0] splat_valid, splat_ready;
  splat_tok_t [1:0] splat_tok;
  logic term_valid;
  tile_seq_t term_seq;
  logic pix_valid, pix_ready;
  pix_row_t pix;

  // Clients without a read or write side keep their request lines low
  assign rd_req_valid[ClientWriter] = 1'b0;
  assign rd_req[ClientWriter] = '0;
  assign rd_ready[ClientWriter] = 1'b1;
  assign wr_req_valid[ClientFetch] = 1'b0;
  assign wr_req[ClientFetch] = '0;
  assign wr_valid[ClientFetch] = 1'b0;
  assign wr_beat[ClientFetch] = '0;
  assign wr_req_valid[ClientSplat] = 1'b0;
  assign wr_req[ClientSplat] = '0;
  assign wr_valid[ClientSplat] = 1'b0;
  assign wr_beat[ClientSplat] = '0;

  // Lines of the unused client sides, kept for one client port shape
  logic unused_client_lines;
  assign unused_client_lines = ^{
    rd_req_ready[ClientWriter],
    rd_valid[ClientWriter],
    rd_beat[ClientWriter],
    wr_req_ready[ClientFetch],
    wr_ready[ClientFetch],
    wr_resp_valid[ClientFetch],
    wr_resp_err[ClientFetch],
    wr_outstanding[ClientFetch],
    wr_req_ready[ClientSplat],
    wr_ready[ClientSplat],
    wr_resp_valid[ClientSplat],
    wr_resp_err[ClientSplat],
    wr_outstanding[ClientSplat]
  };

  // CONTROL UNIT
  dgs_ctrl #(
      .Lanes      (Lanes),
      .SortEntries(SortEntries),
      .ShDegreeMax(ShDegreeMax)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .irq_o           (irq_o),
      .job_o           (job),
      .job_start_o     (job_start),
      .job_flush_o     (job_flush),
      .unit_idle_i     (unit_idle),
      .job_done_i      (job_done),
      .err_keybuf_i    (err_keybuf),
      .err_internal_i  (err_internal),
      .err_spill_i     (err_spill),
      .mem_err_i       (mem_err),
      .mem_err_client_i(mem_err_client),
      .mem_err_write_i (mem_err_write),
      .mem_err_addr_i  (mem_err_addr),
      .rd_weight_o     (rd_weight),
      .wr_weight_o     (wr_weight),
      .perf_proj_i     (perf_proj),
      .perf_cull_i     (perf_cull),
      .perf_nonfinite_i(perf_nonfinite),
      .perf_pass1_i    (perf_pass1),
      .perf_keys_i     (perf_keys),
      .perf_band_i     (perf_band),
      .perf_work_i     (perf_work),
      .perf_accept_i   (perf_accept),
      .perf_pair_i     (perf_pair),
      .perf_term_i     (perf_term),
      .perf_gather_i   (perf_gather),
      .perf_tile_i     (perf_tile)
  );

  // MEMORY PORT
  dgs_mem_port u_mem_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arcache_o (m_axi_arcache_o),
      .m_axi_arprot_o  (m_axi_arprot_o),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .rd_req_valid_i  (rd_req_valid),
      .rd_req_ready_o  (rd_req_ready),
      .rd_req_i        (rd_req),
      .rd_valid_o      (rd_valid),
      .rd_ready_i      (rd_ready),
      .rd_beat_o       (rd_beat),
      .wr_req_valid_i  (wr_req_valid),
      .wr_req_ready_o  (wr_req_ready),
      .wr_req_i        (wr_req),
      .wr_valid_i      (wr_valid),
      .wr_ready_o      (wr_ready),
      .wr_beat_i       (wr_beat),
      .wr_resp_valid_o (wr_resp_valid),
      .wr_resp_err_o   (wr_resp_err),
      .wr_outstanding_o(wr_outstanding),
      .rd_weight_i     (rd_weight),
      .wr_weight_i     (wr_weight),
      .job_start_i     (job_start),
      .job_flush_i     (job_flush),
      .mem_err_o       (mem_err),
      .mem_err_client_o(mem_err_client),
      .mem_err_write_o (mem_err_write),
      .mem_err_addr_o  (mem_err_addr),
      .idle_o          (unit_idle[UnitMem])
  );

  // FETCH AND UNPACK
  dgs_fetch u_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .job_i             (job),
      .job_start_i       (job_start),
      .job_flush_i       (job_flush),
      .idle_o            (unit_idle[UnitFetch]),
      .mem_rd_req_valid_o(rd_req_valid[ClientFetch]),
      .mem_rd_req_ready_i(rd_req_ready[ClientFetch]),
      .mem_rd_req_o      (rd_req[ClientFetch]),
      .mem_rd_valid_i    (rd_valid[ClientFetch]),
      .mem_rd_ready_o    (rd_ready[ClientFetch]),
      .mem_rd_beat_i     (rd_beat[ClientFetch]),
      .geo_valid_o       (geo_valid),
      .geo_ready_i       (geo_ready),
      .geo_o             (geo),
      .sh_valid_o        (sh_valid),
      .sh_ready_i        (sh_ready),
      .sh_o              (sh),
      .perf_nonfinite_o  (perf_nonfinite)
  );

  // PROJECTION
  dgs_project u_project (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .job_i       (job),
      .job_start_i (job_start),
      .job_flush_i (job_flush),
      .idle_o      (unit_idle[UnitProject]),
      .geo_valid_i (geo_valid),
      .geo_ready_o (geo_ready),
      .geo_i       (geo),
      .proj_valid_o(proj_valid),
      .proj_ready_i(proj_ready),
      .proj_o      (proj),
      .perf_proj_o (perf_proj),
      .perf_cull_o (perf_cull)
  );

  // SH COLOR
  dgs_sh #(
      .ShDegreeMax(ShDegreeMax)
  ) u_sh (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .job_i        (job),
      .job_start_i  (job_start),
      .job_flush_i  (job_flush),
      .idle_o       (unit_idle[UnitSh]),
      .sh_valid_i   (sh_valid),
      .sh_ready_o   (sh_ready),
      .sh_i         (sh),
      .color_valid_o(color_valid),
      .color_ready_i(color_ready),
      .color_o      (color)
  );

  // BINNER
  dgs_binner u_binner (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .job_i               (job),
      .job_start_i         (job_start),
      .job_flush_i         (job_flush),
      .idle_o              (unit_idle[UnitBinner]),
      .proj_valid_i        (proj_valid),
      .proj_ready_o        (proj_ready),
      .proj_i              (proj),
      .color_valid_i       (color_valid),
      .color_ready_o       (color_ready),
      .color_i             (color),
      .mem_rd_req_valid_o  (rd_req_valid[ClientBinner]),
      .mem_rd_req_ready_i  (rd_req_ready[ClientBinner]),
      .mem_rd_req_o        (rd_req[ClientBinner]),
      .mem_rd_valid_i      (rd_valid[ClientBinner]),
      .mem_rd_ready_o      (rd_ready[ClientBinner]),
      .mem_rd_beat_i       (rd_beat[ClientBinner]),
      .mem_wr_req_valid_o  (wr_req_valid[ClientBinner]),
      .mem_wr_req_ready_i  (wr_req_ready[ClientBinner]),
      .mem_wr_req_o        (wr_req[ClientBinner]),
      .mem_wr_valid_o      (wr_valid[ClientBinner]),
      .mem_wr_ready_i      (wr_ready[ClientBinner]),
      .mem_wr_beat_o       (wr_beat[ClientBinner]),
      .mem_wr_resp_valid_i (wr_resp_valid[ClientBinner]),
      .mem_wr_resp_err_i   (wr_resp_err[ClientBinner]),
      .mem_wr_outstanding_i(wr_outstanding[ClientBinner]),
      .band_valid_o        (band_valid),
      .band_ready_i        (band_ready),
      .band_o              (band),
      .release_valid_i     (release_valid),
      .release_half_i      (release_half),
      .mem_err_seen_i      (mem_err),
      .err_keybuf_o        (err_keybuf),
      .err_internal_o      (err_internal),
      .perf_pass1_o        (perf_pass1),
      .perf_keys_o         (perf_keys),
      .perf_band_o         (perf_band)
  );

  // TILE SORTER
  dgs_sorter #(
      .SortEntries(SortEntries)
  ) u_sorter (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .job_i               (job),
      .job_start_i         (job_start),
      .job_flush_i         (job_flush),
      .idle_o              (unit_idle[UnitSorter]),
      .band_valid_i        (band_valid),
      .band_ready_o        (band_ready),
      .band_i              (band),
      .release_valid_o     (release_valid),
      .release_half_o      (release_half),
      .mem_rd_req_valid_o  (rd_req_valid[ClientSorter]),
      .mem_rd_req_ready_i  (rd_req_ready[ClientSorter]),
      .mem_rd_req_o        (rd_req[ClientSorter]),
      .mem_rd_valid_i      (rd_valid[ClientSorter]),
      .mem_rd_ready_o      (rd_ready[ClientSorter]),
      .mem_rd_beat_i       (rd_beat[ClientSorter]),
      .mem_wr_req_valid_o  (wr_req_valid[ClientSorter]),
      .mem_wr_req_ready_i  (wr_req_ready[ClientSorter]),
      .mem_wr_req_o        (wr_req[ClientSorter]),
      .mem_wr_valid_o      (wr_valid[ClientSorter]),
      .mem_wr_ready_i      (wr_ready[ClientSorter]),
      .mem_wr_beat_o       (wr_beat[ClientSorter]),
      .mem_wr_resp_valid_i (wr_resp_valid[ClientSorter]),
      .mem_wr_resp_err_i   (wr_resp_err[ClientSorter]),
      .mem_wr_outstanding_i(wr_outstanding[ClientSorter]),
      .key_valid_o         (key_valid),
      .key_ready_i         (key_ready),
      .key_tok_o           (key_tok),
      .term_valid_i        (term_valid),
      .term_seq_i          (term_seq),
      .err_spill_o         (err_spill)
  );

  // SPLAT FETCH
  dgs_splat_fetch u_splat_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .job_i             (job),
      .job_start_i       (job_start),
      .job_flush_i       (job_flush),
      .idle_o            (unit_idle[UnitSplat]),
      .key_valid_i       (key_valid),
      .key_ready_o       (key_ready),
      .key_tok_i         (key_tok),
      .mem_rd_req_valid_o(rd_req_valid[ClientSplat]),
      .mem_rd_req_ready_i(rd_req_ready[ClientSplat]),
      .mem_rd_req_o      (rd_req[ClientSplat]),
      .mem_rd_valid_i    (rd_valid[ClientSplat]),
      .mem_rd_ready_o    (rd_ready[ClientSplat]),
      .mem_rd_beat_i     (rd_beat[ClientSplat]),
      .splat_valid_o     (splat_valid),
      .splat_ready_i     (splat_ready),
      .splat_tok_o       (splat_tok),
      .term_valid_i      (term_valid),
      .term_seq_i        (term_seq),
      .perf_gather_o     (perf_gather)
  );

  // SETUP AND BLEND ARRAY
  dgs_raster #(
      .Lanes(Lanes)
  ) u_raster (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .job_i        (job),
      .job_start_i  (job_start),
      .job_flush_i  (job_flush),
      .idle_o       (unit_idle[UnitRaster]),
      .splat_valid_i(splat_valid),
      .splat_ready_o(splat_ready),
      .splat_tok_i  (splat_tok),
      .term_valid_o (term_valid),
      .term_seq_o   (term_seq),
      .pix_valid_o  (pix_valid),
      .pix_ready_i  (pix_ready),
      .pix_o        (pix),
      .perf_work_o  (perf_work),
      .perf_accept_o(perf_accept),
      .perf_pair_o  (perf_pair),
      .perf_term_o  (perf_term)
  );

  // TILE WRITER
  dgs_tile_writer u_tile_writer (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .job_i               (job),
      .job_start_i         (job_start),
      .job_flush_i         (job_flush),
      .idle_o              (unit_idle[UnitWriter]),
      .pix_valid_i         (pix_valid),
      .pix_ready_o         (pix_ready),
      .pix_i               (pix),
      .mem_wr_req_valid_o  (wr_req_valid[ClientWriter]),
      .mem_wr_req_ready_i  (wr_req_ready[ClientWriter]),
      .mem_wr_req_o        (wr_req[ClientWriter]),
      .mem_wr_valid_o      (wr_valid[ClientWriter]),
      .mem_wr_ready_i      (wr_ready[ClientWriter]),
      .mem_wr_beat_o       (wr_beat[ClientWriter]),
      .mem_wr_resp_valid_i (wr_resp_valid[ClientWriter]),
      .mem_wr_resp_err_i   (wr_resp_err[ClientWriter]),
      .mem_wr_outstanding_i(wr_outstanding[ClientWriter]),
      .job_done_o          (job_done),
      .perf_tile_o         (perf_tile)
  );

  `DGS_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_n)
  `DGS_ASSERT_NEVER(start_while_flush, job_start && job_flush, clk_i, rst_n)

endmodule
