// Control unit: registers, job queue, sequencing, status and interrupt.
`include "dgs_assert.svh"

module dgs_ctrl #(
    parameter int unsigned Lanes = 256,
    parameter int unsigned SortEntries = 4096,
    parameter int unsigned ShDegreeMax = 3
) (
    input  logic clk_i,
    input  logic rst_ni,
    // AXI4-Lite subordinate
    input  logic s_axil_awvalid_i,
    output logic s_axil_awready_o,
    input  logic [dgs_pkg::AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic [2:0] s_axil_awprot_i,
    input  logic s_axil_wvalid_i,
    output logic s_axil_wready_o,
    input  logic [dgs_pkg::AxilDataW-1:0] s_axil_wdata_i,
    input  logic [dgs_pkg::AxilDataW/8-1:0] s_axil_wstrb_i,
    output logic s_axil_bvalid_o,
    input  logic s_axil_bready_i,
    output logic [1:0] s_axil_bresp_o,
    input  logic s_axil_arvalid_i,
    output logic s_axil_arready_o,
    input  logic [dgs_pkg::AxilAddrW-1:0] s_axil_araddr_i,
    input  logic [2:0] s_axil_arprot_i,
    output logic s_axil_rvalid_o,
    input  logic s_axil_rready_i,
    output logic [dgs_pkg::AxilDataW-1:0] s_axil_rdata_o,
    output logic [1:0] s_axil_rresp_o,
    output logic irq_o,
    // running job
    output dgs_pkg::job_t job_o,
    output logic job_start_o,
    output logic job_flush_o,
    input  logic [dgs_pkg::NumUnits-1:0] unit_idle_i,
    input  logic job_done_i,
    // job errors
    input  logic err_keybuf_i,
    input  logic err_internal_i,
    input  logic err_spill_i,
    input  logic err_listcap_i,
    input  logic mem_err_i,
    input  dgs_pkg::client_e mem_err_client_i,
    input  logic mem_err_write_i,
    input  dgs_pkg::addr_t mem_err_addr_i,
    // memory port weights
    output logic [dgs_pkg::NumClients-1:0][dgs_pkg::WeightW-1:0] rd_weight_o,
    output logic [dgs_pkg::NumClients-1:0][dgs_pkg::WeightW-1:0] wr_weight_o,
    // performance events
    input  logic perf_proj_i,
    input  logic perf_cull_i,
    input  logic perf_nonfinite_i,
    input  logic perf_pass1_i,
    input  logic [3:0] perf_keys_i,
    input  logic perf_band_i,
    input  logic perf_work_i,
    input  logic perf_accept_i,
    input  logic perf_pair_i,
    input  logic perf_term_i,
    input  logic perf_gather_i,
    input  logic perf_tile_i
);

endmodule
