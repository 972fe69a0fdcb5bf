// AXI4-Lite subordinate front end, one write and one read at a time.
`include "dgs_assert.svh"

module dgs_ctrl_axil
  import dgs_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // AXI4-Lite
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
    // register access
    output logic                   wr_valid_o,
    output logic [  AxilAddrW-1:0] wr_addr_o,
    output logic [  AxilDataW-1:0] wr_data_o,
    output logic [AxilDataW/8-1:0] wr_strb_o,
    input  logic                   wr_err_i,
    output logic                   rd_valid_o,
    output logic [  AxilAddrW-1:0] rd_addr_o,
    input  logic [  AxilDataW-1:0] rd_data_i,
    input  logic                   rd_err_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  logic active_q;
  logic aw_valid_q, w_valid_q, b_valid_q, ar_valid_q, r_valid_q;
  logic [AxilAddrW-1:0] aw_addr_q, ar_addr_q;
  logic [AxilDataW-1:0] w_data_q, r_data_q;
  logic [AxilDataW/8-1:0] w_strb_q;
  logic [1:0] b_resp_q, r_resp_q;
  logic aw_take, w_take, b_done, ar_take, r_done;
  logic unused_prot;

  // Readies stay low in reset and for the first clock after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // WRITE CHANNELS
  assign s_axil_awready_o = active_q && !aw_valid_q && !b_valid_q;
  assign s_axil_wready_o = active_q && !w_valid_q && !b_valid_q;
  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign b_done = s_axil_bvalid_o && s_axil_bready_i;

  assign wr_valid_o = aw_valid_q && w_valid_q;
  assign wr_addr_o = aw_addr_q;
  assign wr_data_o = w_data_q;
  assign wr_strb_o = w_strb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      b_valid_q  <= 1'b0;
      b_resp_q   <= RespOkay;
    end else begin
      if (aw_take) begin
        aw_valid_q <= 1'b1;
      end else if (wr_valid_o) begin
        aw_valid_q <= 1'b0;
      end
      if (w_take) begin
        w_valid_q <= 1'b1;
      end else if (wr_valid_o) begin
        w_valid_q <= 1'b0;
      end
      if (wr_valid_o) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= wr_err_i ? RespSlvErr : RespOkay;
      end else if (b_done) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr_i;
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;

  // READ CHANNELS
  assign s_axil_arready_o = active_q && !ar_valid_q && !r_valid_q;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign r_done = s_axil_rvalid_o && s_axil_rready_i;
  assign rd_valid_o = ar_valid_q;
  assign rd_addr_o = ar_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      r_valid_q  <= 1'b0;
      r_data_q   <= '0;
      r_resp_q   <= RespOkay;
    end else begin
      if (ar_take) begin
        ar_valid_q <= 1'b1;
      end else if (rd_valid_o) begin
        ar_valid_q <= 1'b0;
      end
      if (rd_valid_o) begin
        r_valid_q <= 1'b1;
        r_data_q  <= rd_data_i;
        r_resp_q  <= rd_err_i ? RespSlvErr : RespOkay;
      end else if (r_done) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_take) begin
      ar_addr_q <= s_axil_araddr_i;
    end
  end

  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = r_resp_q;

  // Protection attributes select nothing in this block
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

  `DGS_ASSERT_HANDSHAKE(b_channel, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o, clk_i, rst_ni)
  `DGS_ASSERT_HANDSHAKE(r_channel, s_axil_rvalid_o, s_axil_rready_i, {
                        s_axil_rdata_o, s_axil_rresp_o}, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(write_while_response, wr_valid_o && b_valid_q, clk_i, rst_ni)
  `DGS_ASSERT(read_free_of_write, (active_q && !ar_valid_q && !r_valid_q) |-> s_axil_arready_o,
              clk_i, rst_ni)
  `DGS_ASSERT(address_free_of_read, (active_q && !aw_valid_q && !b_valid_q) |-> s_axil_awready_o,
              clk_i, rst_ni)
  `DGS_ASSERT(data_free_of_read, (active_q && !w_valid_q && !b_valid_q) |-> s_axil_wready_o, clk_i,
              rst_ni)
  `DGS_ASSERT_NEVER(read_while_response, rd_valid_o && r_valid_q, clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(awready_known, s_axil_awready_o, clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(arready_known, s_axil_arready_o, clk_i, rst_ni)

endmodule
