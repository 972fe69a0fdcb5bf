// Job queue in RAM, cancel count for ABORT and the status FIFO.
`include "dgs_assert.svh"

module dgs_ctrl_queue
  import dgs_pkg::*;
#(
    localparam int unsigned StatW  = 16 + 4 + 32,
    localparam int unsigned CountW = 4
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // submit and abort
    input  logic              submit_i,
    input  job_t              submit_job_i,
    input  logic              submit_valid_i,
    output logic              refused_o,
    input  logic              abort_i,
    // head of the queue
    input  logic              pop_i,
    output logic              entry_cancel_o,
    output logic              entry_ok_o,
    output job_t              entry_job_o,
    output logic              entry_valid_o,
    output logic              entry_ready_o,
    output logic [CountW-1:0] queued_o,
    // status words
    input  logic              running_i,
    input  logic              post_i,
    input  logic [ StatW-1:0] post_word_i,
    input  logic              stat_pop_i,
    output logic              stat_valid_o,
    output logic [ StatW-1:0] stat_word_o,
    output logic [CountW-1:0] unread_o
);

  localparam int unsigned Depth = JobQueueDepth;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned EntryW = $bits(job_t) + 1;
  localparam int unsigned Beats = 3;
  localparam int unsigned BeatW = (EntryW + Beats - 1) / Beats;
  localparam int unsigned PaddedW = Beats * BeatW;
  localparam int unsigned BeatIdxW = $clog2(Beats);
  localparam int unsigned BeatSlots = 2 ** BeatIdxW;
  localparam int unsigned RamDepth = Depth * BeatSlots;

  logic [PtrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [CountW-1:0] count_d, count_q, cancel_d, cancel_q;
  logic accept;
  logic entry_cancel_q;
  logic stat_in_ready;

  // CAPACITY, every job counted once as queued, running or unread
  // The depth check matters only if a unit reports busy while no job runs
  assign accept = submit_i && (count_q != CountW'(Depth)) &&
      ((int'(count_q) + int'(running_i) + int'(unread_o)) < StatusFifoDepth);
  assign refused_o = submit_i && !accept;

  always_comb begin
    count_d  = count_q;
    cancel_d = cancel_q;
    if (accept) begin
      count_d = count_d + 1'b1;
    end
    if (pop_i) begin
      count_d = count_d - 1'b1;
      if (cancel_q != '0) begin
        cancel_d = cancel_q - 1'b1;
      end
    end
    // Entries queued at the abort are cancelled, the one popped this cycle is aborted as running
    if (abort_i) begin
      cancel_d = count_q - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      cancel_q <= '0;
      entry_cancel_q <= 1'b0;
      entry_valid_o <= 1'b0;
    end else begin
      count_q <= count_d;
      cancel_q <= cancel_d;
      entry_valid_o <= pop_i;
      if (pop_i) begin
        entry_cancel_q <= (cancel_q != '0);
      end
    end
  end

  // ENTRY STORAGE
  // An entry moves in three beats, written from the staging registers in the
  // clock of the submit and the two after it. The register port takes at
  // least three clocks per write, so the staging registers hold still for
  // those beats and the next submit never meets a write in progress.
  logic [PaddedW-1:0] submit_entry;
  logic [BeatSlots*BeatW-1:0] submit_beats;
  logic load_direct;
  logic writing_q;
  logic [BeatIdxW-1:0] write_beat_d, write_beat_q;
  logic ram_we;
  logic [BeatIdxW-1:0] ram_wbeat;
  logic [BeatW-1:0] ram_wdata, ram_rdata;
  logic [PtrW:0] stored_d, stored_q;  // entries in the RAM not yet taken to the head

  // The check result sits in beat 0, which is written in the clock of the submit
  assign submit_entry = PaddedW'({submit_job_i, submit_valid_i});

  always_comb begin
    ram_we = 1'b0;
    ram_wbeat = write_beat_q;
    write_beat_d = write_beat_q;
    if (accept && !load_direct) begin
      ram_we = 1'b1;
      ram_wbeat = '0;
      write_beat_d = BeatIdxW'(1);
    end else if (writing_q) begin
      ram_we = 1'b1;
      write_beat_d = write_beat_q + 1'b1;
    end
  end

  // Beat number 3 comes up only while no beat is written. It selects beat 2
  // again, which is the mux that three beats need anyway, so the write data is
  // never x.
  assign submit_beats = {submit_entry[PaddedW-1-:BeatW], submit_entry};
  assign ram_wdata = submit_beats[ram_wbeat*BeatW+:BeatW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q <= 1'b0;
      write_beat_q <= '0;
      wr_ptr_q <= '0;
    end else begin
      write_beat_q <= write_beat_d;
      if (accept && !load_direct) begin
        writing_q <= 1'b1;
      end else if (writing_q && (write_beat_q == BeatIdxW'(Beats - 1))) begin
        writing_q <= 1'b0;
        wr_ptr_q  <= wr_ptr_q + 1'b1;
      end
    end
  end

  // HEAD ENTRY
  // The head is loaded ahead of its pop, so the entry still comes one clock
  // after the pop. A submit to an empty queue goes straight to the head.
  logic [PaddedW-1:0] head_q;
  logic head_valid_q;
  logic filling_q;
  logic fill_start;
  logic reading_q;
  logic [BeatIdxW-1:0] read_beat_q, ram_rbeat;
  logic ram_re;
  logic capture_q;
  logic [BeatIdxW-1:0] capture_beat_q;

  assign load_direct = accept && !head_valid_q && !filling_q && (stored_q == '0);
  assign fill_start = (stored_q != '0) && !filling_q && (!head_valid_q || pop_i);
  assign ram_re = fill_start || reading_q;
  assign ram_rbeat = fill_start ? '0 : read_beat_q;

  always_comb begin
    stored_d = stored_q;
    if (accept && !load_direct) begin
      stored_d = stored_d + 1'b1;
    end
    if (fill_start) begin
      stored_d = stored_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= '0;
      rd_ptr_q <= '0;
      reading_q <= 1'b0;
      read_beat_q <= '0;
      filling_q <= 1'b0;
      head_valid_q <= 1'b0;
      capture_q <= 1'b0;
      capture_beat_q <= '0;
    end else begin
      stored_q <= stored_d;
      capture_q <= ram_re;
      capture_beat_q <= ram_rbeat;
      if (fill_start) begin
        reading_q   <= 1'b1;
        read_beat_q <= BeatIdxW'(1);
        filling_q   <= 1'b1;
      end else if (reading_q) begin
        if (read_beat_q == BeatIdxW'(Beats - 1)) begin
          reading_q <= 1'b0;
          rd_ptr_q  <= rd_ptr_q + 1'b1;
        end else begin
          read_beat_q <= read_beat_q + 1'b1;
        end
      end
      if (pop_i) begin
        head_valid_q <= 1'b0;
      end
      if (load_direct || (capture_q && (capture_beat_q == BeatIdxW'(Beats - 1)))) begin
        head_valid_q <= 1'b1;
        filling_q <= 1'b0;
      end
    end
  end

  // The popped entry stays in the head for the clock after the pop
  always_ff @(posedge clk_i) begin
    if (load_direct) begin
      head_q <= submit_entry;
    end else if (capture_q) begin
      head_q[capture_beat_q*BeatW+:BeatW] <= ram_rdata;
    end
  end

  dgs_ram_1r1w #(
      .Width(BeatW),
      .Depth(RamDepth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i({wr_ptr_q, ram_wbeat}),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i({rd_ptr_q, ram_rbeat}),
      .rdata_o(ram_rdata)
  );

  assign entry_job_o = head_q[EntryW-1:1];
  assign entry_ok_o = head_q[0];
  assign entry_ready_o = head_valid_q;

  // Padding of the last beat carries nothing
  logic unused_padding;
  assign unused_padding = ^head_q[PaddedW-1:EntryW];
  assign entry_cancel_o = entry_cancel_q;
  assign queued_o = count_q;

  // STATUS FIFO
  dgs_fifo #(
      .Width(StatW),
      .Depth(StatusFifoDepth)
  ) u_status (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (post_i),
      .in_ready_o (stat_in_ready),
      .in_data_i  (post_word_i),
      .out_valid_o(stat_valid_o),
      .out_ready_i(stat_pop_i),
      .out_data_o (stat_word_o),
      .count_o    (unread_o)
  );

  `DGS_ASSERT(post_has_room, post_i |-> stat_in_ready, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(pop_empty, pop_i && (count_q == '0), clk_i, rst_ni)
  `DGS_ASSERT(pop_loaded, pop_i |-> head_valid_q, clk_i, rst_ni)
  `DGS_ASSERT(entries_counted,
              int'(count_q) == int'(head_valid_q) + int'(filling_q) + int'(stored_q), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(submit_while_writing, submit_i && writing_q, clk_i, rst_ni)
  `DGS_ASSERT(staging_held, writing_q |-> $stable(submit_entry), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(read_before_write,
                    ram_re && writing_q && (rd_ptr_q == wr_ptr_q) && (ram_rbeat >= write_beat_q),
                    clk_i, rst_ni)
  `DGS_ASSERT(count_in_range, count_q <= CountW'(Depth), clk_i, rst_ni)
  `DGS_ASSERT(cancel_in_range, cancel_q <= count_q, clk_i, rst_ni)
  `DGS_ASSERT(beat_in_range, ram_we |-> (ram_wbeat < BeatIdxW'(Beats)), clk_i, rst_ni)
  `DGS_ASSERT(jobs_counted_once,
              (int'(count_q) + int'(running_i) + int'(unread_o)) <= StatusFifoDepth, clk_i, rst_ni)

endmodule
