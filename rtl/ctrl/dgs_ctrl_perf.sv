// Performance counters of the running job.
`include "dgs_assert.svh"

module dgs_ctrl_perf #(
    localparam int unsigned PerfCount = 13
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       count_i,
    input  logic                       proj_i,
    input  logic                       cull_i,
    input  logic                       nonfinite_i,
    input  logic                       pass1_i,
    input  logic [          3:0]       keys_i,
    input  logic                       band_i,
    input  logic                       work_i,
    input  logic                       accept_i,
    input  logic                       pair_i,
    input  logic                       term_i,
    input  logic                       gather_i,
    input  logic                       tile_i,
    output logic [PerfCount-1:0][31:0] count_o,
    output logic [         31:0]       keys_total_o
);

  // COUNTER ORDER, as in the register map
  localparam int unsigned PerfCycles = 0;
  localparam int unsigned PerfPass1 = 1;
  localparam int unsigned PerfProjected = 2;
  localparam int unsigned PerfCulled = 3;
  localparam int unsigned PerfNonfinite = 4;
  localparam int unsigned PerfKeys = 5;
  localparam int unsigned PerfBands = 6;
  localparam int unsigned PerfWork = 7;
  localparam int unsigned PerfAccept = 8;
  localparam int unsigned PerfPairs = 9;
  localparam int unsigned PerfTerminated = 10;
  localparam int unsigned PerfGather = 11;
  localparam int unsigned PerfTiles = 12;

  logic [PerfCount-1:0][31:0] count_q;
  logic [PerfCount-1:0] event_d, event_q;
  logic [3:0] keys_q;
  logic count_q_en;

  // Event inputs are registered, so the counted window trails the job by one clock
  always_comb begin
    event_d = '0;
    event_d[PerfPass1] = pass1_i;
    event_d[PerfProjected] = proj_i;
    event_d[PerfCulled] = cull_i;
    event_d[PerfNonfinite] = nonfinite_i;
    event_d[PerfBands] = band_i;
    event_d[PerfWork] = work_i;
    event_d[PerfAccept] = accept_i;
    event_d[PerfPairs] = pair_i;
    event_d[PerfTerminated] = term_i;
    event_d[PerfGather] = gather_i;
    event_d[PerfTiles] = tile_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      keys_q <= '0;
      count_q_en <= 1'b0;
    end else begin
      event_q <= event_d;
      keys_q <= keys_i;
      count_q_en <= count_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else begin
      if (count_i) begin
        count_q[PerfCycles] <= count_q[PerfCycles] + 1'b1;
      end
      if (count_q_en) begin
        for (int unsigned p = 0; p < PerfCount; p++) begin
          if (p == PerfKeys) begin
            count_q[p] <= count_q[p] + 32'(keys_q);
          end else if (p != PerfCycles) begin
            count_q[p] <= count_q[p] + 32'(event_q[p]);
          end
        end
      end
    end
  end

  assign count_o = count_q;
  assign keys_total_o = count_q[PerfKeys] + (count_q_en ? 32'(keys_q) : 32'd0);

  `DGS_ASSERT_KNOWN(keys_known, count_i ? keys_i : 4'd0, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(pulse_after_clear, clear_i && count_q_en, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(clear_while_counting, clear_i && count_i, clk_i, rst_ni)

endmodule
