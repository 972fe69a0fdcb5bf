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

  logic [PtrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [CountW-1:0] count_d, count_q, cancel_d, cancel_q;
  logic accept;
  logic entry_cancel_q;
  logic [EntryW-1:0] entry;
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
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      cancel_q <= '0;
      entry_cancel_q <= 1'b0;
      entry_valid_o <= 1'b0;
    end else begin
      count_q <= count_d;
      cancel_q <= cancel_d;
      entry_valid_o <= pop_i;
      if (accept) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
        entry_cancel_q <= (cancel_q != '0);
      end
    end
  end

  // ENTRY STORAGE
  dgs_ram_1r1w #(
      .Width(EntryW),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (accept),
      .waddr_i(wr_ptr_q),
      .wdata_i({submit_valid_i, submit_job_i}),
      .re_i   (pop_i),
      .raddr_i(rd_ptr_q),
      .rdata_o(entry)
  );

  assign entry_job_o = entry[EntryW-2:0];
  assign entry_ok_o = entry[EntryW-1];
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
  `DGS_ASSERT(count_in_range, count_q <= CountW'(Depth), clk_i, rst_ni)
  `DGS_ASSERT(cancel_in_range, cancel_q <= count_q, clk_i, rst_ni)
  `DGS_ASSERT(jobs_counted_once,
              (int'(count_q) + int'(running_i) + int'(unread_o)) <= StatusFifoDepth, clk_i, rst_ni)

endmodule
