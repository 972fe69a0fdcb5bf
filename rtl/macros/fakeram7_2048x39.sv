// Simulation model of the platform's 2048-word by 39-bit single-port RAM macro.
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem_q[2048];

  // The platform's files do not say what the read data does during a write.
  // The model holds it, or under DGS_MACRO_NEW_DATA shows the written word and
  // under DGS_MACRO_X_DATA unknown bits.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
`ifdef DGS_MACRO_X_DATA
        rd_out <= 'x;
`elsif DGS_MACRO_NEW_DATA
        rd_out <= wd_in;
`endif
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

endmodule
