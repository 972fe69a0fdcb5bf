// Control unit: registers, job queue, sequencing, status and interrupt.
`include "dgs_assert.svh"

module dgs_ctrl #(
    parameter int unsigned Lanes = 256,
    parameter int unsigned SortEntries = 4096,
    parameter int unsigned ShDegreeMax = 3
) (
    input logic clk_i,
    input logic rst_ni,
    // AXI4-Lite subordinate
    input logic s_axil_awvalid_i,
    output logic s_axil_awready_o,
    input logic [dgs_pkg::AxilAddrW-1:0] s_axil_awaddr_i,
    input logic [2:0] s_axil_awprot_i,
    input logic s_axil_wvalid_i,
    output logic s_axil_wready_o,
    input logic [dgs_pkg::AxilDataW-1:0] s_axil_wdata_i,
    input logic [dgs_pkg::AxilDataW/8-1:0] s_axil_wstrb_i,
    output logic s_axil_bvalid_o,
    input logic s_axil_bready_i,
    output logic [1:0] s_axil_bresp_o,
    input logic s_axil_arvalid_i,
    output logic s_axil_arready_o,
    input logic [dgs_pkg::AxilAddrW-1:0] s_axil_araddr_i,
    input logic [2:0] s_axil_arprot_i,
    output logic s_axil_rvalid_o,
    input logic s_axil_rready_i,
    output logic [dgs_pkg::AxilDataW-1:0] s_axil_rdata_o,
    output logic [1:0] s_axil_rresp_o,
    output logic irq_o,
    // running job
    output dgs_pkg::job_t job_o,
    output logic job_start_o,
    output logic job_flush_o,
    input logic [dgs_pkg::NumUnits-1:0] unit_idle_i,
    input logic job_done_i,
    // job errors
    input logic err_keybuf_i,
    input logic err_internal_i,
    input logic err_spill_i,
    input logic mem_err_i,  // one clock per failed transfer
    input dgs_pkg::client_e mem_err_client_i,
    input logic mem_err_write_i,
    input dgs_pkg::addr_t mem_err_addr_i,
    // memory port weights
    output logic [dgs_pkg::NumClients-1:0][dgs_pkg::WeightW-1:0] rd_weight_o,
    output logic [dgs_pkg::NumClients-1:0][dgs_pkg::WeightW-1:0] wr_weight_o,
    // performance events
    input logic perf_proj_i,
    input logic perf_cull_i,
    input logic perf_nonfinite_i,
    input logic perf_pass1_i,
    input logic [3:0] perf_keys_i,
    input logic perf_band_i,
    input logic perf_work_i,
    input logic perf_accept_i,
    input logic perf_pair_i,
    input logic perf_term_i,
    input logic perf_gather_i,
    input logic perf_tile_i
);

  import dgs_pkg::*;

  localparam int unsigned PerfCount = 13;
  localparam int unsigned StatW = 16 + 4 + 32;
  localparam int unsigned CountW = 4;

  logic wr_valid, wr_err, rd_valid, rd_err;
  logic [AxilAddrW-1:0] wr_addr, rd_addr;
  logic [AxilDataW-1:0] wr_data, rd_data;
  logic [AxilDataW/8-1:0] wr_strb;
  logic submit, abort, stat_pop, stage_write, refused;
  logic running, post, counting;
  logic [CountW-1:0] queued, unread;
  logic stat_valid;
  logic [StatW-1:0] stat_word, post_word;
  logic [PerfCount-1:0][31:0] perf;
  logic [31:0] keys_total;
  job_t staged_job, entry_job;
  logic [31:0] staged_gauss_count;
  logic staged_ok;
  logic pop, entry_valid, entry_cancel, entry_ok, entry_ready;
  logic [CountW-1:0] ready_queued;

  // CONTROL PORT
  dgs_ctrl_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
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
      .wr_valid_o      (wr_valid),
      .wr_addr_o       (wr_addr),
      .wr_data_o       (wr_data),
      .wr_strb_o       (wr_strb),
      .wr_err_i        (wr_err),
      .rd_valid_o      (rd_valid),
      .rd_addr_o       (rd_addr),
      .rd_data_i       (rd_data),
      .rd_err_i        (rd_err)
  );

  // REGISTERS
  dgs_ctrl_regs #(
      .Lanes      (Lanes),
      .SortEntries(SortEntries),
      .ShDegreeMax(ShDegreeMax)
  ) u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .wr_valid_i          (wr_valid),
      .wr_addr_i           (wr_addr),
      .wr_data_i           (wr_data),
      .wr_strb_i           (wr_strb),
      .wr_err_o            (wr_err),
      .rd_addr_i           (rd_addr),
      .rd_data_o           (rd_data),
      .rd_err_o            (rd_err),
      .submit_o            (submit),
      .abort_o             (abort),
      .stat_pop_o          (stat_pop),
      .stage_write_o       (stage_write),
      .submit_refused_i    (refused),
      .running_i           (running),
      .queued_i            (queued),
      .unread_i            (unread),
      .stat_valid_i        (stat_valid),
      .stat_word_i         (stat_word),
      .status_post_i       (post),
      .perf_i              (perf),
      .job_active_i        (counting),
      .mem_err_i           (mem_err_i),
      .mem_err_client_i    (mem_err_client_i),
      .mem_err_write_i     (mem_err_write_i),
      .mem_err_addr_i      (mem_err_addr_i),
      .staged_job_o        (staged_job),
      .staged_gauss_count_o(staged_gauss_count),
      .rd_weight_o         (rd_weight_o),
      .wr_weight_o         (wr_weight_o),
      .irq_o               (irq_o)
  );

  // PARAMETER CHECKS
  dgs_ctrl_check #(
      .ShDegreeMax(ShDegreeMax)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_i        (staged_job),
      .gauss_count_i(staged_gauss_count),
      .valid_o      (staged_ok)
  );

  // JOB QUEUE AND STATUS FIFO
  dgs_ctrl_queue u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .submit_i      (submit),
      .submit_job_i  (staged_job),
      .submit_valid_i(staged_ok),
      .refused_o     (refused),
      .abort_i       (abort),
      .pop_i         (pop),
      .entry_cancel_o(entry_cancel),
      .entry_ok_o    (entry_ok),
      .entry_job_o   (entry_job),
      .entry_valid_o (entry_valid),
      .entry_ready_o (entry_ready),
      .queued_o      (queued),
      .running_i     (running),
      .post_i        (post),
      .post_word_i   (post_word),
      .stat_pop_i    (stat_pop),
      .stat_valid_o  (stat_valid),
      .stat_word_o   (stat_word),
      .unread_o      (unread)
  );

  // SEQUENCER
  // The head is popped only once it is loaded
  assign ready_queued = entry_ready ? queued : '0;

  dgs_ctrl_seq u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .queued_i      (ready_queued),
      .pop_o         (pop),
      .entry_valid_i (entry_valid),
      .entry_cancel_i(entry_cancel),
      .entry_ok_i    (entry_ok),
      .entry_job_i   (entry_job),
      .abort_i       (abort),
      .running_o     (running),
      .post_o        (post),
      .post_word_o   (post_word),
      .job_o         (job_o),
      .job_start_o   (job_start_o),
      .job_flush_o   (job_flush_o),
      .unit_idle_i   (unit_idle_i),
      .job_done_i    (job_done_i),
      .err_keybuf_i  (err_keybuf_i),
      .err_internal_i(err_internal_i),
      .err_spill_i   (err_spill_i),
      .mem_err_i     (mem_err_i),
      .counting_o    (counting),
      .keys_i        (keys_total)
  );

  // PERFORMANCE COUNTERS
  dgs_ctrl_perf u_perf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (job_start_o),
      .count_i     (counting),
      .proj_i      (perf_proj_i),
      .cull_i      (perf_cull_i),
      .nonfinite_i (perf_nonfinite_i),
      .pass1_i     (perf_pass1_i),
      .keys_i      (perf_keys_i),
      .band_i      (perf_band_i),
      .work_i      (perf_work_i),
      .accept_i    (perf_accept_i),
      .pair_i      (perf_pair_i),
      .term_i      (perf_term_i),
      .gather_i    (perf_gather_i),
      .tile_i      (perf_tile_i),
      .count_o     (perf),
      .keys_total_o(keys_total)
  );

  // The checks are registered in two stages, and an AXI4-Lite write takes three clocks at least
  `DGS_ASSERT(staged_checks_settled, submit |-> !$past(stage_write) && !$past(stage_write, 2),
              clk_i, rst_ni)
  `DGS_ASSERT(read_strobe_single, rd_valid |=> !rd_valid, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(keys_outside_job, (perf_keys_i != '0) && !counting, clk_i, rst_ni)

endmodule
