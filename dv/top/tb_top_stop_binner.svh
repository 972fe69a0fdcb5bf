// BINNER STOPS
localparam int RegGaussCount = 'h110;
localparam int RegViewport = 'h114;

// Two views of 48 x 32 pixels over the first count Gaussians of abort_phases
task automatic load_small_stereo(input int seed, input int count);
  load_scene("abort_phases", seed, 0);
  reg_write(RegGaussCount, count);
  reg_write(RegViewport, 48 | (32 << 16));
endtask

// RECORD READ BEATS
// Read bursts into the record array of a view are marked by ID at their AR handshake, and
// the edges of their R beats without an error are logged per view.
longint record_read_lo[2] = '{0, 0};
longint record_read_hi[2] = '{0, 0};
int record_read_view[int];
longint record_good_edges[2][$];

always @(posedge clk) begin : record_reads
  int id;
  if (!rst_n) begin
    record_read_view.delete();
  end else begin
    id = int'(axi_rid);
    if (axi_rvalid && axi_rready && record_read_view.exists(id)) begin
      if (!axi_rresp[1]) record_good_edges[record_read_view[id]].push_back(longint'(cycle));
      if (axi_rlast) record_read_view.delete(id);
    end
    if (axi_arvalid && axi_arready) begin
      for (int v = 0; v < 2; v++) begin
        if (longint'(axi_araddr) >= record_read_lo[v] && longint'(axi_araddr) < record_read_hi[v])
          record_read_view[int'(axi_arid)] = v;
      end
    end
  end
end

function automatic void record_reads_watch(input int id);
  tb_job_region(id, 1, record_read_lo[0], record_read_hi[0]);
  tb_job_region(id, 4, record_read_lo[1], record_read_hi[1]);
  foreach (record_good_edges[v]) record_good_edges[v].delete();
endfunction

// Good beats of a view taken in the clocks from first to last
function automatic int record_good_between(input int view, input longint first,
                                           input longint last);
  int count = 0;
  foreach (record_good_edges[view][k]) begin
    if (record_good_edges[view][k] >= first && record_good_edges[view][k] <= last) count++;
  end
  return count;
endfunction

// READ-BACK STOP, THEN A JOB OF ANOTHER GAUSSIAN COUNT
// A stereo job of 40 Gaussians reads back 20 beats per view in pass two, as a 16-beat and a
// 4-beat burst. It is stopped in one view's read-back under random latency and backpressure,
// by SLVERR or DECERR on one beat or by an ABORT written once a number of good beats of the
// view have been taken. The next job, of 6 Gaussians, starts while the read-back may still
// hold records of the stopped job, and must render the model's image. A stop with a good
// beat of the view taken in the ReadbackNear clocks up to the stop point counts as a hit,
// because a beat that recent is likely still held.
localparam int ReadbackCount = 40;
localparam int ReadbackNextCount = 6;
localparam int ReadbackNear = 8;
localparam int ReadbackErrorBeats[6] = '{0, 1, 15, 16, 17, 19};
localparam int ReadbackAbortBeats[2] = '{4, 17};

// One stopped job and the job after it. A negative error_beat aborts after abort_beats good beats.
task automatic readback_round(input int seed, input int round, input int view,
                              input int error_beat, input int abort_beats, output bit hit);
  int id;
  int next_id;
  int taken;
  int first_write;
  int near;
  longint lo;
  longint hi;
  longint bound;
  longint beat_addr;
  longint first_addr;
  longint stop_edge = NoEdge;
  longint waited = 0;
  string what;
  logic [1:0] resp;
  logic [31:0] info;
  logic [31:0] addr_lo;
  status_t word;

  // stopped job
  load_small_stereo(seed, ReadbackCount);
  reg_write(RegJobTag, 'hB00 + round);
  reg_write(RegMemErrInfo, 32'h8000_0000);
  tb_batch_begin();
  stop_watch_start();
  submit(id);
  record_reads_watch(id);
  bound = tb_job_cycle_bound(id, 8);
  tb_job_region(id, view == 0 ? 1 : 4, lo, hi);
  if (error_beat >= 0) begin
    what = $sformatf("%s on view %0d read-back beat %0d", round % 2 == 0 ? "SLVERR" : "DECERR",
                     view, error_beat);
    beat_addr = lo + 64 * error_beat;
    tb_mem_inject(1, beat_addr, beat_addr + 64, 1, 0, 2 + round % 2, 0, 0, 0);
  end else begin
    what = $sformatf("ABORT after %0d good beats of view %0d", abort_beats, view);
    while (record_good_edges[view].size() < abort_beats) begin
      @(negedge clk);
      if (++waited > bound) $fatal(1, "%s: the read-back never took those beats", what);
    end
    axil_write_raw(AxilAddrW'(RegCmd), CmdAbort, 4'hF, 0, resp);
    stop_edge = axil_bvalid_edge;
    if (resp != RespOkay) fail($sformatf("ABORT: response %0d", resp));
  end
  collect_status(1, bound);
  word = statuses.pop_front();
  if (tb_mem_idle() == 0) fail("memory transfers outstanding after the status word");

  // status, stop limits and the binner's capture
  if (error_beat >= 0) begin
    tb_mem_injection_result(first_addr, first_write, taken);
    tb_mem_inject(0, 0, 0, 0, 0, 0, 0, 0, 0);
    check_job(id, word, StatusMemCode, 1'b0);
    if (error_edge == NoEdge) fail($sformatf("%s: no error response handshake seen", what));
    else stop_edge = error_edge + MemStopClocks;
    reg_read(RegMemErrInfo, info);
    reg_read(RegMemErrAddrLo, addr_lo);
    if (taken == 0 || first_write != 0) fail($sformatf("%s: no read error was taken", what));
    if (info != 32'h8000_0001)
      fail($sformatf("%s: MEMERR_INFO 0x%08h, expected valid, read, client 1", what, info));
    if (longint'(addr_lo) != (first_addr & 64'hFFFF_FFFF))
      fail($sformatf("%s: MEMERR address 0x%08h, failed burst at 0x%0h", what, addr_lo,
                     first_addr));
  end else begin
    check_job(id, word, StatusAbortedCode, 1'b0);
  end
  if (stop_edge != NoEdge) check_stop(what, stop_edge);
  check_stopped_keys(id, word, 1'b1);
  near = stop_edge == NoEdge ? 0 : record_good_between(view, stop_edge - ReadbackNear, stop_edge);
  hit = near > 0;
  $display("READBACK %s: %0d good beats of the view taken, %0d of them in the %0d clocks up to the stop point",
           what, record_good_edges[view].size(), near, ReadbackNear);
  if (tb_job_check_writes(id, 0) != 0) fail("the stopped job changed bytes around its planes");
  finish_batch(0);

  // next job, fewer Gaussians over the same records
  reg_write(RegGaussCount, ReadbackNextCount);
  reg_write(RegJobTag, 'hB80 + round);
  reg_write(RegMemErrInfo, 32'h8000_0000);
  run_one(-1, 1, next_id);
endtask

task automatic test_stop_readback(input int seed);
  int rounds = 0;
  int error_hits = 0;
  int abort_hits = 0;
  bit hit;
  reg_write(RegIrqEnable, IrqJobDone);
  memory_random(1'b0);
  for (int view = 0; view < 2; view++) begin
    foreach (ReadbackErrorBeats[k]) begin
      readback_round(seed, rounds++, view, ReadbackErrorBeats[k], 0, hit);
      if (hit) error_hits++;
    end
    foreach (ReadbackAbortBeats[k]) begin
      readback_round(seed, rounds++, view, -1, ReadbackAbortBeats[k], hit);
      if (hit) abort_hits++;
    end
  end
  $display("COVER read-back error with a good beat taken just before the stop point: %s (%0d of %0d)",
           error_hits > 0 ? "hit" : "not hit", error_hits, 2 * $size(ReadbackErrorBeats));
  $display("COVER read-back ABORT with a good beat taken just before the stop point: %s (%0d of %0d)",
           abort_hits > 0 ? "hit" : "not hit", abort_hits, 2 * $size(ReadbackAbortBeats));
  if (error_hits == 0) fail("no read-back error met a good beat just before its stop point");
  if (abort_hits == 0) fail("no read-back ABORT met a good beat just before its stop point");
endtask

// END OF PASS ONE AND THE FIRST KEY-BUFFER WRITE
// Write bursts are matched to their responses by ID in AW order. Pass one is over once the
// records of both views have reached memory and no record burst awaits its response. The
// first key-buffer write request of the job is also logged.
bit write_to_records[1 << AxiIdW][$];
int record_bursts_open = 0;
longint record_response_edge = NoEdge;
longint key_request_edge = NoEdge;

always @(posedge clk) begin : record_responses
  int slot;
  if (!rst_n) begin
    foreach (write_to_records[i]) write_to_records[i].delete();
    record_bursts_open = 0;
  end else begin
    if (axi_bvalid && axi_bready && write_to_records[axi_bid].size() > 0) begin
      if (write_to_records[axi_bid].pop_front()) begin
        record_bursts_open -= 1;
        record_response_edge = longint'(cycle);
      end
    end
    if (axi_awvalid && axi_awready) begin
      slot = traffic_slot(longint'(axi_awaddr));
      write_to_records[axi_awid].push_back(slot >= 0 && traffic_kind[slot] == TrafficRecords);
      if (slot >= 0 && traffic_kind[slot] == TrafficRecords) record_bursts_open += 1;
    end
    if (axi_awvalid && !aw_waiting && key_request_edge == NoEdge) begin
      slot = traffic_slot(longint'(axi_awaddr));
      if (slot >= 0 && traffic_kind[slot] == TrafficKeys) key_request_edge = longint'(cycle);
    end
  end
end

// Waits until every record of both views is written and answered
task automatic wait_pass_one(input int records, input longint bound, output bit seen);
  longint waited = 0;
  seen = 1'b1;
  while (!(longint'(record_written.num()) >= records && record_bursts_open == 0)) begin
    @(negedge clk);
    if (++waited > bound) begin
      seen = 1'b0;
      return;
    end
  end
endtask

// ABORT IN BAND PLANNING
// At full memory rate, the ABORT is written with AW and W together a delay after the last
// record response of pass one, and the delay sweeps the clocks in which the binner plans its
// bands. A clean job first gives the length of pass one. A stopped job whose PASS1_CYCLES
// reaches that length, and whose stop point comes ahead of its first key-buffer write request,
// was stopped between its passes. The sweep starts ahead of the binner's own end of pass one,
// which trails the last record response by some clocks, and ends past band planning.
// Each job must post ABORTED within the stop limits and be followed by a job that renders
// the model's image.
localparam int PlanFirstDelay = 34;
localparam int PlanDelayStep = 3;
localparam int PlanDelays = 13;

task automatic test_stop_plan(input int seed);
  int hits = 0;
  int reference_id;
  longint pass_one_cycles;
  reg_write(RegIrqEnable, IrqJobDone);
  memory_plain(20);
  load_scene("abort_phases", seed, 0);
  reg_write(RegJobTag, 'hC7F);
  run_one(-1, 1, reference_id);
  pass_one_cycles = perf[PerfPass1];
  for (int k = 0; k < PlanDelays; k++) begin
    int id;
    int clean_id;
    int delay = PlanFirstDelay + PlanDelayStep * k;
    int records;
    longint lo;
    longint hi;
    longint bound;
    longint pass_one_edge;
    longint stop_edge;
    longint reads_at_post;
    longint writes_at_post;
    bit seen;
    bit between;
    logic [1:0] resp;
    status_t word;

    // abort a delay after pass one
    tb_batch_begin();
    reg_write(RegJobTag, 'hC00 + k);
    submit(id);
    traffic_watch(id);
    record_written.delete();
    key_request_edge = NoEdge;
    tb_job_region(id, 1, lo, hi);
    records = int'((hi - lo) / 32);
    tb_job_region(id, 4, lo, hi);
    records += int'((hi - lo) / 32);
    bound = tb_job_cycle_bound(id, 4);
    wait_pass_one(records, bound, seen);
    if (!seen) $fatal(1, "delay %0d: pass one never ended", delay);
    pass_one_edge = record_response_edge;
    repeat (delay) @(negedge clk);
    stop_watch_start();
    axil_write_raw(AxilAddrW'(RegCmd), CmdAbort, 4'hF, 0, resp);
    stop_edge = axil_bvalid_edge;
    if (resp != RespOkay) fail($sformatf("ABORT: response %0d", resp));

    // ABORTED, nothing outstanding or issued after the post
    collect_status(1, bound);
    tb_mem_counts(reads_at_post, writes_at_post);
    if (tb_mem_idle() == 0) fail("memory transfers outstanding after the ABORTED status word");
    check_stop($sformatf("abort at delay %0d", delay), stop_edge);
    word = statuses.pop_front();
    check_job(id, word, StatusAbortedCode, 1'b0);
    check_stopped_keys(id, word, 1'b1);
    read_perf();
    between = perf[PerfPass1] >= pass_one_cycles &&
        (key_request_edge == NoEdge || stop_edge < key_request_edge);
    if (between) hits++;
    $display("PLAN delay %0d: stop point %0d clocks after the last record response, first key-buffer request %s, PASS1_CYCLES %0d of %0d (pass one of the clean job %0d); %s",
             delay, stop_edge - pass_one_edge, key_request_edge == NoEdge ? "none" :
             $sformatf("%0d clocks after it", key_request_edge - pass_one_edge), perf[PerfPass1],
             perf[PerfCycles], pass_one_cycles, between ? "between the passes" : "outside");
    expect_no_transfers_since(reads_at_post, writes_at_post, 100, "the status word");
    expect_reg(RegState, 32'hFFF, 0, "STATE after the aborted job");
    if (tb_job_check_writes(id, 0) != 0) fail("the aborted job changed bytes around its planes");
    finish_batch(0);

    // the next job renders the model's image
    reg_write(RegJobTag, 'hC80 + k);
    run_one(-1, 1, clean_id);
  end
  $display("COVER abort after pass one and ahead of the first key-buffer request: %s (%0d of %0d)",
           hits > 0 ? "hit" : "not hit", hits, PlanDelays);
  if (hits == 0) fail("no abort met the binner between pass one and the first key-buffer request");
endtask
