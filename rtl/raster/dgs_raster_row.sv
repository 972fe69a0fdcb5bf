// One row of 16 blend lanes with its own input registers, slot control, done flag and drain link.
`include "dgs_assert.svh"

module dgs_raster_row
  import dgs_pkg::*;
  import dgs_raster_pkg::*;
#(
    parameter int unsigned Lanes = 256
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  row_coef_t                 coef_i,         // one clock before stage 0
    input  qword_t                    k2_i,           // two clocks before stage StQ
    input  logic      [   ShiftW-1:0] shift_i,
    input  logic                      in_range_i,
    input  logic      [UFloat19W-1:0] opacity_i,      // two clocks before stage StM
    input  fp32_t     [          3:0] color_i,        // two clocks before stage StW
    input  ctl_t                      ctl_i,          // one clock before stage 0
    input  fp32_t                     alpha_cap_i,
    input  fp32_t                     alpha_min_i,
    input  fp32_t                     t_term_i,
    input  logic                      shift_trans_i,
    input  logic                      shift_sum_i,
    input  fp32_t     [ RowLanes-1:0] trans_chain_i,  // from the row below
    input  acc_pair_t [ RowLanes-1:0] sum_chain_i,
    output fp32_t     [ RowLanes-1:0] trans_chain_o,  // to the row above
    output acc_pair_t [ RowLanes-1:0] sum_chain_o,
    output logic                      done_o,
    output tile_seq_t                 done_seq_o
);

  localparam int unsigned Groups = TilePixels / Lanes;

  // INPUT REGISTERS
  logic flush_q;
  row_coef_t coef_q;
  qword_t k2_q;
  logic [ShiftW-1:0] shift_q;
  logic in_range_q;
  logic [UFloat19W-1:0] opacity_q;
  fp32_t [3:0] color_q;
  fp32_t alpha_cap_q, alpha_min_q, t_term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    coef_q      <= coef_i;
    k2_q        <= k2_i;
    shift_q     <= shift_i;
    in_range_q  <= in_range_i;
    opacity_q   <= opacity_i;
    color_q     <= color_i;
    alpha_cap_q <= alpha_cap_i;
    alpha_min_q <= alpha_min_i;
    t_term_q    <= t_term_i;
  end

  // SLOT CONTROL PER STAGE
  // Each stage keeps only the fields that its lanes read once synthesized.
  ctl_t [Stages-1:0] ctl_q;
  logic shift_trans_q, shift_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q         <= '0;
      shift_trans_q <= 1'b0;
      shift_sum_q   <= 1'b0;
    end else if (flush_q) begin
      ctl_q         <= '0;
      shift_trans_q <= 1'b0;
      shift_sum_q   <= 1'b0;
    end else begin
      ctl_q[0] <= ctl_i;
      for (int unsigned s = 1; s < Stages; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
      shift_trans_q <= shift_trans_i;
      shift_sum_q   <= shift_sum_i;
    end
  end

  // LANES
  logic [RowLanes-1:0] lane_done;

  for (genvar c = 0; c < RowLanes; c++) begin : g_lane
    dgs_raster_lane #(
        .Lanes (Lanes),
        .Column(c)
    ) u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ctl_i        (ctl_q),
        .coef_i       (coef_q),
        .k2_i         (k2_q),
        .shift_i      (shift_q),
        .in_range_i   (in_range_q),
        .opacity_i    (opacity_q),
        .color_i      (color_q),
        .alpha_cap_i  (alpha_cap_q),
        .alpha_min_i  (alpha_min_q),
        .t_term_i     (t_term_q),
        .done_o       (lane_done[c]),
        .shift_trans_i(shift_trans_q),
        .shift_sum_i  (shift_sum_q),
        .trans_chain_i(trans_chain_i[c]),
        .sum_chain_i  (sum_chain_i[c]),
        .trans_chain_o(trans_chain_o[c]),
        .sum_chain_o  (sum_chain_o[c])
    );
  end

  // DONE FLAG
  // Sampled once the last pixel group of a slot has passed the termination
  // test, and returned with the slot's tile so that the controller can refuse
  // the flags of any other tile.
  logic slot_end, done_q;
  tile_seq_t done_seq_q;

  assign slot_end = ctl_q[StTerm].live && (32'(ctl_q[StTerm].phase) == Groups - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q     <= 1'b0;
      done_seq_q <= '0;
    end else if (flush_q) begin
      done_q     <= 1'b0;
      done_seq_q <= '0;
    end else begin
      done_q     <= slot_end && (&lane_done);
      done_seq_q <= ctl_q[StTerm].seq;
    end
  end

  assign done_o     = done_q;
  assign done_seq_o = done_seq_q;

  // ASSERTIONS
  `DGS_ASSERT(FlushEmpties,
              flush_q |=> ((ctl_q == '0) && !done_o && !shift_trans_q && !shift_sum_q), clk_i,
              rst_ni)
  // The feed sends no live slot and no shift with its flush, so flush_i ends at one register
  `DGS_ASSERT(
      FlushAlone,
      flush_i |-> (!ctl_i.live && !ctl_i.item && !ctl_i.marker && !ctl_i.capture && !shift_trans_i && !shift_sum_i),
      clk_i, rst_ni)
  `DGS_ASSERT(StageAfterInput, !flush_q && !flush_i |=> (ctl_q[0] == $past(ctl_i)), clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)

endmodule
