// Delay line with a common advance enable and a reset valid bit per stage.
`include "dgs_assert.svh"

module dgs_binner_delay #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 1,
    parameter int unsigned FlopBits = 4096  // largest line kept in flops
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             valid_i,
    input  logic [Width-1:0] d_i,
    output logic             valid_o,
    output logic [Width-1:0] q_o
);

  logic [Depth-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= Depth'({valid_q, valid_i});
    end
  end

  assign valid_o = valid_q[Depth-1];

  if ((Width * Depth > FlopBits) && (Depth > 2)) begin : g_ram
    // CIRCULAR BUFFER and an output stage
    // Each advance writes one word and reads the oldest one, so the read data
    // holds the word written Depth - 1 advances ago and stays put while the
    // enable is low. The last stage is a register to keep the macro's read
    // time off the consumer's path.
    localparam int unsigned Words = Depth - 1;
    localparam int unsigned PtrW = $clog2(Words);
    localparam int unsigned RamDepth = 2 ** PtrW;  // words past Words are never addressed
    logic [PtrW-1:0] wr_ptr_q, rd_ptr;
    logic [Width-1:0] line_q, out_q;

    assign rd_ptr = (wr_ptr_q == PtrW'(Words - 1)) ? '0 : wr_ptr_q + 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
      end else if (en_i) begin
        wr_ptr_q <= rd_ptr;
      end
    end

    dgs_ram_1r1w #(
        .Width(Width),
        .Depth(RamDepth)
    ) u_line (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (en_i),
        .waddr_i(wr_ptr_q),
        .wdata_i(d_i),
        .re_i   (en_i),
        .raddr_i(rd_ptr),
        .rdata_o(line_q)
    );

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        out_q <= line_q;
      end
    end

    assign q_o = out_q;
  end else begin : g_flops
    logic [Width-1:0] stage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        stage_q[0] <= d_i;
        for (int i = 1; i < Depth; i++) begin
          stage_q[i] <= stage_q[i-1];
        end
      end
    end

    assign q_o = stage_q[Depth-1];
  end

endmodule
