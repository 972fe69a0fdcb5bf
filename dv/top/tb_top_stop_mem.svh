// STREAMS AND REQUESTS THAT WAIT AT A STOP
// Watched on the front end's output buffers and on the memory port's client request lines.
// An output waits when its valid is high and its ready low. A client withdraws a request when
// its valid falls after a clock in which it was offered and not granted.
logic [1:0] outbuf_wait;  // projection, SH
logic [1:0] outbuf_flush;
logic splat_request_wait;
logic splat_request_valid;
logic binner_request_wait;
logic binner_request_valid;

`ifdef DGS_GATE_LEVEL
// The flat netlist keeps neither the units nor their request lines
assign outbuf_wait = '0;
assign outbuf_flush = '0;
assign splat_request_wait = 1'b0;
assign splat_request_valid = 1'b0;
assign binner_request_wait = 1'b0;
assign binner_request_valid = 1'b0;
`else
assign outbuf_wait[0] = u_dut.u_project.u_outbuf.out_valid_o &&
    !u_dut.u_project.u_outbuf.out_ready_i;
assign outbuf_wait[1] = u_dut.u_sh.u_outbuf.out_valid_o && !u_dut.u_sh.u_outbuf.out_ready_i;
assign outbuf_flush[0] = u_dut.u_project.u_outbuf.flush_i;
assign outbuf_flush[1] = u_dut.u_sh.u_outbuf.flush_i;
assign splat_request_valid = u_dut.rd_req_valid[ClientSplat];
assign splat_request_wait = u_dut.rd_req_valid[ClientSplat] && !u_dut.rd_req_ready[ClientSplat];
assign binner_request_valid = u_dut.wr_req_valid[ClientBinner];
assign binner_request_wait = u_dut.wr_req_valid[ClientBinner] &&
    !u_dut.wr_req_ready[ClientBinner];
`endif

longint flush_met_wait[2] = '{0, 0};  // flush clocks after a clock with the output waiting
longint splat_withdrawn = 0;
longint binner_withdrawn = 0;
longint narrow_reads = 0;
int writes_open = 0;  // AW handshakes without their B handshake
logic [1:0] outbuf_wait_q = '0;
logic splat_wait_q = 1'b0;
logic binner_wait_q = 1'b0;

always @(posedge clk) begin : stop_waits
  if (!rst_n) begin
    outbuf_wait_q <= '0;
    splat_wait_q  <= 1'b0;
    binner_wait_q <= 1'b0;
    writes_open = 0;
  end else begin
    for (int s = 0; s < 2; s++) if (outbuf_flush[s] && outbuf_wait_q[s]) flush_met_wait[s] += 1;
    if (splat_wait_q && !splat_request_valid) splat_withdrawn += 1;
    if (binner_wait_q && !binner_request_valid) binner_withdrawn += 1;
    if (axi_arvalid && axi_arready && axi_arsize == 3'd5) narrow_reads += 1;
    writes_open += int'(axi_awvalid && axi_awready) - int'(axi_bvalid && axi_bready);
    outbuf_wait_q <= outbuf_wait;
    splat_wait_q  <= splat_request_wait;
    binner_wait_q <= binner_request_wait;
  end
end

// MEMORY TIMING
// A fixed latency on both sides, with AWREADY and WREADY or ARREADY held low when asked
task automatic memory_held(input int latency, input bit hold_writes, input bit hold_reads);
  int write_stall = hold_writes ? 100 : 0;
  tb_mem_config(mem_seed, latency, latency, latency, latency, write_stall, write_stall,
                hold_reads ? 100 : 0, 0, 0, 0, 0);
endtask

// END OF A STOPPED JOB
// The job posts its code within the stop limits, leaves nothing in flight, issues nothing
// after the post and writes nothing outside its objects. A MEM job captures its client.
task automatic close_stopped(input int id, input int code, input int client,
                             input longint stop_edge, input string what);
  longint reads_at_post;
  longint writes_at_post;
  logic [31:0] info;
  status_t word;
  collect_status(1, tb_job_cycle_bound(id, 8));
  tb_mem_counts(reads_at_post, writes_at_post);
  if (code == StatusMemCode) begin
    reg_read(RegMemErrInfo, info);
    if (!info[31] || int'(info[2:0]) != client)
      fail($sformatf("%s: MEMERR_INFO 0x%08h, expected client %0d", what, info, client));
  end
  tb_mem_inject(0, 0, 0, 0, 0, 0, 0, 0, 0);
  if (tb_mem_idle() == 0) fail($sformatf("%s: memory transfers outstanding after the post", what));
  check_stop(what, stop_edge);
  word = statuses.pop_front();
  check_job(id, word, code, 1'b0);
  check_stopped_keys(id, word, 1'b1);
  expect_no_transfers_since(reads_at_post, writes_at_post, 100, $sformatf("the status word (%s)", what));
  if (tb_job_check_writes(id, 0) != 0) fail($sformatf("%s: bytes around the planes changed", what));
  finish_batch(0);
  reg_write(RegMemErrInfo, 32'h8000_0000);
endtask

// The job after a stopped one, at the default memory timing
task automatic clean_job(input int tag);
  int id;
  memory_random(1'b0);
  reg_write(RegJobTag, tag);
  run_one(-1, 1, id);
endtask

// FLUSH OF A WAITING FRONT-END OUTPUT
// Case a is a one-view job at a fixed latency of 60 clocks whose scene fetch takes DECERR on
// the last beat of one 16-beat burst. The burst sweeps the scene, so that the flush four
// clocks after the beat meets the front end while the binner holds it back for its record
// writes on some runs. Case b holds AWREADY and WREADY low from the job's first record write
// and writes ABORT a swept number of clocks later. Each stopped job is followed by a clean one.
localparam int OutbufLatency = 60;
localparam int OutbufBurstFirst = 4;
localparam int OutbufBurstLast = 11;
localparam int OutbufHoldDelays[4] = '{96, 160, 224, 288};

task automatic test_stop_outbuf(input int seed);
  longint hits_before;
  int error_hits = 0;
  int abort_hits = 0;
  int runs = 0;
  reg_write(RegIrqEnable, IrqJobDone);
  load_scene("abort_phases", seed, 0);

  // a: DECERR on the last beat of fetch burst k of a one-view job
  reg_write(RegJobCfg, (tb_reg_shadow(RegJobCfg) & ~32'h3) | 32'h1);
  for (int k = OutbufBurstFirst; k <= OutbufBurstLast; k++) begin
    int id;
    longint lo;
    longint hi;
    longint first_burst;
    longint beat;
    longint failed_addr;
    int failed_write;
    int taken;
    bit seen;
    string what = $sformatf("DECERR on the last beat of fetch burst %0d", k);
    tb_mem_config(mem_seed + k, OutbufLatency, OutbufLatency, OutbufLatency, OutbufLatency, 0, 0,
                  0, 0, 0, 0, 0);
    reg_write(RegJobTag, 'hA00 + k);
    tb_batch_begin();
    tb_mem_error_log_clear();
    hits_before = flush_met_wait[1];
    stop_watch_start();
    submit(id);
    tb_job_region(id, 0, lo, hi);
    first_burst = (lo + 1023) / 1024 * 1024;
    beat = first_burst + 1024 * k + 960;
    if (beat + 64 > hi) $fatal(1, "fetch burst %0d lies past the scene", k);
    tb_mem_inject(1, beat, beat + 64, 1, 0, 3, 0, 0, 0);
    error_log_wait(1, tb_job_cycle_bound(id, 2), seen);
    if (!seen) fail($sformatf("%s: no error response was taken", what));
    tb_mem_injection_result(failed_addr, failed_write, taken);
    if (seen && failed_addr != beat - 960)
      fail($sformatf("%s: the failed burst is at 0x%0h, not 0x%0h", what, failed_addr, beat - 960));
    close_stopped(id, StatusMemCode, ClientFetch, error_edge + MemStopClocks, what);
    runs++;
    if (flush_met_wait[1] != hits_before) error_hits++;
    $display("OUTBUF %s: SH output waiting at the flush %0d times", what,
             flush_met_wait[1] - hits_before);
    clean_job('hA40 + k);
  end

  // b: ABORT while the binner's record writes are held
  load_scene("abort_phases", seed, 0);
  foreach (OutbufHoldDelays[k]) begin
    int id;
    longint stop_edge;
    longint bound;
    longint waited = 0;
    string what = $sformatf("ABORT %0d clocks into a write hold", OutbufHoldDelays[k]);
    memory_held(OutbufLatency, 1'b1, 1'b0);
    reg_write(RegJobTag, 'hA80 + k);
    tb_batch_begin();
    hits_before = flush_met_wait[1];
    submit(id);
    bound = tb_job_cycle_bound(id, 2);
    while (!axi_awvalid) begin
      @(negedge clk);
      if (++waited > bound) $fatal(1, "no record write within %0d cycles", bound);
    end
    repeat (OutbufHoldDelays[k]) @(negedge clk);
    stop_watch_start();
    reg_write(RegCmd, CmdAbort);
    stop_edge = axil_bvalid_edge;
    memory_held(OutbufLatency, 1'b0, 1'b0);
    close_stopped(id, StatusAbortedCode, -1, stop_edge, what);
    if (flush_met_wait[1] != hits_before) abort_hits++;
    $display("OUTBUF %s: SH output waiting at the flush %0d times", what,
             flush_met_wait[1] - hits_before);
    clean_job('hAC0 + k);
  end

  $display("OUTBUF projection output waiting at a flush %0d times in the test", flush_met_wait[0]);
  $display("COVER SH output waiting at a MEM flush: %s (%0d of %0d)",
           error_hits > 0 ? "hit" : "not hit", error_hits, runs);
  $display("COVER SH output waiting at an ABORT flush: %s (%0d of %0d)",
           abort_hits > 0 ? "hit" : "not hit", abort_hits, $size(OutbufHoldDelays));
  if (error_hits == 0) fail("no MEM flush met the SH output waiting");
  if (abort_hits == 0) fail("no ABORT flush met the SH output waiting");
endtask

// REQUESTS WITHDRAWN AT A STOP
// Splat fetch and the binner's writes take back a request that the memory port has not
// granted when their job stops. Case a holds ARREADY low in the back end, once splat fetch
// has made WithdrawGathers record reads, and writes ABORT while it is low, so that the
// port's read side fills and splat fetch's next request waits. ARREADY is held for 20 to 60
// clocks in all. Case b answers a splat-fetch read with SLVERR or DECERR while ARREADY is high
// on 30% of clocks. Case c keeps every ready high at a write latency of 200 clocks and writes
// ABORT a swept number of clocks after the back end has filled the port's 32 writes in flight,
// while the binner writes the keys of the second band. Each stopped job is followed by a clean
// one.
//
// At a write latency of 30 the binner's write request of this job waited in one clock only, so
// case c takes 200 clocks, at which its key writes wait for a write slot for over 100 clocks.
localparam int WithdrawLatency = 30;
localparam int WithdrawGathers = 16;
localparam int WithdrawHolds[5] = '{20, 30, 40, 50, 60};
localparam int WithdrawErrorRuns = 6;
localparam int WithdrawWriteLatency = 200;
localparam int WritesInFlight = 32;
localparam int WithdrawSlotDelays[5] = '{16, 32, 48, 64, 80};

task automatic test_stop_withdraw(input int seed);
  longint withdrawn_before;
  int hold_hits = 0;
  int error_hits = 0;
  int write_hits = 0;
  reg_write(RegIrqEnable, IrqJobDone);
  load_scene("abort_phases", seed, 0);

  // a: ABORT while ARREADY is held low in the back end
  foreach (WithdrawHolds[k]) begin
    int id;
    longint stop_edge;
    longint bound;
    longint waited = 0;
    longint gathers;
    longint hold_start;
    string what = $sformatf("ABORT in a %0d-clock ARREADY hold", WithdrawHolds[k]);
    memory_held(WithdrawLatency, 1'b0, 1'b0);
    reg_write(RegJobTag, 'hB00 + k);
    tb_batch_begin();
    gathers = narrow_reads;
    submit(id);
    bound = tb_job_cycle_bound(id, 2);
    while (narrow_reads - gathers < WithdrawGathers) begin
      @(negedge clk);
      if (++waited > bound) $fatal(1, "splat fetch made no %0d reads", WithdrawGathers);
    end
    memory_held(WithdrawLatency, 1'b0, 1'b1);
    hold_start = longint'(cycle);
    repeat (WithdrawHolds[k] / 2) @(negedge clk);
    withdrawn_before = splat_withdrawn;
    stop_watch_start();
    reg_write(RegCmd, CmdAbort);
    stop_edge = axil_bvalid_edge;
    while (longint'(cycle) < hold_start + WithdrawHolds[k]) @(negedge clk);
    memory_held(WithdrawLatency, 1'b0, 1'b0);
    $display("WITHDRAW %s: stop point %0d clocks into the hold, ARREADY released after %0d",
             what, stop_edge - hold_start, longint'(cycle) - hold_start);
    close_stopped(id, StatusAbortedCode, -1, stop_edge, what);
    if (splat_withdrawn != withdrawn_before) hold_hits++;
    $display("WITHDRAW %s: %0d splat-fetch requests withdrawn", what,
             splat_withdrawn - withdrawn_before);
    clean_job('hB40 + k);
  end

  // b: error response on a splat-fetch read, ARREADY high on 30% of clocks
  for (int run = 0; run < WithdrawErrorRuns; run++) begin
    int id;
    longint lo;
    longint hi;
    longint trigger_lo;
    longint trigger_hi;
    bit seen;
    string what = $sformatf("%s on a splat-fetch read, run %0d", run % 2 == 0 ? "SLVERR" : "DECERR",
                            run);
    tb_mem_config(mem_seed + run, WithdrawLatency, WithdrawLatency, WithdrawLatency,
                  WithdrawLatency, 0, 0, 70, 0, 0, 0, 0);
    reg_write(RegJobTag, 'hB80 + run);
    tb_batch_begin();
    tb_mem_error_log_clear();
    withdrawn_before = splat_withdrawn;
    stop_watch_start();
    submit(id);
    tb_job_region(id, 1, lo, hi);
    tb_job_region(id, 3, trigger_lo, trigger_hi);
    tb_mem_inject(1, lo, hi, 1, 0, 2 + run % 2, 1, trigger_lo, trigger_hi);
    error_log_wait(1, tb_job_cycle_bound(id, 4), seen);
    if (!seen) fail($sformatf("%s: no error response was taken", what));
    close_stopped(id, StatusMemCode, ClientSplat, error_edge + MemStopClocks, what);
    if (splat_withdrawn != withdrawn_before) error_hits++;
    $display("WITHDRAW %s: %0d splat-fetch requests withdrawn", what,
             splat_withdrawn - withdrawn_before);
    clean_job('hBC0 + run);
  end

  // c: ABORT while the binner's key writes wait for a write slot
  foreach (WithdrawSlotDelays[k]) begin
    int id;
    longint stop_edge;
    longint bound;
    longint waited = 0;
    string what = $sformatf("ABORT %0d clocks after the write slots filled", WithdrawSlotDelays[k]);
    tb_mem_config(mem_seed + k, WithdrawLatency, WithdrawLatency, WithdrawWriteLatency,
                  WithdrawWriteLatency, 0, 0, 0, 0, 0, 0, 0);
    reg_write(RegJobTag, 'hC00 + k);
    tb_batch_begin();
    submit(id);
    traffic_watch(id);
    bound = tb_job_cycle_bound(id, 4);
    while (!(write_bursts[TrafficPlanes] > 0 && writes_open == WritesInFlight)) begin
      @(negedge clk);
      if (++waited > bound) $fatal(1, "the back end never filled the write slots");
    end
    repeat (WithdrawSlotDelays[k]) @(negedge clk);
    withdrawn_before = binner_withdrawn;
    stop_watch_start();
    reg_write(RegCmd, CmdAbort);
    stop_edge = axil_bvalid_edge;
    $display("WITHDRAW %s: %s", what, traffic_text());
    close_stopped(id, StatusAbortedCode, -1, stop_edge, what);
    traffic_slots = 0;
    if (binner_withdrawn != withdrawn_before) write_hits++;
    $display("WITHDRAW %s: %0d binner write requests withdrawn", what,
             binner_withdrawn - withdrawn_before);
    clean_job('hC40 + k);
  end

  $display("COVER splat-fetch request withdrawn at an ABORT in an ARREADY hold: %s (%0d of %0d)",
           hold_hits > 0 ? "hit" : "not hit", hold_hits, $size(WithdrawHolds));
  $display("COVER splat-fetch request withdrawn at a splat-fetch read error: %s (%0d of %0d)",
           error_hits > 0 ? "hit" : "not hit", error_hits, WithdrawErrorRuns);
  $display("COVER binner write request withdrawn at an ABORT: %s (%0d of %0d)",
           write_hits > 0 ? "hit" : "not hit", write_hits, $size(WithdrawSlotDelays));
  if (hold_hits == 0) fail("no ABORT in an ARREADY hold met a waiting splat-fetch request");
  if (error_hits == 0) fail("no splat-fetch read error met a waiting splat-fetch request");
  if (write_hits == 0) fail("no ABORT met a waiting binner write request");
endtask
