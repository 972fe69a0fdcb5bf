// Splat fetch: record cache, miss tracking and the splat queue with three tiles in flight.
`include "dgs_assert.svh"

module dgs_splat_fetch (
    input logic clk_i,
    input logic rst_ni,
    input dgs_pkg::job_t job_i,
    input logic job_start_i,
    input logic job_flush_i,
    output logic idle_o,
    input logic [1:0] key_valid_i,
    output logic [1:0] key_ready_o,
    input dgs_pkg::key_tok_t [1:0] key_tok_i,
    // memory port client, reads
    output logic mem_rd_req_valid_o,
    input logic mem_rd_req_ready_i,
    output dgs_pkg::rd_req_t mem_rd_req_o,
    input logic mem_rd_valid_i,
    output logic mem_rd_ready_o,
    input dgs_pkg::rd_beat_t mem_rd_beat_i,
    // ping-pong splat queue, half p holds tiles whose sequence tag has parity p
    output logic [1:0] splat_valid_o,
    input logic [1:0] splat_ready_i,
    output dgs_pkg::splat_tok_t [1:0] splat_tok_o,
    input logic term_valid_i,
    input dgs_pkg::tile_seq_t term_seq_i,
    output logic perf_gather_o
);

  import dgs_pkg::*;
  import dgs_splat_pkg::*;

  localparam int unsigned Regions = 3;
  localparam int unsigned RegionW = $clog2(Regions);
  localparam int unsigned RegionSlots = 2 ** RegionW;
  localparam int unsigned RegionEntries = 512;
  localparam int unsigned RegionCountW = $clog2(RegionEntries + 1);
  localparam int unsigned MissDepth = 8;  // per fill-number parity
  localparam int unsigned FillDepth = 128;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned TagBanks = 8;
  localparam int unsigned TagBankW = $clog2(TagBanks);
  localparam int unsigned BankSets = Sets / TagBanks;
  localparam int unsigned BankSetW = SetW - TagBankW;

  typedef struct packed {
    addr_t            addr;
    logic [LineW-1:0] line;
  } miss_t;

  typedef struct packed {
    logic             lane;
    logic [LineW-1:0] line;
  } fill_t;

  logic clear;
  assign clear = job_start_i || job_flush_i;

  // JOB FIELDS
  // Taken in every clock, since the control unit holds the job from the clock
  // before the start pulse to the end of the job
  job_t job_q;

  always_ff @(posedge clk_i) begin
    job_q <= job_i;
  end

  function automatic logic [RegionW-1:0] region_step(logic [RegionW-1:0] region, logic [1:0] steps);
    logic [2:0] sum;
    sum = 3'(region) + 3'(steps);
    return (sum >= 3'(Regions)) ? RegionW'(sum - 3'(Regions)) : RegionW'(sum);
  endfunction

  // RASTER POSITION
  // The current tile, the next one and the one after own the three queue regions in rotation.
  // Output half p serves whichever of the current and the next tile has parity p.
  tile_seq_t cur_seq_q, next_seq_q, after_seq_q;
  logic [ItemW-1:0] consumed_q;
  logic [RegionW-1:0] cur_region_q;
  logic [1:0][Regions-1:0] serve_q;  // region that feeds each output half, one-hot
  logic [1:0] take, take_item, take_end;
  logic advance, drop_now;
  logic [1:0] drop_half;
  logic [Regions-1:0] drop_region;

  for (genvar h = 0; h < 2; h++) begin : g_take
    assign take[h] = splat_valid_o[h] && splat_ready_i[h];
    assign take_item[h] = take[h] && (splat_tok_o[h].kind == TokItem) &&
        (splat_tok_o[h].tile.seq == cur_seq_q);
    assign take_end[h] = take[h] && (splat_tok_o[h].kind == TokEnd) &&
        (splat_tok_o[h].tile.seq == cur_seq_q);
    assign drop_half[h] = drop_now && (cur_seq_q[0] == 1'(h));
  end

  assign drop_now = term_valid_i && (term_seq_i == cur_seq_q) && !clear;
  assign advance  = drop_now || (take_end != '0);

  for (genvar r = 0; r < Regions; r++) begin : g_drop_region
    assign drop_region[r] = drop_now && (cur_region_q == RegionW'(r));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_seq_q <= '0;
      next_seq_q <= 16'd1;
      after_seq_q <= 16'd2;
      consumed_q <= '0;
      cur_region_q <= '0;
      serve_q <= {3'b010, 3'b001};
    end else if (clear) begin
      cur_seq_q <= '0;
      next_seq_q <= 16'd1;
      after_seq_q <= 16'd2;
      consumed_q <= '0;
      cur_region_q <= '0;
      serve_q <= {3'b010, 3'b001};
    end else if (advance) begin
      cur_seq_q <= next_seq_q;
      next_seq_q <= after_seq_q;
      after_seq_q <= after_seq_q + 1'b1;
      consumed_q <= '0;
      cur_region_q <= region_step(cur_region_q, 2'd1);
      // the half of the finished tile now serves the tile after next
      serve_q[cur_seq_q[0]] <= {serve_q[cur_seq_q[0]][0], serve_q[cur_seq_q[0]][Regions-1:1]};
    end else if (take_item != '0) begin
      consumed_q <= consumed_q + 1'b1;
    end
  end

  // FILL COUNTERS, fills return in issue order
  logic [FillW-1:0] issued_q, returned_q;

  // STREAM INPUTS, tokens of a terminated tile are dropped
  logic [1:0] drop_active_q;
  tile_seq_t [1:0] drop_seq_q;
  logic [1:0] in_valid, in_pop, in_discard, in_space, seen_drop, new_drop;
  key_tok_t [1:0] in_tok;
  logic [1:0][1:0] in_count_unused;

  for (genvar p = 0; p < 2; p++) begin : g_in
    dgs_fifo #(
        .Width($bits(key_tok_t)),
        .Depth(2)
    ) u_in (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (clear),
        .in_valid_i (key_valid_i[p] && !job_flush_i),
        .in_ready_o (in_space[p]),
        .in_data_i  (key_tok_i[p]),
        .out_valid_o(in_valid[p]),
        .out_ready_i(in_pop[p]),
        .out_data_o (in_tok[p]),
        .count_o    (in_count_unused[p])
    );

    assign key_ready_o[p] = in_space[p] || job_flush_i;
    assign seen_drop[p] = drop_active_q[p] && (in_tok[p].tile.seq == drop_seq_q[p]);
    assign new_drop[p] = drop_half[p] && (in_tok[p].tile.seq == term_seq_i);
    assign in_discard[p] = in_valid[p] && (seen_drop[p] || new_drop[p]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drop_active_q[p] <= 1'b0;
        drop_seq_q[p] <= '0;
      end else if (clear) begin
        drop_active_q[p] <= 1'b0;
      end else if (drop_half[p]) begin
        drop_active_q[p] <= 1'b1;
        drop_seq_q[p] <= term_seq_i;
      end else if (in_valid[p] && (in_tok[p].tile.seq != drop_seq_q[p])) begin
        drop_active_q[p] <= 1'b0;
      end
    end
  end

  // REGION OCCUPANCY AND RUN-AHEAD
  logic [Regions-1:0][RegionCountW-1:0] used_q, used;
  logic [Regions-1:0] issue_region, issue_region_q, take_region, ended_q;
  logic [1:0][Regions-1:0] issue_to;
  logic [9:0] cap;
  logic [RegionSlots-1:0][RegionCountW-1:0] used_slot;
  logic [RegionSlots-1:0] ended_slot;

  assign cap = (job_q.run_ahead == '0) ? 10'd1 :
      (job_q.run_ahead > 9'(RegionEntries - 2)) ? 10'(RegionEntries - 2) : 10'(job_q.run_ahead);

  for (genvar r = 0; r < Regions; r++) begin : g_used
    assign issue_region[r] = issue_to[0][r] || issue_to[1][r];
    assign take_region[r] = (take[0] && serve_q[0][r]) || (take[1] && serve_q[1][r]);

    // An issue is counted a clock late, which keeps the count adder off the lookup path
    assign used[r] = used_q[r] + RegionCountW'(issue_region_q[r]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        used_q[r] <= '0;
        issue_region_q[r] <= 1'b0;
      end else if (clear || drop_region[r]) begin
        used_q[r] <= '0;
        issue_region_q[r] <= 1'b0;
      end else begin
        used_q[r] <= used_q[r] + RegionCountW'(issue_region_q[r]) - RegionCountW'(take_region[r]);
        issue_region_q[r] <= issue_region[r];
      end
    end
  end

  // Region number 3 never occurs. It reads region 2 again, which is the mux
  // that three regions need anyway, so these reads are never x.
  assign used_slot  = {used[Regions-1], used};
  assign ended_slot = {ended_q[Regions-1], ended_q};

  // TAG SWEEP AT JOB START, every bank at once
  logic sweep_q;
  logic [BankSetW-1:0] sweep_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b0;
      sweep_set_q <= '0;
    end else if (job_start_i) begin
      sweep_q <= 1'b1;
      sweep_set_q <= '0;
    end else if (sweep_q) begin
      sweep_set_q <= sweep_set_q + 1'b1;
      if (sweep_set_q == BankSetW'(BankSets - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  // LOOKUP ISSUE
  // Each stream has a read stage and a slot behind it, and a tag store copy of its own. The
  // read stage takes the set from the tag RAM and the slot resolves the lookup from the way
  // state that was taken as the lookup entered it.
  logic [1:0] read_valid_q, read_fresh_q, read_fwd_q, read_move, read_free;
  lookup_t [1:0] read_q;
  logic [1:0][SetW-1:0] read_set_q;
  set_t [1:0] read_tags_q, read_fwd_data_q, read_tags;
  logic [1:0] slot_valid_q, slot_go, slot_free, slot_dropped, slot_item, slot_head, slot_hit;
  logic [1:0] slot_pin_ok, slot_victim, slot_can, slot_write, slot_miss, slot_lose, slot_claim;
  logic [1:0] miss_go;
  lookup_t [1:0] slot_q;
  logic [1:0][SetW-1:0] slot_set_q;
  set_t [1:0] slot_tags_q, slot_next;
  way_state_t [1:0] slot_state_q;
  entry_t [1:0] slot_entry;
  logic [1:0] want, issue;
  lookup_t [1:0] source;
  logic [1:0][ItemW-1:0] item_count_q;
  logic [1:0][SetW-1:0] source_set;
  logic [1:0][FillW-1:0] slot_fill;
  logic [FillW-1:0] issued_bound;
  logic lead, cur_done;
  logic [WayW-1:0] rot_q;
  logic miss_space;
  logic [1:0] queue_push;

  // tag banks, one copy per reading stream
  logic [TagBanks-1:0] tag_we;
  logic [1:0][TagBanks-1:0] tag_re;
  logic [TagBanks-1:0][BankSetW-1:0] tag_waddr;
  logic [1:0][TagBanks-1:0][BankSetW-1:0] tag_raddr;
  set_t [TagBanks-1:0] tag_wdata;
  set_t [1:0][TagBanks-1:0] tag_rdata;

  // The current tile's stream leads until it has passed its TokEnd, and then carries the tile
  // after next, so the next tile's stream leads. The stream that leads is never held back by
  // the other one.
  assign cur_done = ended_slot[cur_region_q];
  assign lead = cur_seq_q[0] ^ cur_done;

  for (genvar p = 0; p < 2; p++) begin : g_source
    tile_seq_t seq;
    logic in_window, room;
    logic [1:0] offset;
    logic [RegionW-1:0] region;

    assign source[p].tok = in_tok[p];
    assign source[p].idx = (in_tok[p].kind == TokItem) ? item_count_q[p] : '0;
    assign source_set[p] = set_of(source[p].tok.tile.view, source[p].tok.key[SetW-1:0]);
    assign seq = source[p].tok.tile.seq;
    assign in_window = (seq == cur_seq_q) || (seq == next_seq_q) || (seq == after_seq_q);
    assign offset = (seq == cur_seq_q) ? 2'd0 : (seq == next_seq_q) ? 2'd1 : 2'd2;
    assign region = region_step(cur_region_q, offset);
    assign room = (source[p].tok.kind == TokItem) ? (10'(used_slot[region]) < cap) :
        (used_slot[region] < RegionCountW'(RegionEntries));
    for (genvar r = 0; r < Regions; r++) begin : g_to
      assign issue_to[p][r] = issue[p] && (region == RegionW'(r));
    end
    assign want[p] = in_valid[p] && !in_discard[p] && in_window && room && !drop_half[p] &&
        !sweep_q && !clear;
    assign slot_free[p] = !slot_valid_q[p] || slot_go[p];
    assign read_move[p] = read_valid_q[p] && slot_free[p];
    assign read_free[p] = !read_valid_q[p] || read_move[p];
    assign issue[p] = want[p] && read_free[p];
    assign in_pop[p] = in_discard[p] || issue[p];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_count_q <= '0;
    end else if (clear) begin
      item_count_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (issue[p]) begin
          if (in_tok[p].kind == TokStart) begin
            item_count_q[p] <= '0;
          end else if (in_tok[p].kind == TokItem) begin
            item_count_q[p] <= item_count_q[p] + 1'b1;
          end
        end
      end
    end
  end

  // TAG STORE, banked by the low set bits, both copies take every write
  for (genvar b = 0; b < TagBanks; b++) begin : g_tags
    logic [1:0] writer;

    assign writer[0] = slot_write[0] && (slot_set_q[0][TagBankW-1:0] == TagBankW'(b));
    assign writer[1] = slot_write[1] && (slot_set_q[1][TagBankW-1:0] == TagBankW'(b));
    assign tag_we[b] = sweep_q || (writer != '0);
    assign tag_waddr[b] = sweep_q ? sweep_set_q : writer[1] ? slot_set_q[1][SetW-1:TagBankW] :
        slot_set_q[0][SetW-1:TagBankW];
    assign tag_wdata[b] = sweep_q ? '0 : writer[1] ? slot_next[1] : slot_next[0];

    for (genvar c = 0; c < 2; c++) begin : g_copy
      // A stream reads whenever it has a token, so the read does not wait for the lookup result
      assign tag_re[c][b] = want[c] && (source_set[c][TagBankW-1:0] == TagBankW'(b));
      assign tag_raddr[c][b] = source_set[c][SetW-1:TagBankW];

      dgs_ram_1r1w #(
          .Width($bits(set_t)),
          .Depth(BankSets)
      ) u_tags (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .we_i   (tag_we[b]),
          .waddr_i(tag_waddr[b]),
          .wdata_i(tag_wdata[b]),
          .re_i   (tag_re[c][b]),
          .raddr_i(tag_raddr[c][b]),
          .rdata_o(tag_rdata[c][b])
      );
    end

    `DGS_ASSERT_NEVER(two_writers, writer == 2'b11, clk_i, rst_ni)
  end

  // Every copy of a set that a stage holds takes the writes of both slots, so two streams can
  // look up one set at once. Two slots never write one set in a clock, as they share its bank.
  function automatic set_t snoop(set_t tags, logic [SetW-1:0] set, logic [1:0] write,
                                 logic [1:0][SetW-1:0] write_set, set_t [1:0] write_data);
    set_t result;
    result = tags;
    for (int k = 0; k < 2; k++) begin
      if (write[k] && (write_set[k] == set)) begin
        result = write_data[k];
      end
    end
    return result;
  endfunction

  assign issued_bound = issued_q + FillW'(2);

  // READ STAGES AND SLOTS
  for (genvar p = 0; p < 2; p++) begin : g_slot
    logic [TagBankW-1:0] bank;
    set_t read_now, slot_now;
    way_state_t read_state, slot_state;

    assign bank = read_set_q[p][TagBankW-1:0];
    assign read_tags[p] = !read_fresh_q[p] ? read_tags_q[p] :
        read_fwd_q[p] ? read_fwd_data_q[p] : tag_rdata[p][bank];
    assign read_now = snoop(read_tags[p], read_set_q[p], slot_write, slot_set_q, slot_next);
    assign slot_now = snoop(slot_tags_q[p], slot_set_q[p], slot_write, slot_set_q, slot_next);

    // The way states are taken from the stage's own copy, and a write of the other slot in
    // this clock is patched in afterwards, which keeps the full state logic off the write path
    way_state_t read_own, slot_own;
    way_state_t [1:0] read_patched, slot_patched;
    logic [1:0] read_snooped, slot_snooped;

    logic [TagW-1:0] read_tag, slot_tag;

    assign read_tag = tag_of(read_q[p].tok.tile.view, read_q[p].tok.key[GaussIdxW-1:SetW]);
    assign slot_tag = tag_of(slot_q[p].tok.tile.view, slot_q[p].tok.key[GaussIdxW-1:SetW]);
    assign read_own = state_of(
        read_tags[p], read_tag, cur_seq_q, consumed_q, issued_bound, returned_q
    );
    assign slot_own = state_of(
        slot_tags_q[p], slot_tag, cur_seq_q, consumed_q, issued_bound, returned_q
    );
    for (genvar k = 0; k < 2; k++) begin : g_patch
      logic [TagW-1:0] writer_tag;

      assign writer_tag = tag_of(slot_q[k].tok.tile.view, slot_q[k].tok.key[GaussIdxW-1:SetW]);
      assign read_snooped[k] = slot_write[k] && (slot_set_q[k] == read_set_q[p]);
      assign slot_snooped[k] = slot_write[k] && (slot_set_q[k] == slot_set_q[p]);
      assign read_patched[k] = state_written(
          read_own,
          slot_entry[k].line[WayW-1:0],
          !slot_hit[k],
          writer_tag == read_tag,
          slot_q[k].tok.tile.seq,
          cur_seq_q
      );
      assign slot_patched[k] = state_written(
          slot_own,
          slot_entry[k].line[WayW-1:0],
          !slot_hit[k],
          writer_tag == slot_tag,
          slot_q[k].tok.tile.seq,
          cur_seq_q
      );
    end
    assign read_state = read_snooped[0] ? read_patched[0] :
        read_snooped[1] ? read_patched[1] : read_own;
    assign slot_state = slot_snooped[0] ? slot_patched[0] :
        slot_snooped[1] ? slot_patched[1] : slot_own;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_valid_q[p] <= 1'b0;
        read_fresh_q[p] <= 1'b0;
        read_fwd_q[p]   <= 1'b0;
        slot_valid_q[p] <= 1'b0;
      end else if (clear) begin
        read_valid_q[p] <= 1'b0;
        read_fresh_q[p] <= 1'b0;
        read_fwd_q[p]   <= 1'b0;
        slot_valid_q[p] <= 1'b0;
      end else begin
        read_fresh_q[p] <= issue[p];
        if (issue[p]) begin
          read_valid_q[p] <= 1'b1;
          // A write to the same set in this clock is not seen by the read
          read_fwd_q[p] <= (slot_write[0] && (slot_set_q[0] == source_set[p])) ||
              (slot_write[1] && (slot_set_q[1] == source_set[p]));
        end else if (read_move[p]) begin
          read_valid_q[p] <= 1'b0;
        end
        if (read_move[p]) begin
          slot_valid_q[p] <= 1'b1;
        end else if (slot_go[p]) begin
          slot_valid_q[p] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      read_tags_q[p] <= read_now;
      if (issue[p]) begin
        read_q[p] <= source[p];
        read_set_q[p] <= source_set[p];
        read_fwd_data_q[p] <= (slot_write[1] && (slot_set_q[1] == source_set[p])) ? slot_next[1] :
            slot_next[0];
      end
      if (read_move[p]) begin
        slot_q[p] <= read_q[p];
        slot_set_q[p] <= read_set_q[p];
        slot_tags_q[p] <= read_now;
        slot_state_q[p] <= read_state;
      end else begin
        slot_tags_q[p]  <= slot_now;
        slot_state_q[p] <= slot_state;
      end
    end

    dgs_splat_lookup u_lookup (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .valid_i       (slot_valid_q[p]),
        .tags_i        (slot_tags_q[p]),
        .state_i       (slot_state_q[p]),
        .look_i        (slot_q[p]),
        .set_i         (slot_set_q[p]),
        .rotate_i      (rot_q),
        .cur_seq_i     (cur_seq_q),
        .after_seq_i   (after_seq_q),
        .fill_i        (slot_fill[p]),
        .head_o        (slot_head[p]),
        .hit_o         (slot_hit[p]),
        .pin_ok_o      (slot_pin_ok[p]),
        .victim_valid_o(slot_victim[p]),
        .tags_next_o   (slot_next[p]),
        .entry_o       (slot_entry[p])
    );

    assign slot_item[p] = (slot_q[p].tok.kind == TokItem);
    assign slot_claim[p] = slot_valid_q[p] && slot_item[p] && !slot_dropped[p];
    // A lookup of a tile that is terminated in this clock still goes, and its entry is lost
    // with the flush of the region. This keeps the termination input off the tag write path.
    // A token of a tile behind the raster can only be left from a termination, and the read
    // stage may hand one over after the stream has moved on.
    assign slot_dropped[p] = (drop_active_q[p] && (slot_q[p].tok.tile.seq == drop_seq_q[p])) ||
        ((slot_q[p].tok.tile.seq != cur_seq_q) && (slot_q[p].tok.tile.seq != next_seq_q) &&
         (slot_q[p].tok.tile.seq != after_seq_q));
    assign slot_can[p] = slot_valid_q[p] && (slot_dropped[p] || !slot_item[p] ||
        (slot_pin_ok[p] && (slot_hit[p] || (slot_victim[p] && miss_space))));
    assign slot_miss[p] = slot_can[p] && !slot_dropped[p] && slot_item[p] && !slot_hit[p];

    // The way state is a clock old, so the victim is checked against the live fill counters
    way_t victim_way;
    logic unused_victim_tag;

    assign victim_way = slot_tags_q[p][slot_entry[p].line[WayW-1:0]];
    assign unused_victim_tag = ^victim_way.tag;
    `DGS_ASSERT_NEVER(
        victim_in_flight,
        slot_write[p] && !slot_hit[p] && victim_way.valid && victim_way.pend && fill_busy(
        victim_way.fill, issued_q, returned_q), clk_i, rst_ni)
    `DGS_ASSERT_NEVER(victim_unread,
                      slot_write[p] && !slot_hit[p] && victim_way.valid &&
                      !((victim_way.user_seq < cur_seq_q) || ((victim_way.user_seq == cur_seq_q) &&
                                                             (victim_way.user_idx < consumed_q))),
                      clk_i, rst_ni)

    // The current tile can always allocate. It is never held at the pin limit, and a set with no
    // victim for it holds a way that a returning fill or the raster will free.
    logic [Ways-1:0] freeing;

    always_comb begin
      for (int w = 0; w < Ways; w++) begin
        freeing[w] = slot_tags_q[p][w].valid && (slot_tags_q[p][w].user_seq != next_seq_q) &&
            (slot_tags_q[p][w].user_seq != after_seq_q) &&
            ((slot_tags_q[p][w].pend && fill_busy(slot_tags_q[p][w].fill, issued_q, returned_q)) ||
            (slot_tags_q[p][w].user_seq <= cur_seq_q));
      end
    end

    `DGS_ASSERT_NEVER(current_pinned,
                      slot_valid_q[p] && slot_item[p] && !slot_head[p] && !slot_pin_ok[p], clk_i,
                      rst_ni)
    `DGS_ASSERT_NEVER(current_stuck,
                      slot_valid_q[p] && slot_item[p] && !slot_dropped[p] && !slot_head[p] &&
                      !slot_hit[p] && !slot_victim[p] && (freeing == '0),
                      clk_i, rst_ni)
  end

  // One tag write per bank and clock, the stream that leads wins
  logic bank_clash;

  assign bank_clash = (slot_claim == 2'b11) &&
      (slot_set_q[0][TagBankW-1:0] == slot_set_q[1][TagBankW-1:0]);
  assign slot_lose[0] = bank_clash && lead && slot_can[1];
  assign slot_lose[1] = bank_clash && !lead && slot_can[0];

  for (genvar p = 0; p < 2; p++) begin : g_go
    assign slot_go[p] = slot_can[p] && !slot_lose[p];
    assign slot_write[p] = slot_go[p] && slot_item[p] && !slot_dropped[p];
    assign queue_push[p] = slot_go[p] && !slot_dropped[p];
    assign miss_go[p] = slot_miss[p] && slot_go[p];
  end

  // Fill numbers in lookup order, the stream that leads first
  assign slot_fill[0] = issued_q + FillW'(lead && miss_go[1]);
  assign slot_fill[1] = issued_q + FillW'(!lead && miss_go[0]);

  // MISS ALLOCATION, up to two per clock into a queue per fill-number parity
  logic [1:0] miss_push, miss_valid, miss_ready, miss_pop;
  logic fill_space, fill_valid, req_fire, beat_fire;
  miss_t [1:0] slot_miss_req, miss_in, miss_out;
  logic  req_parity_q;
  miss_t miss_head;

  for (genvar p = 0; p < 2; p++) begin : g_miss_req
    logic view;
    gauss_idx_t index;

    assign view = slot_q[p].tok.tile.view;
    assign index = slot_q[p].tok.key[GaussIdxW-1:0];
    assign slot_miss_req[p].addr = job_q.view[view].rec2d_base + addr_t'({index, 5'b0});
    assign slot_miss_req[p].line = slot_entry[p].line;
  end

  for (genvar k = 0; k < 2; k++) begin : g_miss
    logic [1:0] to;
    logic [$clog2(MissDepth+1)-1:0] count_unused;

    assign to[0] = miss_go[0] && (slot_fill[0][0] == 1'(k));
    assign to[1] = miss_go[1] && (slot_fill[1][0] == 1'(k));
    assign miss_push[k] = (to != '0);
    assign miss_in[k] = to[1] ? slot_miss_req[1] : slot_miss_req[0];
    assign miss_pop[k] = req_fire && (req_parity_q == 1'(k));

    dgs_fifo #(
        .Width($bits(miss_t)),
        .Depth(MissDepth)
    ) u_miss (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (clear),
        .in_valid_i (miss_push[k]),
        .in_ready_o (miss_ready[k]),
        .in_data_i  (miss_in[k]),
        .out_valid_o(miss_valid[k]),
        .out_ready_i(miss_pop[k]),
        .out_data_o (miss_out[k]),
        .count_o    (count_unused)
    );

    `DGS_ASSERT_NEVER(miss_two_pushes, to == 2'b11, clk_i, rst_ni)
    `DGS_ASSERT_NEVER(miss_overflow, miss_push[k] && !miss_ready[k], clk_i, rst_ni)
  end

  assign miss_space = (miss_ready == 2'b11);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_q <= '0;
      issued_q <= '0;
    end else if (job_start_i) begin
      rot_q <= '0;
      issued_q <= '0;
    end else if (miss_go != '0) begin
      rot_q <= rot_q + 1'b1;
      issued_q <= issued_q + FillW'(miss_go[0]) + FillW'(miss_go[1]);
    end
  end

  // MISS READS, in fill order
  logic [$clog2(FillDepth+1)-1:0] fill_count;
  fill_t fill_head, fill_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_parity_q <= 1'b0;
    end else if (clear) begin
      req_parity_q <= 1'b0;
    end else if (req_fire) begin
      req_parity_q <= !req_parity_q;
    end
  end

  assign miss_head = miss_out[req_parity_q];
  assign mem_rd_req_valid_o = miss_valid[req_parity_q] && fill_space && !job_flush_i;
  assign mem_rd_req_o.addr = miss_head.addr;
  assign mem_rd_req_o.len = '0;
  assign mem_rd_req_o.narrow = 1'b1;
  assign req_fire = mem_rd_req_valid_o && mem_rd_req_ready_i;
  assign perf_gather_o = req_fire;

  assign fill_in.lane = miss_head.addr[5];
  assign fill_in.line = miss_head.line;

  dgs_fifo #(
      .Width($bits(fill_t)),
      .Depth(FillDepth)
  ) u_fill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (job_start_i),
      .in_valid_i (req_fire),
      .in_ready_o (fill_space),
      .in_data_i  (fill_in),
      .out_valid_o(fill_valid),
      .out_ready_i(beat_fire),
      .out_data_o (fill_head),
      .count_o    (fill_count)
  );

  assign mem_rd_ready_o = 1'b1;
  assign beat_fire = mem_rd_valid_i && fill_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q <= '0;
    end else if (job_start_i) begin
      returned_q <= '0;
    end else if (beat_fire) begin
      returned_q <= returned_q + 1'b1;
    end
  end

  // A head entry that waits for the arriving beat leaves in the same clock and takes its record
  // from this copy of the beat, which saves a clock on every wait for a fill
  rec2d_t beat_rec_q;

  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      beat_rec_q <= mem_rd_beat_i.data[Rec2dW*fill_head.lane+:Rec2dW];
    end
  end

  // RECORD STORE, two banks by the low set bit so that both halves can read in one clock
  logic [1:0] data_re;
  logic [1:0][LineW-2:0] data_raddr;
  rec2d_t [1:0] data_rdata;

  function automatic logic [LineW-2:0] bank_line(logic [LineW-1:0] line);
    logic bank_unused;
    bank_unused = line[WayW];
    return {line[LineW-1:WayW+1], line[WayW-1:0]};
  endfunction

  for (genvar b = 0; b < 2; b++) begin : g_data
    dgs_ram_1r1w #(
        .Width(Rec2dW),
        .Depth(Records / 2)
    ) u_data (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(beat_fire && !mem_rd_beat_i.err && !job_flush_i && (fill_head.line[WayW] == 1'(b))),
        .waddr_i(bank_line(fill_head.line)),
        .wdata_i(mem_rd_beat_i.data[Rec2dW*fill_head.lane+:Rec2dW]),
        .re_i(data_re[b]),
        .raddr_i(data_raddr[b]),
        .rdata_o(data_rdata[b])
    );
  end

  logic [1:0] head_valid, head_pop, head_ready, read_want, read_grant, o1_valid_q, o1_item_q;
  logic [1:0] o1_bank_q, forward, o1_forward_q;
  entry_t [1:0] head;
  entry_t [1:0] o1_q;
  logic [1:0][$clog2(OutDepth+1)-1:0] out_count;
  logic [1:0] out_space_unused;

  // QUEUE REGIONS
  // A slot's entry goes to the region of its tile, and a region takes entries from one stream
  // only, because the current tile and the tile after next share a parity.
  logic [Regions-1:0] region_push_q, region_space, region_valid, region_pop, region_flush;
  entry_t [Regions-1:0] region_entry_q, region_head;
  logic [1:0][RegionW-1:0] slot_region;
  logic [1:0][Regions-1:0] slot_to;

  for (genvar p = 0; p < 2; p++) begin : g_slot_region
    logic [1:0] offset;

    assign offset = (slot_q[p].tok.tile.seq == cur_seq_q) ? 2'd0 :
        (slot_q[p].tok.tile.seq == next_seq_q) ? 2'd1 : 2'd2;
    assign slot_region[p] = region_step(cur_region_q, offset);
    for (genvar r = 0; r < Regions; r++) begin : g_to
      assign slot_to[p][r] = queue_push[p] && (slot_region[p] == RegionW'(r));
    end
  end

  // The region's tile has passed its last token through the lookup
  for (genvar r = 0; r < Regions; r++) begin : g_ended
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ended_q[r] <= 1'b0;
      end else if (clear || (advance && (cur_region_q == RegionW'(r)))) begin
        ended_q[r] <= 1'b0;
      end else if ((slot_to[0][r] && (slot_q[0].tok.kind == TokEnd)) ||
                   (slot_to[1][r] && (slot_q[1].tok.kind == TokEnd))) begin
        ended_q[r] <= 1'b1;
      end
    end
  end

  for (genvar r = 0; r < Regions; r++) begin : g_region
    assign region_flush[r] = clear || drop_region[r];

    // Entries are registered before the queue write to keep the lookup out of the RAM path
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        region_push_q[r] <= 1'b0;
      end else begin
        region_push_q[r] <= (slot_to[0][r] || slot_to[1][r]) && !region_flush[r];
      end
    end

    always_ff @(posedge clk_i) begin
      region_entry_q[r] <= slot_to[1][r] ? slot_entry[1] : slot_entry[0];
    end

    dgs_splat_queue #(
        .Width($bits(entry_t)),
        .Depth(RegionEntries)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (region_flush[r]),
        .in_valid_i (region_push_q[r] && !region_flush[r]),
        .in_ready_o (region_space[r]),
        .in_data_i  (region_entry_q[r]),
        .out_valid_o(region_valid[r]),
        .out_ready_i(region_pop[r]),
        .out_data_o (region_head[r])
    );

    assign region_pop[r] = (head_pop[0] && serve_q[0][r]) || (head_pop[1] && serve_q[1][r]);

    `DGS_ASSERT_NEVER(region_overflow, region_push_q[r] && !region_space[r], clk_i, rst_ni)
    `DGS_ASSERT_NEVER(region_two_pushes, slot_to[0][r] && slot_to[1][r], clk_i, rst_ni)
    `DGS_ASSERT_NEVER(region_two_halves, serve_q[0][r] && serve_q[1][r], clk_i, rst_ni)
    `DGS_ASSERT_NEVER(region_pop_empty, region_pop[r] && !region_valid[r], clk_i, rst_ni)
    `DGS_ASSERT(region_in_range, used[r] <= RegionCountW'(RegionEntries), clk_i, rst_ni)
    `DGS_ASSERT_NEVER(region_used_underflow, take_region[r] && (used[r] == '0) && !clear, clk_i,
                      rst_ni)
  end

  // OUTPUT HALVES
  for (genvar h = 0; h < 2; h++) begin : g_half
    logic flush;
    splat_tok_t out_tok;

    assign flush = clear || drop_half[h];

    always_comb begin
      head_valid[h] = 1'b0;
      head[h] = '0;
      for (int r = 0; r < Regions; r++) begin
        head_valid[h] = head_valid[h] | (serve_q[h][r] & region_valid[r]);
        head[h] = head[h] | (region_head[r] & {$bits(entry_t) {serve_q[h][r]}});
      end
    end

    // Entries leave only once their record is present or arrives in this clock
    assign forward[h] = beat_fire && head[h].wait_fill && (head[h].fill == returned_q);
    assign head_ready[h] = head_valid[h] && !flush &&
        ((32'(out_count[h]) + 32'(o1_valid_q[h])) < OutDepth) &&
        (forward[h] || !(head[h].wait_fill && fill_busy(
        head[h].fill, issued_q, returned_q
    )));
    assign read_want[h] = head_ready[h] && (head[h].kind == TokItem);
    assign head_pop[h] = head_ready[h] && ((head[h].kind != TokItem) || read_grant[h]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        o1_valid_q[h] <= 1'b0;
      end else begin
        o1_valid_q[h] <= head_pop[h] && !flush;
      end
    end

    always_ff @(posedge clk_i) begin
      if (head_pop[h]) begin
        o1_q[h] <= head[h];
        o1_item_q[h] <= (head[h].kind == TokItem);
        o1_bank_q[h] <= head[h].line[WayW];
        o1_forward_q[h] <= forward[h];
      end
    end

    always_comb begin
      out_tok.kind = o1_q[h].kind;
      out_tok.tile = o1_q[h].tile;
      out_tok.rec  = !o1_item_q[h] ? '0 : o1_forward_q[h] ? beat_rec_q : data_rdata[o1_bank_q[h]];
    end

    dgs_fifo #(
        .Width($bits(splat_tok_t)),
        .Depth(OutDepth)
    ) u_out (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush),
        .in_valid_i (o1_valid_q[h] && !flush),
        .in_ready_o (out_space_unused[h]),
        .in_data_i  (out_tok),
        .out_valid_o(splat_valid_o[h]),
        .out_ready_i(splat_ready_i[h]),
        .out_data_o (splat_tok_o[h]),
        .count_o    (out_count[h])
    );

    `DGS_ASSERT_NEVER(out_overflow, o1_valid_q[h] && !flush && (32'(out_count[h]) == OutDepth),
                      clk_i, rst_ni)
    `DGS_ASSERT(half_hold,
                (splat_valid_o[h] && !splat_ready_i[h] && !flush) |=> (flush || $past(
                    drop_half[h]
                ) || (splat_valid_o[h] && $stable(
                    splat_tok_o[h]
                ))),
                clk_i, rst_ni)
    `DGS_ASSERT_NEVER(forward_line, forward[h] && head_valid[h] && (fill_head.line != head[h].line),
                      clk_i, rst_ni)
    `DGS_ASSERT_NEVER(serve_not_one_hot, !$onehot(serve_q[h]), clk_i, rst_ni)
    // A half shows only its own tile, the current one or the next
    `DGS_ASSERT_NEVER(half_tile,
                      splat_valid_o[h] && (splat_tok_o[h].tile.seq != cur_seq_q) &&
                      (splat_tok_o[h].tile.seq != next_seq_q),
                      clk_i, rst_ni)
  end

  // Record reads, the current half first and the other half on the other bank
  logic cur_half;

  assign cur_half = cur_seq_q[0];

  always_comb begin
    read_grant = '0;
    read_grant[cur_half] = read_want[cur_half];
    read_grant[!cur_half] = read_want[!cur_half] &&
        !(read_want[cur_half] && (head[cur_half].line[WayW] == head[!cur_half].line[WayW]));
  end

  for (genvar b = 0; b < 2; b++) begin : g_read
    logic [1:0] user;

    assign user[0] = read_grant[0] && !forward[0] && (head[0].line[WayW] == 1'(b));
    assign user[1] = read_grant[1] && !forward[1] && (head[1].line[WayW] == 1'(b));
    assign data_re[b] = (user != '0);
    assign data_raddr[b] = user[1] ? bank_line(head[1].line) : bank_line(head[0].line);

    `DGS_ASSERT_NEVER(two_readers, user == 2'b11, clk_i, rst_ni)
  end

  // IDLE
  assign idle_o = !sweep_q && (in_valid == '0) && (read_valid_q == '0) && (slot_valid_q == '0) &&
      (used == '0) && (miss_valid == '0) && !fill_valid && (fill_count == '0);

  logic unused_inputs;
  assign unused_inputs = ^{job_q, mem_rd_beat_i.last, in_count_unused, out_space_unused};

  // ASSERTIONS
  logic req_stall;
  assign req_stall = mem_rd_req_valid_o && !mem_rd_req_ready_i && !job_flush_i;
  `DGS_ASSERT(req_hold, req_stall |=> (job_flush_i || (mem_rd_req_valid_o && $stable(mem_rd_req_o)
                        )), clk_i, rst_ni)
  `DGS_ASSERT_NEVER(beat_unexpected, mem_rd_valid_i && !fill_valid, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(fill_overrun,
                    FillW'(issued_q - returned_q) > FillW'(2 * MissDepth + FillDepth + 2), clk_i,
                    rst_ni)
  `DGS_ASSERT_NEVER(issue_during_sweep, (issue != '0) && sweep_q, clk_i, rst_ni)
  `DGS_ASSERT_NEVER(same_set_written_twice,
                    (slot_write == 2'b11) && (slot_set_q[0] == slot_set_q[1]), clk_i, rst_ni)

  // Later tiles hold at most Ways - 1 ways of a written set, the tile after next Ways - 2
  localparam int unsigned PinW = $clog2(Ways + 1);

  function automatic logic [PinW-1:0] held_from(set_t set, tile_seq_t first_seq,
                                                tile_seq_t last_seq);
    logic [PinW-1:0] count;
    count = '0;
    for (int w = 0; w < Ways; w++) begin
      count = count + PinW'(set[w].valid && ((set[w].user_seq == first_seq) ||
                                          (set[w].user_seq == last_seq)));
    end
    return count;
  endfunction

  for (genvar p = 0; p < 2; p++) begin : g_pin_check
    `DGS_ASSERT_NEVER(later_pins, slot_write[p] && (held_from(slot_next[p], next_seq_q, after_seq_q
                      ) > PinW'(Ways - 1)), clk_i, rst_ni)
    `DGS_ASSERT_NEVER(after_pins, slot_write[p] && (held_from(slot_next[p], after_seq_q, after_seq_q
                      ) > PinW'(Ways - 2)), clk_i, rst_ni)
    `DGS_ASSERT_NEVER(push_out_of_window,
                      queue_push[p] && (slot_q[p].tok.tile.seq != cur_seq_q) &&
                      (slot_q[p].tok.tile.seq != next_seq_q) &&
                      (slot_q[p].tok.tile.seq != after_seq_q),
                      clk_i, rst_ni)
    `DGS_ASSERT_NEVER(push_wrong_stream, queue_push[p] && (slot_q[p].tok.tile.seq[0] != 1'(p)),
                      clk_i, rst_ni)
  end
  `DGS_ASSERT(window_steps,
              (next_seq_q == cur_seq_q + 1'b1) && (after_seq_q == cur_seq_q + TileSeqW'(2)), clk_i,
              rst_ni)
  `DGS_ASSERT(serve_current, serve_q[cur_seq_q[0]] == Regions'(1 << cur_region_q), clk_i, rst_ni)
  `DGS_ASSERT(region_in_range, cur_region_q < RegionW'(Regions), clk_i, rst_ni)

endmodule
