// Simulation model of the platform's 128-word by 64-bit register file macro.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem_q[128];

  // Only the bits under a set mask bit are written
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The platform's files do not say what a read of the word being written
  // returns. The model gives the old word, or under DGS_MACRO_NEW_DATA the
  // new one and under DGS_MACRO_X_DATA unknown bits under the write mask.
  // Bits outside the mask keep the old value, and the read data holds while
  // ren_in is low.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
`ifdef DGS_MACRO_X_DATA
      rdata_out <= (wen_in && (waddr_in == raddr_in)) ?
          ((mem_q[raddr_in] & ~wmask_in) | ({64{1'bx}} & wmask_in)) : mem_q[raddr_in];
`elsif DGS_MACRO_NEW_DATA
      rdata_out <= (wen_in && (waddr_in == raddr_in)) ?
          ((mem_q[raddr_in] & ~wmask_in) | (wdata_in & wmask_in)) : mem_q[raddr_in];
`else
      rdata_out <= mem_q[raddr_in];
`endif
    end
  end

endmodule
