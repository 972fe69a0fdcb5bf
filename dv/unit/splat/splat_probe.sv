// Probe of splat fetch in the top-level testbench that sorts the blend array's lost clocks.
module dgs_splat_probe;
  import dgs_pkg::*;

  localparam int unsigned Bins = 8;

  // LOST CLOCKS, work clocks without an accepted splat
  longint lost_fill = 0, lost_empty = 0, lost_blend = 0, episodes = 0;
  longint at_item[Bins], ahead[Bins], queued[Bins];
  longint first_tile_fill = 0, first_items_fill = 0;
  bit waiting_q = 0;

  // LOOKUP STREAMS, per clock for the current tile's stream and the next tile's
  longint cur_issued = 0, cur_behind_next = 0, cur_no_way = 0, cur_miss_full = 0, cur_capped = 0;
  longint next_issued = 0, next_held = 0, next_lost = 0, next_capped = 0, next_no_key = 0;

  // FILL LATENCY, lookup to data and request to data, in clocks
  longint alloc_at[$], request_at[$];
  longint latency_count = 0, latency_sum = 0, request_sum = 0, clock_count = 0;
  longint latency_bin[16];

  // EARLY STARTS, tiles whose first lookup came while they were two tiles ahead
  longint early_tiles = 0;
  bit [65535:0] looked_early;

  initial begin
    for (int i = 0; i < Bins; i++) begin
      at_item[i] = 0;
      ahead[i]   = 0;
      queued[i]  = 0;
    end
    looked_early = '0;
    for (int i = 0; i < 16; i++) latency_bin[i] = 0;
  end

  always @(posedge tb_top.clk) begin
    automatic logic [TileSeqW-1:0] cur = tb_top.u_dut.u_splat_fetch.cur_seq_q;
    automatic int h = int'(cur[0]);
    automatic int q = int'(!cur[0]);
    automatic bit work = tb_top.u_dut.perf_work && !tb_top.u_dut.perf_accept;
    automatic
    bit
    fill_wait = tb_top.u_dut.u_splat_fetch.head_valid[h] &&
        tb_top.u_dut.u_splat_fetch.head[h].wait_fill &&
        dgs_splat_pkg::fill_busy(
        tb_top.u_dut.u_splat_fetch.head[h].fill,
        tb_top.u_dut.u_splat_fetch.issued_q,
        tb_top.u_dut.u_splat_fetch.returned_q
    );

    // sort a lost clock by what the current half shows
    if (work) begin
      if (tb_top.u_dut.u_splat_fetch.splat_valid_o[h]) begin
        lost_blend++;
      end else if (fill_wait) begin
        automatic int item = int'(tb_top.u_dut.u_splat_fetch.consumed_q);
        automatic
        int
        gap = int'(16'(tb_top.u_dut.u_splat_fetch.head[h].fill -
                                     tb_top.u_dut.u_splat_fetch.returned_q));
        automatic
        int
        used = int'(tb_top.u_dut.u_splat_fetch.used[tb_top.u_dut.u_splat_fetch.cur_region_q]);
        lost_fill++;
        if (!waiting_q) episodes++;
        if (cur == 0) first_tile_fill++;
        if (item < 16) first_items_fill++;
        at_item[(item/64<Bins)?item/64 : Bins-1]++;
        ahead[(gap/16<Bins)?gap/16 : Bins-1]++;
        queued[(used/32<Bins)?used/32 : Bins-1]++;
      end else begin
        lost_empty++;
      end
    end
    waiting_q = work && !tb_top.u_dut.u_splat_fetch.splat_valid_o[h] && fill_wait;

    // the current tile's stream, a clock without an issue is sorted by what holds its slot
    if (tb_top.u_dut.u_splat_fetch.issue[h] &&
        (tb_top.u_dut.u_splat_fetch.source[h].tok.tile.seq == cur)) begin
      cur_issued++;
    end else if (tb_top.u_dut.u_splat_fetch.want[h] &&
                 (tb_top.u_dut.u_splat_fetch.source[h].tok.tile.seq == cur)) begin
      if (tb_top.u_dut.u_splat_fetch.slot_lose[h]) cur_behind_next++;
      else if (!tb_top.u_dut.u_splat_fetch.slot_victim[h]) cur_no_way++;
      else cur_miss_full++;
    end else if (tb_top.u_dut.u_splat_fetch.in_valid[h] &&
                 (tb_top.u_dut.u_splat_fetch.in_tok[h].tile.seq == cur) &&
                 (tb_top.u_dut.u_splat_fetch.in_tok[h].kind == TokItem) &&
                 (10'(tb_top.u_dut.u_splat_fetch.used[tb_top.u_dut.u_splat_fetch.cur_region_q])
                  >= tb_top.u_dut.u_splat_fetch.cap)) begin
      cur_capped++;
    end

    // the next tile's stream
    if (tb_top.u_dut.u_splat_fetch.issue[q] &&
        (tb_top.u_dut.u_splat_fetch.source[q].tok.tile.seq == cur + 1'b1)) begin
      next_issued++;
    end else if (tb_top.u_dut.u_splat_fetch.slot_valid_q[q] &&
                 !tb_top.u_dut.u_splat_fetch.slot_pin_ok[q]) begin
      next_held++;
    end else if (tb_top.u_dut.u_splat_fetch.slot_lose[q]) begin
      next_lost++;
    end else if (tb_top.u_dut.u_splat_fetch.in_valid[q] &&
                 (tb_top.u_dut.u_splat_fetch.in_tok[q].tile.seq == cur + 1'b1) &&
                 (tb_top.u_dut.u_splat_fetch.in_tok[q].kind == TokItem) &&
                 (10'(tb_top.u_dut.u_splat_fetch.used[
                  tb_top.u_dut.u_splat_fetch.cur_region_q == 2 ? 0 : tb_top.u_dut.u_splat_fetch.cur_region_q + 1]) >= tb_top.u_dut.u_splat_fetch.cap)) begin
      next_capped++;
    end else if (!tb_top.u_dut.u_splat_fetch.in_valid[q] && (cur != 0 || tb_top.u_dut.perf_work)) begin
      next_no_key++;
    end

    // fills return in issue order
    for (int p = 0; p < 2; p++) begin
      if (tb_top.u_dut.u_splat_fetch.miss_go[p]) alloc_at.push_back(clock_count);
    end
    if (tb_top.u_dut.u_splat_fetch.req_fire) request_at.push_back(clock_count);
    if (tb_top.u_dut.u_splat_fetch.beat_fire && alloc_at.size() > 0 && request_at.size() > 0) begin
      automatic longint total = clock_count - alloc_at.pop_front();
      request_sum += clock_count - request_at.pop_front();
      latency_sum += total;
      latency_count++;
      latency_bin[(total/32<16)?total/32 : 15]++;
    end
    if (tb_top.u_dut.u_splat_fetch.job_start_i) begin
      alloc_at.delete();
      request_at.delete();
    end
    clock_count++;

    for (int p = 0; p < 2; p++) begin
      automatic logic [TileSeqW-1:0] seq = tb_top.u_dut.u_splat_fetch.source[p].tok.tile.seq;
      if (tb_top.u_dut.u_splat_fetch.issue[p] && (seq == cur + 2'd2) && !looked_early[seq]) begin
        looked_early[seq] = 1'b1;
        early_tiles++;
      end
    end
  end

  final begin
    $display(
        "SPLAT lost clocks: %0d waiting for a fill (%0d episodes), %0d with nothing ready, %0d with a splat offered",
        lost_fill, episodes, lost_empty, lost_blend);
    $display("SPLAT fill waits: %0d in the first tile, %0d at items 0 to 15 of a tile",
             first_tile_fill, first_items_fill);
    for (int i = 0; i < Bins; i++) begin
      $display(
          "SPLAT fill waits bin %0d: at items %0d+ %0d, fill %0d+ returns ahead %0d, %0d+ entries queued %0d",
          i, 64 * i, at_item[i], 16 * i, ahead[i], 32 * i, queued[i]);
    end
    $display(
        "SPLAT current stream clocks: %0d issued, %0d behind the next stream, %0d without a free way, %0d with the miss queue full, %0d at the cap",
        cur_issued, cur_behind_next, cur_no_way, cur_miss_full, cur_capped);
    $display(
        "SPLAT next stream clocks: %0d issued, %0d held at the pin limit, %0d behind the current stream, %0d at the cap, %0d without a key",
        next_issued, next_held, next_lost, next_capped, next_no_key);
    $display("SPLAT tiles first looked up two tiles ahead: %0d", early_tiles);
    if (latency_count > 0) begin
      $display("SPLAT fills: %0d, mean %.1f clocks from lookup to data, %.1f from request to data",
               latency_count, real'(latency_sum) / real'(latency_count),
               real'(request_sum) / real'(latency_count));
    end
    for (int i = 0; i < 16; i++) begin
      $display("SPLAT fill latency bin %0d: %0d+ clocks from lookup %0d", i, 32 * i,
               latency_bin[i]);
    end
  end

endmodule
