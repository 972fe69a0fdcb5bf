module equiv_m34
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       start_i,
    input logic                       clear_i,
    input addr_t                      spill_base_i,
    input logic                       long_valid_i,
    input tile_t                      long_tile_i,
    input logic                       long_half_i,
    input logic      [LongCountW-1:0] long_count_i,
    input logic      [SpillRunsW-1:0] long_runs_i,
    input logic                       term_valid_i,
    input tile_seq_t                  term_seq_i,
    input logic                       job_ready_i,
    input logic                       job_done_i,
    input logic                       leaf_read_i,
    input logic      [           3:0] leaf_i,
    input logic                       run_req_go_i,
    input logic                       run_beat_valid_i,
    input logic      [           3:0] run_beat_leaf_i,
    input rd_beat_t                   run_beat_i,
    input logic                       key_valid_i,
    input logic      [      KeyW-1:0] key_i,
    input logic                       key_last_i,
    input logic                       mem_wr_req_ready_i,
    input logic                       mem_wr_ready_i,
    input logic                       mem_wr_resp_valid_i,
    input logic                       mem_wr_resp_err_i
);

  logic busy, reads_open, drop_valid, drop_half, job_valid, parity, kill, run_req_valid;
  logic key_ready, mem_wr_req_valid, mem_wr_valid;
  logic [MergeWays-1:0] leaf_avail;
  group_t leaf_data;
  mem_job_t job;
  addr_t run_req_addr;
  logic [3:0] run_req_beats, run_req_leaf;
  wr_req_t  mem_wr_req;
  wr_beat_t mem_wr_beat;

  dgs_sorter_spill #(
      .SortEntries(1024)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start_i),
      .clear_i            (clear_i),
      .spill_base_i       (spill_base_i),
      .long_valid_i       (long_valid_i),
      .long_tile_i        (long_tile_i),
      .long_half_i        (long_half_i),
      .long_count_i       (long_count_i),
      .long_runs_i        (long_runs_i),
      .busy_o             (busy),
      .reads_open_o       (reads_open),
      .term_valid_i       (term_valid_i),
      .term_seq_i         (term_seq_i),
      .drop_valid_o       (drop_valid),
      .drop_half_o        (drop_half),
      .job_valid_o        (job_valid),
      .job_ready_i        (job_ready_i),
      .job_o              (job),
      .parity_o           (parity),
      .kill_o             (kill),
      .job_done_i         (job_done_i),
      .leaf_read_i        (leaf_read_i),
      .leaf_i             (leaf_i),
      .leaf_avail_o       (leaf_avail),
      .leaf_data_o        (leaf_data),
      .run_req_valid_o    (run_req_valid),
      .run_req_go_i       (run_req_go_i),
      .run_req_addr_o     (run_req_addr),
      .run_req_beats_o    (run_req_beats),
      .run_req_leaf_o     (run_req_leaf),
      .run_beat_valid_i   (run_beat_valid_i),
      .run_beat_leaf_i    (run_beat_leaf_i),
      .run_beat_i         (run_beat_i),
      .key_valid_i        (key_valid_i),
      .key_ready_o        (key_ready),
      .key_i              (key_i),
      .key_last_i         (key_last_i),
      .mem_wr_req_valid_o (mem_wr_req_valid),
      .mem_wr_req_ready_i (mem_wr_req_ready_i),
      .mem_wr_req_o       (mem_wr_req),
      .mem_wr_valid_o     (mem_wr_valid),
      .mem_wr_ready_i     (mem_wr_ready_i),
      .mem_wr_beat_o      (mem_wr_beat),
      .mem_wr_resp_valid_i(mem_wr_resp_valid_i),
      .mem_wr_resp_err_i  (mem_wr_resp_err_i)
  );

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Until the first job start no band has arrived, so nothing reaches the unit but readies,
  // terms and flushes
  logic job_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) job_seen_q <= 1'b0;
    else if (start_i) job_seen_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (!job_seen_q) begin
      assume (!long_valid_i && !job_done_i && !leaf_read_i && !run_beat_valid_i);
      assume (!key_valid_i && !mem_wr_resp_valid_i);
    end
  end

  // The fault flags feed only the run fetch and the landing of run beats, and the writer's
  // flag only the spill unit's. Until the first start neither may act, and the start clears
  // both, so from then on the mutant holds the state of the design.
  always_comb begin
    if (rst_ni && started_q && !job_seen_q) begin
      assert (!dut.fetch_open);
      assert (!dut.land);
      assert (dut.state_q == 3'd0);  // SpIdle
      assert (!dut.desc_valid_q);
      assert (dut.out_q == '0);
    end
  end

  logic start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) start_q <= 1'b0;
    else start_q <= start_i;
  end

  always_comb begin
    if (rst_ni && start_q) begin
      assert (!dut.fault_q);
      assert (!dut.u_writer.fault_q);
    end
  end

endmodule
