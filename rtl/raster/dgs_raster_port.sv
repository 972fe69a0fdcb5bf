// Register stage of one splat token stream at the array's port, two tokens deep.
`include "dgs_assert.svh"

module dgs_raster_port
  import dgs_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       flush_i,  // job start or flush at the port
    input  logic       allow_i,  // the stream may take a token in the next clock
    input  logic       valid_i,
    output logic       ready_o,
    input  splat_tok_t tok_i,
    output logic       valid_o,
    input  logic       ready_i,
    output splat_tok_t tok_o
);

  localparam int unsigned TokW = $bits(splat_tok_t);
  // Each copy of the skid flag selects 12 bits of the head. Each copy of the
  // ready flag enables only 6 bits of the skid register, because synthesis
  // builds that enable from gates that take the flag on two pins.
  localparam int unsigned SliceW = 12;
  localparam int unsigned Slices = (TokW + SliceW - 1) / SliceW;
  localparam int unsigned ReadySliceW = 6;
  localparam int unsigned ReadySlices = (TokW + ReadySliceW - 1) / ReadySliceW;

  // HANDSHAKE STATE
  // skid_valid_q[Slices] and ready_q[ReadySlices] serve the control below and
  // the port, the other copies one slice of the token each.
  logic head_valid_q;
  logic [Slices:0] skid_valid_q;
  logic [ReadySlices:0] ready_q;
  logic push, pop, load_head, skid_valid_d;

  assign push = valid_i && ready_q[ReadySlices];
  assign pop = ready_i && head_valid_q;
  assign load_head = !head_valid_q || pop;
  assign skid_valid_d = !flush_i && !load_head && (skid_valid_q[Slices] || push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      skid_valid_q <= '0;
      ready_q      <= '0;
    end else begin
      head_valid_q <= !flush_i && (!load_head || skid_valid_q[Slices] || push);
      skid_valid_q <= {(Slices + 1) {skid_valid_d}};
      ready_q      <= {(ReadySlices + 1) {!skid_valid_d && allow_i}};
    end
  end

  // TOKEN REGISTERS
  // The skid register takes the port in every clock with ready high, and the head
  // takes the skid register or the port whenever it is empty or read.
  splat_tok_t head_q, skid_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < TokW; b++) begin
      if (ready_q[b/ReadySliceW]) begin
        skid_q[b] <= tok_i[b];
      end
      if (load_head) begin
        head_q[b] <= skid_valid_q[b/SliceW] ? skid_q[b] : tok_i[b];
      end
    end
  end

  assign ready_o = ready_q[ReadySlices];
  assign valid_o = head_valid_q;
  assign tok_o   = head_q;

  // ASSERTIONS
  `DGS_ASSERT(SkidCopiesEqual, (skid_valid_q == '0) || (skid_valid_q == '1), clk_i, rst_ni)
  `DGS_ASSERT(ReadyCopiesEqual, ready_q == {(ReadySlices + 1) {ready_q[ReadySlices]}}, clk_i,
              rst_ni)
  `DGS_ASSERT_NEVER(ReadyWithSkid, ready_q[ReadySlices] && skid_valid_q[Slices], clk_i, rst_ni)
  `DGS_ASSERT_NEVER(SkidWithoutHead, skid_valid_q[Slices] && !head_valid_q, clk_i, rst_ni)
  `DGS_ASSERT(HeadHold, (valid_o && !ready_i && !flush_i) |=> (valid_o && $stable(tok_o)), clk_i,
              rst_ni)
  `DGS_ASSERT(
      SkidToHead,
      (valid_o && ready_i && skid_valid_q[Slices] && !flush_i) |=> (valid_o && (tok_o == $past
      (skid_q))), clk_i, rst_ni)
  `DGS_ASSERT(
      PushToHead,
      (push && load_head && !skid_valid_q[Slices] && !flush_i) |=> (valid_o && (tok_o == $past
      (tok_i))), clk_i, rst_ni)
  `DGS_ASSERT(FlushEmpties, flush_i |=> (!valid_o && ready_o), clk_i, rst_ni)

endmodule
