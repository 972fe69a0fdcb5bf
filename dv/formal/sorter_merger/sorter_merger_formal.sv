module sorter_merger_formal
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
#(
    parameter int unsigned Runs = 2,  // runs of one 256-bit word each
    parameter int unsigned ValueW = 3,
    localparam int unsigned Keys = 4 * Runs,
    localparam int unsigned IdxW = $clog2(Keys)
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             clear_i,
    input logic                             job_offer_i,
    input logic [     1:0]                  job_runs_i,
    input logic [     2:0]                  job_last_keys_i,  // keys in the last run
    input logic [Runs-1:0][3:0][ValueW-1:0] job_keys_i,
    input logic [IdxW-1:0]                  watched_i,
    input logic                             grant_i,
    input logic                             key_ready_i
);

  localparam int unsigned CountW = 4;

  // Watched key, chosen in the first clock and held
  logic [IdxW-1:0] watched, watched_q;

  assign watched = watched_i;

  always_ff @(posedge clk_i) watched_q <= watched_i;

  logic job_valid, job_ready, read_valid, read_bank, key_valid, key_half;
  logic run_valid, run_last, finish_valid, finish_half, finish_dropped, finish_memory, busy;
  logic mem_mode, tile_ready;
  logic [3:0] read_leaf;
  logic [3:0] read_addr;
  logic [Regions-1:0] finish_regions;
  logic [KeyW-1:0] run_key;
  mem_job_t job;
  key_tok_t tok;
  group_t mem_data_q;

  dgs_sorter_merger #(
      .SortEntries(64)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .tile_valid_i    (1'b0),
      .tile_ready_o    (tile_ready),
      .tile_i          ('0),
      .mem_job_valid_i (job_valid),
      .mem_job_ready_o (job_ready),
      .mem_job_i       (job),
      .mem_kill_i      (1'b0),
      .mem_avail_i     ('1),
      .mem_data_i      (mem_data_q),
      .mem_mode_o      (mem_mode),
      .read_valid_o    (read_valid),
      .read_grant_i    (grant_i),
      .read_leaf_o     (read_leaf),
      .read_bank_o     (read_bank),
      .read_addr_o     (read_addr),
      .bank_data_i     ('0),
      .term_valid_i    (1'b0),
      .term_seq_i      ('0),
      .key_valid_o     (key_valid),
      .key_ready_i     (key_ready_i),
      .key_tok_o       (tok),
      .key_half_o      (key_half),
      .run_valid_o     (run_valid),
      .run_ready_i     (1'b0),
      .run_key_o       (run_key),
      .run_last_o      (run_last),
      .finish_valid_o  (finish_valid),
      .finish_regions_o(finish_regions),
      .finish_half_o   (finish_half),
      .finish_dropped_o(finish_dropped),
      .finish_memory_o (finish_memory),
      .busy_o          (busy)
  );

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // MEMORY JOB
  // Every run but the last holds four keys and the last one to four, padded to the word.
  // Keys are distinct, as (depth, index) keys of one tile are, and sorted within a run.
  logic open_q;  // job offered and not yet ended
  logic accepted_q;
  logic [1:0] runs_q;
  logic [2:0] last_keys_q;
  logic [Runs-1:0][3:0][ValueW-1:0] keys_q;
  logic [CountW-1:0] count;
  logic [Runs-1:0][3:0][KeyW-1:0] run_word;

  assign count = CountW'(4 * (runs_q - 1'b1)) + CountW'(last_keys_q);
  assign job_valid = open_q && !accepted_q;

  always_comb begin
    job = '0;
    job.tile.seq = tile_seq_t'(7);
    job.count = LongCountW'(count);
    job.runs = RunCountW'(runs_q);
    job.run_words = LeafWordsW'(1);
    job.last_words = LeafWordsW'(1);
  end

  for (genvar r = 0; r < Runs; r++) begin : g_run
    for (genvar k = 0; k < 4; k++) begin : g_key
      assign run_word[r][k] = ((r + 1 == int'(runs_q)) && (k >= int'(last_keys_q))) ? PadKey :
          KeyW'(keys_q[r][k]);
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) begin
      assume (watched_i == watched_q);
      assume ((runs_q != '0) && (runs_q <= 2'(Runs)));
      assume ((last_keys_q != '0) && (last_keys_q <= 3'd4));
      assume (int'(watched) < int'(count));
      for (int a = 0; a < Keys; a++) begin
        for (int b = 0; b < Keys; b++) begin
          if ((a < b) && (b < int'(count))) assume (keys_q[a/4][a%4] != keys_q[b/4][b%4]);
        end
        if ((a % 4 != 0) && (a < int'(count))) assume (keys_q[a/4][a%4-1] < keys_q[a/4][a%4]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      accepted_q <= 1'b0;
    end else if (clear_i) begin
      open_q <= 1'b0;
      accepted_q <= 1'b0;
    end else begin
      if (!open_q && job_offer_i) open_q <= 1'b1;
      if (job_valid && job_ready) accepted_q <= 1'b1;
      if (key_valid && key_ready_i && (tok.kind == TokEnd)) begin
        open_q <= 1'b0;
        accepted_q <= 1'b0;
      end
    end
  end

  // A new job's contents are chosen when it is offered
  always_ff @(posedge clk_i) begin
    if (!open_q || clear_i || !started_q) begin
      runs_q <= job_runs_i;
      last_keys_q <= job_last_keys_i;
      keys_q <= job_keys_i;
    end
  end

  // Prefetch data one clock after the grant, each leaf holds one word
  always_ff @(posedge clk_i) begin
    mem_data_q <= '1;
    for (int r = 0; r < Runs; r++) begin
      if (read_leaf == 4'(r)) mem_data_q <= run_word[r];
    end
  end

  // KEY STREAM CHECK
  logic in_tile_q, have_last_q;
  logic [KeyW-1:0] last_q;
  logic [CountW-1:0] items_q, watched_seen_q;
  logic [KeyW-1:0] watched_key;
  logic tok_fire;

  assign watched_key = KeyW'(keys_q[watched/4][watched%4]);
  assign tok_fire = key_valid && key_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tile_q <= 1'b0;
      have_last_q <= 1'b0;
      items_q <= '0;
      watched_seen_q <= '0;
    end else if (clear_i) begin
      in_tile_q <= 1'b0;
      have_last_q <= 1'b0;
      items_q <= '0;
      watched_seen_q <= '0;
    end else if (tok_fire) begin
      unique case (tok.kind)
        TokStart: begin
          in_tile_q <= 1'b1;
          have_last_q <= 1'b0;
          items_q <= '0;
          watched_seen_q <= '0;
        end
        TokItem: begin
          have_last_q <= 1'b1;
          items_q <= items_q + 1'b1;
          watched_seen_q <= watched_seen_q + CountW'(tok.key == watched_key);
        end
        default: in_tile_q <= 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_fire) last_q <= tok.key;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q && !clear_i) begin
      assert (!run_valid);
      if (tok_fire) begin
        assert (accepted_q);
        assert (tok.tile.seq == tile_seq_t'(7));
        if (tok.kind == TokStart) assert (!in_tile_q);
        if (tok.kind == TokItem) begin
          assert (in_tile_q);
          assert (items_q < count);
          assert (tok.key != PadKey);
          if (have_last_q) assert (last_q < tok.key);
        end
        if (tok.kind == TokEnd) begin
          assert (in_tile_q);
          assert (items_q == count);
          assert (watched_seen_q == CountW'(1));
        end
      end
    end
  end

  // Reach check for the cover run, a job of two runs ended
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q && !clear_i)
      cover (tok_fire && (tok.kind == TokEnd) && (runs_q == 2'd2));
  end

endmodule
