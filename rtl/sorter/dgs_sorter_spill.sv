// Long lists: run write-back, spill passes and run prefetch for the merger that streams them.
`include "dgs_assert.svh"

module dgs_sorter_spill
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
#(
    parameter  int unsigned SortEntries = 4096,
    localparam int unsigned LeafW       = $clog2(MergeWays)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  logic                       clear_i,
    input  addr_t                      spill_base_i,
    // long tile, taken only when idle
    input  logic                       long_valid_i,
    input  tile_t                      long_tile_i,
    input  logic                       long_half_i,
    input  logic      [LongCountW-1:0] long_count_i,
    input  logic      [SpillRunsW-1:0] long_runs_i,
    output logic                       busy_o,               // the spill area is in use
    output logic                       reads_open_o,         // run reads remain to be issued
    // termination
    input  logic                       term_valid_i,
    input  tile_seq_t                  term_seq_i,
    output logic                       drop_valid_o,
    output logic                       drop_half_o,
    // merge jobs for the merger of the tile's parity
    output logic                       job_valid_o,
    input  logic                       job_ready_i,
    output mem_job_t                   job_o,
    output logic                       parity_o,
    output logic                       kill_o,
    input  logic                       job_done_i,
    // leaf prefetch, data one clock after the read
    input  logic                       leaf_read_i,
    input  logic      [     LeafW-1:0] leaf_i,
    output logic      [ MergeWays-1:0] leaf_avail_o,
    output group_t                     leaf_data_o,
    // run reads
    output logic                       run_req_valid_o,
    input  logic                       run_req_go_i,
    output addr_t                      run_req_addr_o,
    output logic      [           3:0] run_req_beats_o,
    output logic      [     LeafW-1:0] run_req_leaf_o,
    input  logic                       run_beat_valid_i,
    input  logic      [     LeafW-1:0] run_beat_leaf_i,
    input  rd_beat_t                   run_beat_i,
    // merged keys of a run
    input  logic                       key_valid_i,
    output logic                       key_ready_o,
    input  logic      [      KeyW-1:0] key_i,
    input  logic                       key_last_i,
    // memory port client, writes
    output logic                       mem_wr_req_valid_o,
    input  logic                       mem_wr_req_ready_i,
    output wr_req_t                    mem_wr_req_o,
    output logic                       mem_wr_valid_o,
    input  logic                       mem_wr_ready_i,
    output wr_beat_t                   mem_wr_beat_o,
    input  logic                       mem_wr_resp_valid_i,
    input  logic                       mem_wr_resp_err_i
);

  localparam int unsigned Leaves = MergeWays;
  localparam int unsigned EntriesShift = $clog2(SortEntries);
  localparam int unsigned RefillBeats = 4;  // smallest refill unless the run ends sooner
  localparam int unsigned MaxRunBurst = 8;
  localparam int unsigned BeatAddrW = AddrW - 6;
  localparam int unsigned LeafLeftW = LongCountW - 2;
  localparam int unsigned ReservedW = LeafBeatW + 1;
  localparam int unsigned RingWordsW = LeafBeatW + 2;
  localparam int unsigned OutW = 10;  // beats of run reads in flight, at most 32 requests of 8

  typedef enum logic [2:0] {
    SpIdle,
    SpWrite,
    SpFence,
    SpSetup,
    SpOffer,
    SpRun
  } spill_state_e;

  spill_state_e state_q;
  tile_t tile_q;
  logic half_q, final_q, src_half_q, fenced_q, fault_q, parity_q;
  logic [LongCountW-1:0] count_q, pass_left_q, group_keys_q;
  logic [SpillRunsW-1:0] runs_q, phase_runs_q, runs_written_q;
  addr_t half_base_q[2];
  addr_t slot_bytes_q, group_src_q, group_dst_q;
  addr_t nominal_q;  // keys per run of the phase
  logic [LeafW:0] leaf_idx_q;
  logic [RunCountW-1:0] group_runs_q;
  logic [LeafWordsW-1:0] last_words_q;
  logic kill, writer_idle, writer_fault, run_done, fetch_none;
  logic [OutW-1:0] out_q, drop_q;

  // A term is taken once the runs are written, earlier the tile has sent no key. The match is
  // registered to keep the term port off the drop count, so the kill follows one clock later.
  logic term_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_hit_q <= 1'b0;
    end else begin
      term_hit_q <= term_valid_i && (term_seq_i == tile_q.seq) && (state_q != SpIdle) &&
          (state_q != SpWrite) && !clear_i;
    end
  end

  assign kill = term_hit_q && (state_q != SpIdle) && !clear_i;
  assign kill_o = kill;
  assign drop_valid_o = kill && !clear_i;
  assign drop_half_o = half_q;
  assign parity_o = parity_q;

  // RUN DESCRIPTORS FOR THE WRITER
  logic desc_valid_q, desc_ready;
  addr_t desc_addr_q, wb_addr_q;
  logic [LongCountW-1:0] desc_keys_q, wb_left_q, wb_keys;

  assign wb_keys = (wb_left_q > LongCountW'(SortEntries)) ? LongCountW'(SortEntries) : wb_left_q;

  // PHASE SEQUENCE
  logic [LongCountW-1:0] leaf_keys;
  logic setup_live, phase_end;
  logic [SpillRunsW-1:0] groups;

  assign leaf_keys = (addr_t'(pass_left_q) < nominal_q) ? pass_left_q : LongCountW'(nominal_q);
  assign setup_live = (state_q == SpSetup) && (pass_left_q != '0);
  assign groups = (phase_runs_q + SpillRunsW'(MergeWays - 1)) >> LeafW;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SpIdle;
      desc_valid_q <= 1'b0;
      fenced_q <= 1'b0;
      parity_q <= 1'b0;
    end else if (clear_i || kill) begin
      state_q <= SpIdle;
      desc_valid_q <= 1'b0;
      fenced_q <= 1'b0;
    end else begin
      if (desc_valid_q && desc_ready) begin
        desc_valid_q <= 1'b0;
      end
      unique case (state_q)
        SpIdle: begin
          if (long_valid_i) begin
            state_q  <= SpWrite;
            fenced_q <= 1'b0;
            parity_q <= long_tile_i.seq[0];
          end
        end
        SpWrite: begin
          if ((!desc_valid_q || desc_ready) && (wb_left_q != '0)) begin
            desc_valid_q <= 1'b1;
          end
          if (run_done && (runs_written_q + 1'b1 == runs_q)) begin
            state_q <= SpFence;
          end
        end
        SpFence: begin
          if (writer_idle && !desc_valid_q) begin
            state_q  <= SpSetup;
            fenced_q <= 1'b1;
          end
        end
        SpSetup: begin
          if (leaf_idx_q == (LeafW + 1)'(Leaves - 1)) begin
            state_q <= SpOffer;
            if (!final_q) begin
              desc_valid_q <= 1'b1;
            end
          end
        end
        SpOffer: begin
          if (job_ready_i) begin
            state_q <= SpRun;
          end
        end
        SpRun: begin
          if (job_done_i) begin
            if (final_q) begin
              state_q <= SpIdle;
            end else if (pass_left_q != '0) begin
              state_q <= SpSetup;
            end else begin
              state_q  <= SpFence;
              fenced_q <= 1'b0;
            end
          end
        end
        default: state_q <= SpIdle;
      endcase
    end
  end

  assign phase_end = (state_q == SpRun) && job_done_i && !final_q && (pass_left_q == '0);

  always_ff @(posedge clk_i) begin
    if (state_q == SpIdle) begin
      tile_q <= long_tile_i;
      half_q <= long_half_i;
      count_q <= long_count_i;
      runs_q <= long_runs_i;
      phase_runs_q <= long_runs_i;
      runs_written_q <= '0;
      half_base_q[0] <= spill_base_i;
      half_base_q[1] <= spill_base_i + (addr_t'(long_runs_i) << (EntriesShift + 3));
      slot_bytes_q <= addr_t'(8 * SortEntries);
      nominal_q <= addr_t'(SortEntries);
      src_half_q <= 1'b0;
      final_q <= (long_runs_i <= SpillRunsW'(MergeWays));
      wb_addr_q <= spill_base_i;
      wb_left_q <= long_count_i;
      leaf_idx_q <= '0;
    end
    if ((state_q == SpWrite) && (!desc_valid_q || desc_ready) && (wb_left_q != '0)) begin
      desc_addr_q <= wb_addr_q;
      desc_keys_q <= wb_keys;
      wb_addr_q   <= wb_addr_q + addr_t'(8 * SortEntries);
      wb_left_q   <= wb_left_q - wb_keys;
    end
    if (run_done) begin
      runs_written_q <= runs_written_q + 1'b1;
    end

    // New phase, runs of the last one are read from the other half
    if ((state_q == SpFence) && writer_idle && !desc_valid_q) begin
      group_src_q  <= half_base_q[src_half_q];
      group_dst_q  <= half_base_q[!src_half_q];
      pass_left_q  <= count_q;
      leaf_idx_q   <= '0;
      group_keys_q <= '0;
      group_runs_q <= '0;
    end

    // Leaf walk, one leaf per clock
    if (state_q == SpSetup) begin
      leaf_idx_q <= leaf_idx_q + 1'b1;
      if (setup_live) begin
        group_src_q  <= group_src_q + slot_bytes_q;
        pass_left_q  <= pass_left_q - leaf_keys;
        group_keys_q <= group_keys_q + leaf_keys;
        group_runs_q <= group_runs_q + 1'b1;
        last_words_q <= LeafWordsW'((leaf_keys + LongCountW'(7)) >> 3) << 1;
      end
      if ((leaf_idx_q == (LeafW + 1)'(Leaves - 1)) && !final_q) begin
        desc_addr_q <= group_dst_q;
        desc_keys_q <= group_keys_q + (setup_live ? leaf_keys : '0);
        group_dst_q <= group_dst_q + (slot_bytes_q << LeafW);
      end
    end
    if ((state_q == SpRun) && job_done_i && !final_q && (pass_left_q != '0)) begin
      leaf_idx_q   <= '0;
      group_keys_q <= '0;
      group_runs_q <= '0;
    end
    if (phase_end) begin
      phase_runs_q <= groups;
      final_q <= (groups <= SpillRunsW'(MergeWays));
      src_half_q <= !src_half_q;
      slot_bytes_q <= slot_bytes_q << LeafW;
      nominal_q <= nominal_q << LeafW;
    end
  end

  always_comb begin
    job_o.tile = tile_q;
    job_o.half = half_q;
    job_o.to_runs = !final_q;
    job_o.count = group_keys_q;
    job_o.runs = group_runs_q;
    job_o.run_words = LeafWordsW'(nominal_q >> 2);
    job_o.last_words = last_words_q;
  end

  // A merge starts with every prefetch filled, so a run drained first never waits for its refills
  logic primed;

  assign job_valid_o = (state_q == SpOffer) && primed && !kill && !clear_i;

  // LEAF FETCH STATE
  logic [Leaves-1:0][BeatAddrW-1:0] fetch_addr_q;
  logic [Leaves-1:0][LeafLeftW-1:0] fetch_left_q;
  logic [Leaves-1:0][ReservedW-1:0] reserved_q;
  logic [Leaves-1:0][RingWordsW-1:0] ring_words_q;
  logic [Leaves-1:0][LeafBeatW-1:0] wp_q;
  logic [Leaves-1:0][LeafBeatW:0] rp_q;
  logic [Leaves-1:0][3:0] burst;
  logic [Leaves-1:0] eligible;
  logic [LeafW-1:0] rr_q, pick;
  logic pick_valid, fetch_open, land;

  assign fetch_open = ((state_q == SpOffer) || (state_q == SpRun)) && fenced_q && !fault_q &&
      (drop_q == '0) && !kill && !clear_i;

  for (genvar j = 0; j < Leaves; j++) begin : g_fetch
    logic [ReservedW-1:0] free;
    assign free = ReservedW'(LeafBeats) - reserved_q[j];

    // Largest aligned burst of up to eight beats that fits the run and the free slots
    always_comb begin
      burst[j] = 4'd1;
      for (int k = 1; k <= $clog2(MaxRunBurst); k++) begin
        if (((fetch_addr_q[j][2:0] & 3'((1 << k) - 1)) == '0) &&
            (fetch_left_q[j] >= LeafLeftW'(1 << k)) && (free >= ReservedW'(1 << k))) begin
          burst[j] = 4'(1 << k);
        end
      end
    end

    assign eligible[j] = fetch_open && (fetch_left_q[j] != '0) &&
        ((free >= ReservedW'(RefillBeats)) || (LeafLeftW'(free) >= fetch_left_q[j]));
  end

  always_comb begin
    pick_valid = 1'b0;
    pick = rr_q;
    for (int k = Leaves - 1; k >= 0; k--) begin
      if (eligible[LeafW'(rr_q+LeafW'(k))]) begin
        pick_valid = 1'b1;
        pick = LeafW'(rr_q + LeafW'(k));
      end
    end
  end

  assign run_req_valid_o = pick_valid;
  assign primed = !pick_valid && (out_q == '0);
  assign run_req_addr_o = {fetch_addr_q[pick], 6'b0};
  assign run_req_beats_o = burst[pick];
  assign run_req_leaf_o = pick;

  always_comb begin
    fetch_none = 1'b1;
    for (int j = 0; j < Leaves; j++) begin
      if (fetch_left_q[j] != '0) begin
        fetch_none = 1'b0;
      end
    end
  end

  // Beats of a dropped tile are counted off as they return, later beats belong to the next tile
  assign land = run_beat_valid_i && (drop_q == '0) && !fault_q && !clear_i && !run_beat_i.err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      drop_q <= '0;
      fault_q <= 1'b0;
      rr_q <= '0;
    end else begin
      logic [OutW-1:0] out_d;
      out_d = out_q + ((run_req_valid_o && run_req_go_i) ? OutW'(run_req_beats_o) : '0) -
          OutW'(run_beat_valid_i);
      out_q <= out_d;
      if (clear_i || kill) begin
        drop_q <= out_d;
      end else if (run_beat_valid_i && (drop_q != '0)) begin
        drop_q <= drop_q - 1'b1;
      end
      if (start_i) begin
        fault_q <= 1'b0;
      end else if ((run_beat_valid_i && run_beat_i.err) || writer_fault) begin
        fault_q <= 1'b1;
      end
      if (run_req_valid_o && run_req_go_i) begin
        rr_q <= pick + 1'b1;
      end
    end
  end

  // Every leaf adds its own burst, so the pick only enables the write
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Leaves; j++) begin
      if ((state_q == SpSetup) && (leaf_idx_q[LeafW-1:0] == LeafW'(j))) begin
        fetch_addr_q[j] <= group_src_q[AddrW-1:6];
      end else if (run_req_valid_o && run_req_go_i && (pick == LeafW'(j))) begin
        fetch_addr_q[j] <= fetch_addr_q[j] + BeatAddrW'(burst[j]);
      end
    end
  end

  // LANDED BEATS
  // A landed beat is counted one clock after its write, so no word is read in the
  // clock after its write and the rings need no forwarding on their read address.
  logic land_q;
  logic [LeafW-1:0] land_leaf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_q <= 1'b0;
    end else begin
      land_q <= land && (state_q != SpSetup);
    end
  end

  always_ff @(posedge clk_i) begin
    if (land) begin
      land_leaf_q <= run_beat_leaf_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_left_q <= '0;
      reserved_q <= '0;
      ring_words_q <= '0;
      wp_q <= '0;
      rp_q <= '0;
    end else if (state_q == SpSetup) begin
      fetch_left_q[leaf_idx_q[LeafW-1:0]] <=
          setup_live ? LeafLeftW'((leaf_keys + LongCountW'(7)) >> 3) : '0;
      reserved_q[leaf_idx_q[LeafW-1:0]] <= '0;
      ring_words_q[leaf_idx_q[LeafW-1:0]] <= '0;
      wp_q[leaf_idx_q[LeafW-1:0]] <= '0;
      rp_q[leaf_idx_q[LeafW-1:0]] <= '0;
    end else begin
      for (int j = 0; j < Leaves; j++) begin
        if (clear_i || kill || (state_q == SpIdle)) begin
          fetch_left_q[j] <= '0;
        end else if (run_req_valid_o && run_req_go_i && (pick == LeafW'(j))) begin
          fetch_left_q[j] <= fetch_left_q[j] - LeafLeftW'(burst[j]);
        end
      end
      for (int j = 0; j < Leaves; j++) begin
        logic [ ReservedW-1:0] reserved_d;
        logic [RingWordsW-1:0] words_d;
        reserved_d = reserved_q[j];
        words_d = ring_words_q[j];
        if (run_req_valid_o && run_req_go_i && (pick == LeafW'(j))) begin
          reserved_d = reserved_d + ReservedW'(burst[j]);
        end
        if (leaf_read_i && (leaf_i == LeafW'(j))) begin
          words_d = words_d - 1'b1;
          if (rp_q[j][0]) begin
            reserved_d = reserved_d - 1'b1;
          end
          rp_q[j] <= rp_q[j] + 1'b1;
        end
        if (land && (run_beat_leaf_i == LeafW'(j))) begin
          wp_q[j] <= wp_q[j] + 1'b1;
        end
        if (land_q && !clear_i && (land_leaf_q == LeafW'(j))) begin
          words_d = words_d + RingWordsW'(2);
        end
        reserved_q[j]   <= reserved_d;
        ring_words_q[j] <= words_d;
      end
    end
  end

  for (genvar j = 0; j < Leaves; j++) begin : g_avail
    assign leaf_avail_o[j] = (ring_words_q[j] != '0);
  end

  // PREFETCH RINGS, the low and high half of every beat
  logic word_sel_q;
  group_t [1:0] ring_data;

  always_ff @(posedge clk_i) begin
    if (leaf_read_i) begin
      word_sel_q <= rp_q[leaf_i][0];
    end
  end

  for (genvar w = 0; w < 2; w++) begin : g_ring
    dgs_ram_1r1w #(
        .Width  (4 * KeyW),
        .Depth  (Leaves * LeafBeats),
        .Forward(1'b0)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (land),
        .waddr_i({run_beat_leaf_i, wp_q[run_beat_leaf_i]}),
        .wdata_i(run_beat_i.data[4*KeyW*w+:4*KeyW]),
        .re_i   (leaf_read_i),
        .raddr_i({leaf_i, rp_q[leaf_i][LeafBeatW:1]}),
        .rdata_o(ring_data[w])
    );
  end

  assign leaf_data_o = ring_data[word_sel_q];

  // RUN WRITER
  logic writer_run_ready;

  assign desc_ready = desc_valid_q && !clear_i && !kill && writer_run_ready;

  dgs_sorter_run_writer u_writer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start_i),
      .clear_i            (clear_i || kill),
      .run_valid_i        (desc_valid_q && !kill),
      .run_ready_o        (writer_run_ready),
      .run_addr_i         (desc_addr_q),
      .run_keys_i         (desc_keys_q),
      .key_valid_i        (key_valid_i),
      .key_ready_o        (key_ready_o),
      .key_i              (key_i),
      .key_last_i         (key_last_i),
      .mem_wr_req_valid_o (mem_wr_req_valid_o),
      .mem_wr_req_ready_i (mem_wr_req_ready_i),
      .mem_wr_req_o       (mem_wr_req_o),
      .mem_wr_valid_o     (mem_wr_valid_o),
      .mem_wr_ready_i     (mem_wr_ready_i),
      .mem_wr_beat_o      (mem_wr_beat_o),
      .mem_wr_resp_valid_i(mem_wr_resp_valid_i),
      .mem_wr_resp_err_i  (mem_wr_resp_err_i),
      .run_done_o         (run_done),
      .fault_o            (writer_fault),
      .idle_o             (writer_idle)
  );

  // STATUS
  assign busy_o = (state_q != SpIdle) || !writer_idle || desc_valid_q || (drop_q != '0);
  assign reads_open_o = (state_q != SpIdle) &&
      !(final_q && ((state_q == SpOffer) || (state_q == SpRun)) && fetch_none);

  logic unused_last;
  assign unused_last = run_beat_i.last;

  // ASSERTIONS
  `DGS_ASSERT_NEVER(long_while_busy, long_valid_i && busy_o, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(read_before_fence, run_req_valid_o && run_req_go_i && !fenced_q, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(fence_with_writes, (state_q == SpFence) && fenced_q, clk_i, rst_ni)
  `DGS_ASSERT(fence_exit, ((state_q == SpFence) && !writer_idle) |=> (state_q != SpSetup), clk_i,
              rst_ni)
  `DGS_ASSERT_NEVER(
      desc_overwrite,
      (state_q == SpSetup) && (leaf_idx_q == (LeafW + 1)'(Leaves - 1)) && !final_q && desc_valid_q,
      clk_i, rst_ni)
  `DGS_ASSERT_NEVER(beat_not_outstanding, run_beat_valid_i && (out_q == '0), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(drop_above_outstanding, drop_q > out_q, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(setup_with_reads_out, (state_q == SpSetup) && (out_q != '0), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(job_done_with_fetch, (state_q == SpRun) && job_done_i && !fetch_none, clk_i,
                    rst_ni)
  `DGS_ASSERT_NEVER(leaf_read_empty, leaf_read_i && (ring_words_q[leaf_i] == '0), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(run_key_without_long, key_valid_i && (state_q == SpIdle) && !clear_i, clk_i,
                    rst_ni)
  `DGS_ASSERT_NEVER(
      run_req_without_room,
      run_req_valid_o && ((reserved_q[pick] + ReservedW'(run_req_beats_o)) > ReservedW'(LeafBeats)),
      clk_i, rst_ni)
  `DGS_ASSERT(job_hold, (job_valid_o && !job_ready_i) |=> (kill || clear_i || $past(kill)
                        || (job_valid_o && $stable(job_o))), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(outstanding_at_start, start_i && (out_q != '0), clk_i, rst_ni)

  for (genvar j = 0; j < Leaves; j++) begin : g_check
    `DGS_ASSERT_NEVER(reserved_over, reserved_q[j] > ReservedW'(LeafBeats), clk_i, rst_ni)
    `DGS_ASSERT_NEVER(ring_above_reserved, (ring_words_q[j] >> 1) > RingWordsW'(reserved_q[j]),
                      clk_i, rst_ni)
  end

endmodule
