module sorter_run_writer_formal
  import dgs_pkg::*;
  import dgs_sorter_pkg::*;
#(
    parameter int unsigned MaxKeys = 9  // keys per run
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       run_offer_i,
    input logic [3:0] run_keys_i,
    input logic [3:0] run_line_i,    // beat of the run start within its 1 KB
    input logic       key_offer_i,
    input logic       req_ready_i,
    input logic       beat_ready_i,
    input logic       resp_valid_i
);

  localparam int unsigned SeqW = 8;

  logic run_valid, run_ready, key_valid, key_ready, key_last;
  logic [KeyW-1:0] key;
  addr_t run_addr;
  logic req_valid, beat_valid, run_done, fault, idle;
  wr_req_t  req;
  wr_beat_t beat;

  dgs_sorter_run_writer dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (1'b0),
      .clear_i            (1'b0),
      .run_valid_i        (run_valid),
      .run_ready_o        (run_ready),
      .run_addr_i         (run_addr),
      .run_keys_i         (LongCountW'(run_keys_i)),
      .key_valid_i        (key_valid),
      .key_ready_o        (key_ready),
      .key_i              (key),
      .key_last_i         (key_last),
      .mem_wr_req_valid_o (req_valid),
      .mem_wr_req_ready_i (req_ready_i),
      .mem_wr_req_o       (req),
      .mem_wr_valid_o     (beat_valid),
      .mem_wr_ready_i     (beat_ready_i),
      .mem_wr_beat_o      (beat),
      .mem_wr_resp_valid_i(resp_valid_i),
      .mem_wr_resp_err_i  (1'b0),
      .run_done_o         (run_done),
      .fault_o            (fault),
      .idle_o             (idle)
  );

  // RESET IN THE FIRST CLOCK
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // RUN AND KEY SOURCE
  // One run at a time, its keys numbered in merge order. The run base is one beat past a
  // chosen line, so that runs start with short bursts.
  localparam addr_t RunBase = addr_t'(40'h1_0000);

  logic source_open_q;
  logic [3:0] keys_q, sent_q;
  logic [SeqW-1:0] next_key_q;
  logic [3:0] line_q;

  assign run_valid = run_offer_i && !source_open_q && rst_ni;
  assign run_addr = RunBase + addr_t'({run_line_i, 6'b0});
  assign key_valid = key_offer_i && source_open_q;
  assign key = KeyW'(next_key_q);
  assign key_last = (sent_q + 1'b1 == keys_q);

  // Write responses come only for bursts sent whole
  logic [5:0] bursts_sent_q, responses_q;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (run_valid) assume ((run_keys_i != '0) && (run_keys_i <= 4'(MaxKeys)));
    if (resp_valid_i) assume (rst_ni && (responses_q != bursts_sent_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_open_q <= 1'b0;
      keys_q <= '0;
      sent_q <= '0;
      next_key_q <= '0;
      line_q <= '0;
      responses_q <= '0;
    end else begin
      if (run_valid && run_ready) begin
        source_open_q <= 1'b1;
        keys_q <= run_keys_i;
        sent_q <= '0;
        line_q <= run_line_i;
      end
      if (key_valid && key_ready) begin
        sent_q <= sent_q + 1'b1;
        next_key_q <= next_key_q + 1'b1;
        if (key_last) source_open_q <= 1'b0;
      end
      if (resp_valid_i) responses_q <= responses_q + 1'b1;
    end
  end

  // OUTPUT MODEL
  // Runs are queued in order with their key count and first key; beats and bursts are checked
  // against the head run.
  localparam int unsigned RunQueue = 4;

  logic [RunQueue-1:0][3:0] q_keys, q_line;
  logic [RunQueue-1:0][SeqW-1:0] q_first;
  logic [2:0] q_count_q;
  logic [1:0] q_wr_q, q_rd_q;
  logic [3:0] beat_idx_q, req_beat_q;
  logic [1:0] req_run_q;
  logic [3:0] run_beats, head_keys, req_keys, req_run_beats;
  logic beat_fire, req_fire, head_last_beat, req_run_end;

  assign beat_fire = beat_valid && beat_ready_i;
  assign req_fire = req_valid && req_ready_i;
  assign head_keys = q_keys[q_rd_q];
  assign run_beats = 4'((5'(head_keys) + 5'd7) >> 3);
  assign head_last_beat = (beat_idx_q + 1'b1 == run_beats);
  assign req_keys = q_keys[req_run_q];
  assign req_run_beats = 4'((5'(req_keys) + 5'd7) >> 3);
  assign req_run_end = (req_beat_q + 4'(req.len) + 1'b1 == req_run_beats);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_count_q <= '0;
      q_wr_q <= '0;
      q_rd_q <= '0;
      beat_idx_q <= '0;
      bursts_sent_q <= '0;
      req_beat_q <= '0;
      req_run_q <= '0;
    end else begin
      if (run_valid && run_ready) begin
        q_keys[q_wr_q] <= run_keys_i;
        q_line[q_wr_q] <= run_line_i;
        q_first[q_wr_q] <= next_key_q;
        q_wr_q <= q_wr_q + 1'b1;
      end
      if (beat_fire) begin
        beat_idx_q <= head_last_beat ? '0 : beat_idx_q + 1'b1;
        if (head_last_beat) q_rd_q <= q_rd_q + 1'b1;
        if (beat.last) bursts_sent_q <= bursts_sent_q + 1'b1;
      end
      if (req_fire) begin
        req_beat_q <= req_run_end ? '0 : req_beat_q + 4'(req.len) + 1'b1;
        if (req_run_end) req_run_q <= req_run_q + 1'b1;
      end
      q_count_q <= q_count_q + 3'(run_valid && run_ready) - 3'(beat_fire && head_last_beat);
    end
  end

  always_comb begin
    assume (q_count_q < 3'(RunQueue));
    if (rst_ni && started_q && (q_count_q == '0)) assert (!beat_valid && !req_valid);
  end

  // Bursts cover the run's beats in order, W beats carry the keys in merge order
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      if (beat_fire) begin
        for (int k = 0; k < 8; k++) begin
          if (int'(beat_idx_q) * 8 + k < int'(head_keys)) begin
            assert (beat.data[KeyW*k+:KeyW] ==
                    KeyW'(q_first[q_rd_q] + SeqW'(int'(beat_idx_q) * 8 + k)));
          end else begin
            assert (beat.data[KeyW*k+:KeyW] == PadKey);
          end
        end
        assert (beat.strb == '1);
      end
      if (req_fire) begin
        assert (req.addr[5:0] == '0);
        assert (req.len inside {8'd0, 8'd1, 8'd3, 8'd7, 8'd15});
        assert ((req.addr[9:6] & 4'(req.len)) == '0);
        assert (req_beat_q + 4'(req.len) < req_run_beats);
        assert (req.addr == RunBase + (addr_t'(q_line[req_run_q]) << 6) + (addr_t'(req_beat_q) << 6));
      end
    end
  end

  // Reach check for the cover run, a run of five keys or more written out
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) cover (beat_fire && head_last_beat && (head_keys >= 4'd5));
  end

endmodule
