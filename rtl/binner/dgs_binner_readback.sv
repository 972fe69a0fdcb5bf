// Reads a view's 2D records back for the scatter and hands them over a beat, two records, per clock.
`include "dgs_assert.svh"

module dgs_binner_readback
  import dgs_pkg::*;
#(
    parameter int unsigned BufBeats = 256
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       stop_i,          // no new requests
    input  logic                       start_i,
    input  addr_t                      base_i,
    input  logic       [GaussCntW-1:0] gauss_count_i,
    output logic                       done_o,          // every record handed over
    output logic                       idle_o,          // no read outstanding
    output logic                       rd_req_valid_o,
    input  logic                       rd_req_ready_i,
    output rd_req_t                    rd_req_o,
    input  logic                       rd_valid_i,
    output logic                       rd_ready_o,
    input  rd_beat_t                   rd_beat_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output rec2d_t     [          1:0] out_rec_o,       // valid bit clear for a skipped record
    output gauss_idx_t                 out_idx_o        // index of the lower record
);

  localparam int unsigned PtrW = $clog2(BufBeats);
  localparam int unsigned CreditW = PtrW + 1;
  localparam int unsigned BeatIdxW = GaussIdxW;

  // REQUESTS, 16-beat bursts and a falling-power tail
  logic [BeatIdxW-1:0] total_beats, req_beat_q;
  logic [BeatIdxW-1:0] beats_left;
  logic [4:0] burst_len;
  logic issuing_q;
  logic [CreditW-1:0] credits_q;  // buffer beats not promised to a read
  logic [CreditW-1:0] outstanding_q;

  assign total_beats = BeatIdxW'((gauss_count_i + 1'b1) >> 1);
  assign beats_left  = total_beats - req_beat_q;

  always_comb begin
    burst_len = 5'd1;
    if (beats_left >= BeatIdxW'(16)) burst_len = 5'd16;
    else if (beats_left[3]) burst_len = 5'd8;
    else if (beats_left[2]) burst_len = 5'd4;
    else if (beats_left[1]) burst_len = 5'd2;
  end

  // A request once raised is held until the port takes it, also through a stop
  logic req_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_held_q <= 1'b0;
    end else begin
      req_held_q <= rd_req_valid_o && !rd_req_ready_i;
    end
  end

  assign rd_req_valid_o = req_held_q || (issuing_q && !stop_i && (beats_left != '0) &&
      (credits_q >= CreditW'(burst_len)));
  assign rd_req_o.addr = base_i + (addr_t'(req_beat_q) << 6);
  assign rd_req_o.len = BurstLenW'(burst_len - 1'b1);
  assign rd_req_o.narrow = 1'b0;

  // BEAT BUFFER
  logic [PtrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [CreditW-1:0] stored_q;
  logic push, ram_re, head_valid_q, head_pop;
  logic [AxiDataW-1:0] head_data;
  logic [BeatIdxW-1:0] beat_seen_q, head_beat_q;
  logic [BeatIdxW-1:0] push_beat;

  // Beats are counted, so the last flag is not needed
  logic unused_last;
  assign unused_last = rd_beat_i.last;

  assign rd_ready_o = 1'b1;
  assign push = rd_valid_i && !rd_beat_i.err && !clear_i;

  // Beat numbers are stored with the beats so that dropped error beats leave a gap
  dgs_ram_1r1w #(
      .Width(AxiDataW + BeatIdxW),
      .Depth(BufBeats)
  ) u_buf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push),
      .waddr_i(wr_ptr_q),
      .wdata_i({push_beat, rd_beat_i.data}),
      .re_i   (ram_re),
      .raddr_i(rd_ptr_q),
      .rdata_o({head_beat_q, head_data})
  );
  assign push_beat = beat_seen_q;

  assign ram_re = (stored_q != '0) && (!head_valid_q || head_pop);

  // PAIR, both records of a beat; culled records and the odd tail go out invalid
  rec2d_t rec_lo, rec_hi;
  gauss_idx_t idx_lo;
  logic [1:0] live;

  assign rec_lo = head_data[Rec2dW-1:0];
  assign rec_hi = head_data[2*Rec2dW-1:Rec2dW];
  assign idx_lo = gauss_idx_t'({head_beat_q, 1'b0});
  assign live[0] = rec_lo.valid;
  assign live[1] = rec_hi.valid && ({1'b0, idx_lo} + 1'b1 < (GaussIdxW + 1)'(gauss_count_i));
  assign out_valid_o = head_valid_q && (live != '0);
  always_comb begin
    out_rec_o = {rec_hi, rec_lo};
    out_rec_o[0].valid = live[0];
    out_rec_o[1].valid = live[1];
  end
  assign out_idx_o = idx_lo;
  assign head_pop  = head_valid_q && ((live == '0) || out_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q <= 1'b0;
      req_beat_q <= '0;
      credits_q <= CreditW'(BufBeats);
      outstanding_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      head_valid_q <= 1'b0;
      beat_seen_q <= '0;
    end else if (clear_i) begin
      issuing_q <= 1'b0;
      credits_q <= CreditW'(BufBeats);
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      head_valid_q <= 1'b0;
      outstanding_q <= outstanding_q - CreditW'(rd_valid_i);
    end else begin
      if (start_i) begin
        issuing_q   <= 1'b1;
        req_beat_q  <= '0;
        beat_seen_q <= '0;
      end
      if (rd_req_valid_o && rd_req_ready_i) begin
        req_beat_q <= req_beat_q + BeatIdxW'(burst_len);
      end
      outstanding_q <= outstanding_q + ((rd_req_valid_o && rd_req_ready_i) ? CreditW'(burst_len) : '0)
          - CreditW'(rd_valid_i);
      credits_q <= credits_q - ((rd_req_valid_o && rd_req_ready_i) ? CreditW'(burst_len) : '0)
          + CreditW'(rd_valid_i && rd_beat_i.err) + CreditW'(head_pop);
      if (rd_valid_i) begin
        beat_seen_q <= beat_seen_q + 1'b1;
      end
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_re) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + CreditW'(push) - CreditW'(ram_re);
      if (ram_re) begin
        head_valid_q <= 1'b1;
      end else if (head_pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end


  assign done_o = !issuing_q || ((beats_left == '0) && (outstanding_q == '0) && (stored_q == '0) &&
      !head_valid_q);
  assign idle_o = (outstanding_q == '0) && !rd_req_valid_o;

  `DGS_ASSERT(req_hold, (rd_req_valid_o && !rd_req_ready_i) |=> ((rd_req_valid_o && $stable
                        (rd_req_o))), clk_i, rst_ni)
  // The held pair's tail flag follows the Gaussian count, which changes at a job start and
  // also when the sequencer loads a cancelled job that never starts
  `DGS_ASSERT_HANDSHAKE_STOP(out, out_valid_o, out_ready_i, {out_rec_o, out_idx_o},
                             clear_i || (gauss_count_i != $past(gauss_count_i)), clk_i, rst_ni)
  `DGS_ASSERT(pair_even, out_valid_o |-> !out_idx_o[0], clk_i, rst_ni)
  `DGS_ASSERT(
      pair_tail,
      (out_valid_o && out_rec_o[1].valid) |-> ({1'b0, out_idx_o} + 1'b1 < (GaussIdxW + 1)'(gauss_count_i)),
      clk_i, rst_ni)
  `DGS_ASSERT(beat_rate, (head_valid_q && out_ready_i && (stored_q != '0)) |-> ram_re, clk_i,
              rst_ni)
  `DGS_ASSERT_NEVER(clear_with_request, clear_i && rd_req_valid_o, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(buffer_overflow, push && (stored_q == CreditW'(BufBeats)), clk_i, rst_ni)
  `DGS_ASSERT(burst_aligned, rd_req_valid_o |-> ((req_beat_q & BeatIdxW'(burst_len - 1'b1)) == '0),
              clk_i, rst_ni)

endmodule
