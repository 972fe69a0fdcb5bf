// Reset of the synthesized block from unknown state, with every control output checked.
module tb_gl_reset;
  import dgs_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 200;
  localparam int unsigned Controls = 14;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // PORTS
  // The managers stay idle and every ready of the testbench is high
  logic                 axil_awready;
  logic                 axil_wready;
  logic                 axil_bvalid;
  logic [          1:0] axil_bresp;
  logic                 axil_arready;
  logic                 axil_rvalid;
  logic [AxilDataW-1:0] axil_rdata;
  logic [          1:0] axil_rresp;
  logic                 axi_awvalid;
  logic [   AxiIdW-1:0] axi_awid;
  logic [    AddrW-1:0] axi_awaddr;
  logic [          7:0] axi_awlen;
  logic [          2:0] axi_awsize;
  logic [          1:0] axi_awburst;
  logic [          3:0] axi_awcache;
  logic [          2:0] axi_awprot;
  logic                 axi_wvalid;
  logic [ AxiDataW-1:0] axi_wdata;
  logic [ AxiStrbW-1:0] axi_wstrb;
  logic                 axi_wlast;
  logic                 axi_bready;
  logic                 axi_arvalid;
  logic [   AxiIdW-1:0] axi_arid;
  logic [    AddrW-1:0] axi_araddr;
  logic [          7:0] axi_arlen;
  logic [          2:0] axi_arsize;
  logic [          1:0] axi_arburst;
  logic [          3:0] axi_arcache;
  logic [          2:0] axi_arprot;
  logic                 axi_rready;
  logic                 irq;

  dgs_top #(
      .Lanes      (64),
      .SortEntries(1024),
      .ShDegreeMax(3)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(axil_awready),
      .s_axil_awaddr_i ('0),
      .s_axil_awprot_i ('0),
      .s_axil_wvalid_i (1'b0),
      .s_axil_wready_o (axil_wready),
      .s_axil_wdata_i  ('0),
      .s_axil_wstrb_i  ('0),
      .s_axil_bvalid_o (axil_bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_bresp_o  (axil_bresp),
      .s_axil_arvalid_i(1'b0),
      .s_axil_arready_o(axil_arready),
      .s_axil_araddr_i ('0),
      .s_axil_arprot_i ('0),
      .s_axil_rvalid_o (axil_rvalid),
      .s_axil_rready_i (1'b1),
      .s_axil_rdata_o  (axil_rdata),
      .s_axil_rresp_o  (axil_rresp),
      .m_axi_awvalid_o (axi_awvalid),
      .m_axi_awready_i (1'b1),
      .m_axi_awid_o    (axi_awid),
      .m_axi_awaddr_o  (axi_awaddr),
      .m_axi_awlen_o   (axi_awlen),
      .m_axi_awsize_o  (axi_awsize),
      .m_axi_awburst_o (axi_awburst),
      .m_axi_awcache_o (axi_awcache),
      .m_axi_awprot_o  (axi_awprot),
      .m_axi_wvalid_o  (axi_wvalid),
      .m_axi_wready_i  (1'b1),
      .m_axi_wdata_o   (axi_wdata),
      .m_axi_wstrb_o   (axi_wstrb),
      .m_axi_wlast_o   (axi_wlast),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (axi_bready),
      .m_axi_bid_i     ('0),
      .m_axi_bresp_i   ('0),
      .m_axi_arvalid_o (axi_arvalid),
      .m_axi_arready_i (1'b1),
      .m_axi_arid_o    (axi_arid),
      .m_axi_araddr_o  (axi_araddr),
      .m_axi_arlen_o   (axi_arlen),
      .m_axi_arsize_o  (axi_arsize),
      .m_axi_arburst_o (axi_arburst),
      .m_axi_arcache_o (axi_arcache),
      .m_axi_arprot_o  (axi_arprot),
      .m_axi_rvalid_i  (1'b0),
      .m_axi_rready_o  (axi_rready),
      .m_axi_rid_i     ('0),
      .m_axi_rdata_i   ('0),
      .m_axi_rresp_i   ('0),
      .m_axi_rlast_i   (1'b0),
      .irq_o           (irq)
  );

  // CONTROL OUTPUTS
  logic [Controls-1:0] controls;
  string names[Controls] = '{
      "s_axil_awready_o",
      "s_axil_wready_o",
      "s_axil_bvalid_o",
      "s_axil_bresp_o",
      "s_axil_arready_o",
      "s_axil_rvalid_o",
      "s_axil_rresp_o",
      "m_axi_awvalid_o",
      "m_axi_wvalid_o",
      "m_axi_wlast_o",
      "m_axi_bready_o",
      "m_axi_arvalid_o",
      "m_axi_rready_o",
      "irq_o"
  };

  // Two-bit response codes count as known when both bits are
  assign controls = {
    axil_awready,
    axil_wready,
    axil_bvalid,
    ^axil_bresp,
    axil_arready,
    axil_rvalid,
    ^axil_rresp,
    axi_awvalid,
    axi_wvalid,
    axi_wlast,
    axi_bready,
    axi_arvalid,
    axi_rready,
    irq
  };

  // Data outputs are counted, not checked, because RAM contents are unknown until written
  logic [$bits(axil_rdata)+$bits(axi_awaddr)+$bits(axi_araddr)+$bits(axi_wdata)-1:0] data;
  assign data = {axil_rdata, axi_awaddr, axi_araddr, axi_wdata};

  // CHECK
  int errors = 0;
  int unknown_in_reset = 0;

  initial begin : main
    repeat (ResetCycles) @(negedge clk);
    for (int i = 0; i < Controls; i++) begin
      if ($isunknown(controls[Controls-1-i])) unknown_in_reset++;
    end
    rst_n = 1'b1;
    @(posedge clk);

    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      for (int i = 0; i < Controls; i++) begin
        if ($isunknown(controls[Controls-1-i])) begin
          errors++;
          if (errors <= 20) $error("clock %0d after reset: %s is unknown", cycle + 1, names[i]);
        end
      end
    end

    $display("%0d control outputs unknown at the end of reset, %0d unknown data bits after it",
             unknown_in_reset, $countbits(data, 1'bx, 1'bz));
    if (errors != 0) $fatal(1, "TEST gl_reset: FAIL, %0d unknown control samples", errors);
    $display("TEST gl_reset: PASS, %0d control outputs known for %0d clocks after reset", Controls,
             CheckCycles);
    $finish;
  end

endmodule
