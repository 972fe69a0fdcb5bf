// REGISTER RULES
task automatic test_regs();
  logic [31:0] data;
  logic [31:0] value;
  logic [1:0] resp;
  bit same_cycle_seen = 1'b0;

  // reset values and responses of the whole window
  for (int offset = 0; offset < 'h1000; offset += 4) begin
    access_e access = reg_access(offset);
    logic [31:0] expected = reg_reset(offset, Lanes, SortEntries, ShDegreeMax);
    axil_read_raw(AxilAddrW'(offset), data, resp);
    if (access == AccessNone) begin
      if (resp != RespSlverr || data != 0) begin
        fail($sformatf("unmapped 0x%03h reads 0x%08h with response %0d", offset, data, resp));
      end
    end else if (resp != RespOkay || data != expected) begin
      fail($sformatf(
           "0x%03h after reset reads 0x%08h response %0d, expected 0x%08h",
           offset,
           data,
           resp,
           expected
           ));
    end
  end

  // read-write registers hold all 32 bits
  for (int offset = 0; offset < 'h300; offset += 4) begin
    if (reg_access(offset) != AccessRw) continue;
    value = $urandom;
    reg_write(offset, value);
    expect_reg(offset, '1, value, "read-write register");
  end
  reg_write(RegIrqEnable, 0);

  // byte strobes
  reg_write(RegDilation, 32'hFFFF_FFFF);
  axil_write_raw(AxilAddrW'(RegDilation), 32'h0000_0000, 4'b0101, -1, resp);
  expect_reg(RegDilation, '1, 32'hFF00_FF00, "strobes 0101");
  axil_write_raw(AxilAddrW'(RegDilation), 32'h1234_5678, 4'b0000, -1, resp);
  expect_reg(RegDilation, '1, 32'hFF00_FF00, "strobes 0000");

  // address bits 1:0 are ignored
  axil_write_raw(AxilAddrW'(RegDilation + 2), 32'h3F00_0001, 4'hF, -1, resp);
  if (resp != RespOkay) fail("write at offset 0x12A refused");
  expect_reg(RegDilation, '1, 32'h3F00_0001, "write at 0x12A");
  axil_read_raw(AxilAddrW'(RegDilation + 3), data, resp);
  if (data != 32'h3F00_0001 || resp != RespOkay) fail("read at 0x12B");

  // read-only, write-only and unmapped
  foreach (RoProbe[i]) begin
    logic [31:0] previous;
    axil_read_raw(AxilAddrW'(RoProbe[i]), previous, resp);
    axil_write_raw(AxilAddrW'(RoProbe[i]), ~previous, 4'hF, -1, resp);
    if (resp != RespSlverr)
      fail($sformatf("write to read-only 0x%03h: response %0d", RoProbe[i], resp));
    expect_reg(RoProbe[i], '1, previous, "read-only after write");
  end
  foreach (UnmappedProbe[i]) begin
    axil_write_raw(AxilAddrW'(UnmappedProbe[i]), 32'hDEAD_BEEF, 4'hF, -1, resp);
    if (resp != RespSlverr)
      fail($sformatf("write to unmapped 0x%03h: response %0d", UnmappedProbe[i], resp));
    axil_read_raw(AxilAddrW'(UnmappedProbe[i]), data, resp);
    if (resp != RespSlverr || data != 0)
      fail($sformatf("unmapped 0x%03h after write", UnmappedProbe[i]));
  end
  expect_reg('h268, '1, tb_reg_shadow('h268), "neighbour of 0x26C");
  expect_reg('h280, '1, tb_reg_shadow('h280), "neighbour of 0x27C");
  reg_write(RegStatPop, 1);
  reg_write(RegCmd, 0);
  expect_reg(RegCmd, '1, 0, "CMD reads 0");
  expect_reg(RegStatPop, '1, 0, "STAT_POP reads 0");

  // write-one-to-clear registers with nothing set, ABORT when idle
  reg_write(RegIrqStatus, '1);
  reg_write(RegErrSticky, '1);
  reg_write(RegMemErrInfo, '1);
  reg_write(RegCmd, CmdAbort);
  reg_write(RegIrqEnable, 3);
  repeat (10) @(negedge clk);
  expect_reg(RegIrqStatus, '1, 0, "IRQ_STATUS idle");
  expect_reg(RegErrSticky, '1, 0, "ERR_STICKY idle");
  expect_reg(RegMemErrInfo, '1, 0, "MEMERR_INFO idle");
  expect_reg(RegState, '1, 0, "STATE idle");
  expect_reg(RegStatHead, '1, 0, "STAT_HEAD empty");
  if (irq) fail("irq_o high with nothing pending");

  // AW and W in each order
  for (int order = 0; order < 3; order++) begin
    value = $urandom;
    axil_write_raw(AxilAddrW'(RegJobTag), value, 4'hF, order, resp);
    if (resp != RespOkay) fail($sformatf("write with order %0d refused", order));
    expect_reg(RegJobTag, '1, value, $sformatf("write with order %0d", order));
  end

  // read and write of one register started together
  for (int attempt = 0; attempt < 8; attempt++) begin
    logic [31:0] old_value = 32'(attempt + 'h11);
    logic [31:0] new_value = 32'(attempt + 'h77);
    logic [ 1:0] write_resp;
    reg_write(RegJobTag, old_value);
    fork
      axil_write_raw(AxilAddrW'(RegJobTag), new_value, 4'hF, 0, write_resp);
      axil_read_raw(AxilAddrW'(RegJobTag), data, resp);
    join
    if (write_resp != RespOkay) fail("write started with a read was refused");
    if (last_read_cycle == last_write_cycle) begin
      same_cycle_seen = 1'b1;
      if (data[15:0] != old_value[15:0]) begin
        fail($sformatf(
             "read in the cycle of a write returned 0x%04h, expected the old 0x%04h",
             data[15:0],
             old_value[15:0]
             ));
      end
    end else if (last_read_cycle < last_write_cycle && data[15:0] != old_value[15:0]) begin
      fail("read accepted previous a write returned the new value");
    end else if (last_read_cycle > last_write_cycle && data[15:0] != new_value[15:0]) begin
      fail("read accepted after a write returned the old value");
    end
    if (same_cycle_seen) break;
  end
  $display("COVER same-cycle register read and write: %s", same_cycle_seen ? "hit" : "not hit");

  // register reset after writes
  apply_reset(3);
  expect_reg(RegJobCfg, '1, 32'h132, "JOB_CFG after reset");
  expect_reg(RegIrqEnable, '1, 0, "IRQ_ENABLE after reset");
endtask

// ONE SCENE
task automatic test_scene(input string name, input int seed, input int variant);
  int id;
  reg_write(RegIrqEnable, IrqJobDone);
  load_scene(name, seed, variant);
  run_one(-1, 1, id);
endtask

// QUEUED JOBS WITH NEW POSES
task automatic test_queue(input int seed);
  int ids[4];
  longint bound = 0;
  logic [31:0] state;
  status_t word;
  reg_write(RegIrqEnable, IrqJobDone);
  tb_batch_begin();
  for (int k = 0; k < 4; k++) begin
    load_scene("back_to_back", seed, k);
    move_planes(tb_scene_span() * k);
    submit(ids[k]);
    bound += tb_job_cycle_bound(ids[k], 1);
  end
  reg_read(RegState, state);
  $display("COVER jobs queued behind a running job: %0d", state[7:4]);
  collect_status(4, bound);
  for (int k = 0; k < 4; k++) begin
    word = statuses.pop_front();
    check_job(ids[k], word, -1, k == 3);
  end
  finish_batch(0);
endtask

// RESET IN MID-JOB
task automatic test_reset(input int seed);
  int id;
  logic [31:0] data;
  logic [1:0] resp;
  longint reads;
  longint writes;
  reg_write(RegIrqEnable, IrqJobDone);
  load_scene("smoke", seed, 0);
  tb_batch_begin();
  submit(id);
  for (int waited = 0; waited < 50000; waited++) begin
    @(negedge clk);
    tb_mem_counts(reads, writes);
    if (writes > 4 && waited > 50) break;
  end
  $display("RESET after %0d read and %0d write bursts", reads, writes);

  // read in the first cycle after release
  apply_reset(3);
  axil_read_raw(AxilAddrW'(RegId), data, resp);
  if (resp != RespOkay || data != 32'h4447_5352) begin
    fail($sformatf("first read after reset: 0x%08h response %0d", data, resp));
  end
  expect_reg(RegState, '1, 0, "STATE after reset");
  expect_reg(RegStatHead, '1, 0, "STAT_HEAD after reset");
  expect_reg(RegJobCfg, '1, 32'h132, "JOB_CFG after reset");
  expect_reg(RegPerf, '1, 0, "PERF_CYCLES after reset");

  // write in the first cycle after release
  apply_reset(2);
  axil_write_raw(AxilAddrW'(RegIrqEnable), IrqJobDone, 4'hF, 0, resp);
  if (resp != RespOkay) fail($sformatf("first write after reset: response %0d", resp));
  expect_reg(RegIrqEnable, '1, IrqJobDone, "IRQ_ENABLE written in the first cycle");

  // clean job
  load_scene("smoke", seed, 0);
  run_one(-1, 1, id);
endtask

// LATENCY AND BACKPRESSURE DO NOT CHANGE THE OUTPUT
task automatic test_random_mem(input string name, input int seed, input int variant);
  int plain_id;
  int random_id;
  reg_write(RegIrqEnable, IrqJobDone);
  load_scene(name, seed, variant);
  memory_plain(150);
  run_one(-1, 1, plain_id);
  move_planes(tb_scene_span());
  memory_random(1'b1);
  if ($test$plusargs("INTERLEAVE"))
    tb_mem_config(mem_seed + 2, 1, 400, 1, 300, 40, 40, 40, 40, 40, 1, 1);
  run_one(-1, 8, random_id);
  if (tb_job_compare_raw(plain_id, random_id) != 0) fail("output differs between memory timings");
endtask

// MEMORY ERRORS
task automatic test_mem_error(input int seed);
  int first = 0;
  int last = MemErrorTargets - 1;
  if ($value$plusargs("ERR_TARGET=%d", first)) last = first;
  reg_write(RegIrqEnable, IrqJobDone);
  load_scene("smoke", seed, 0);
  for (int target = first; target <= last; target++) begin
    int id;
    int clean_id;
    longint lo;
    longint hi;
    longint trigger_lo;
    longint trigger_hi;
    longint first_addr;
    int first_write;
    int taken;
    status_t word;
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    longint captured;
    memory_random(1'b0);
    tb_batch_begin();
    stop_watch_start();
    submit(id);
    tb_job_region(id, MemErrorRegion[target], lo, hi);
    tb_job_region(id, 3, trigger_lo, trigger_hi);
    tb_mem_inject(1, lo, hi, int'(!MemErrorWrite[target]), int'(MemErrorWrite[target]),
                  2 + target % 2, int'(MemErrorTriggered[target]), trigger_lo, trigger_hi);
    $display("MEMERR target %0d: %s %s of 0x%0h-0x%0h", target, MemErrorNames[target],
             MemErrorWrite[target] ? "writes" : "reads", lo, hi);
    collect_status(1, tb_job_cycle_bound(id, 2));
    word = statuses.pop_front();
    check_job(id, word, StatusMemCode, 1'b0);
    if (tb_mem_idle() == 0) fail("memory transfers outstanding after the MEM status word");
    if (error_edge == NoEdge)
      fail($sformatf("target %0d: no error response handshake seen", target));
    else check_stop($sformatf("MEM on %s", MemErrorNames[target]), error_edge + MemStopClocks);
    check_stopped_keys(id, word, 1'b1);
    tb_mem_injection_result(first_addr, first_write, taken);
    tb_mem_inject(0, 0, 0, 0, 0, 0, 0, 0, 0);
    reg_read(RegMemErrInfo, info);
    reg_read(RegMemErrAddrLo, addr_lo);
    reg_read(RegMemErrAddrHi, addr_hi);
    captured = (longint'(addr_hi[7:0]) << 32) | longint'(addr_lo);
    $display("MEMERR target %0d: info 0x%08h address 0x%0h, first error taken at 0x%0h (%0d taken)",
             target, info, captured, first_addr, taken);
    $display("COVER memory error taken on %s %s: %s", MemErrorNames[target],
             MemErrorWrite[target] ? "write" : "read", taken > 0 ? "hit" : "not hit");
    if (taken == 0) fail($sformatf("target %0d: no error response was taken", target));
    if (info != (32'h8000_0000 | (32'(MemErrorWrite[target]) << 4) | 32'(MemErrorClient[target]))) begin
      fail($sformatf(
           "target %0d: MEMERR_INFO 0x%08h, expected valid, write %0d, client %0d",
           target,
           info,
           MemErrorWrite[target],
           MemErrorClient[target]
           ));
    end
    if (captured != first_addr) begin
      fail($sformatf(
           "target %0d: MEMERR address 0x%0h, first failed burst at 0x%0h",
           target,
           captured,
           first_addr
           ));
    end
    finish_batch(0);
    reg_write(RegMemErrInfo, 32'h8000_0000);
    expect_reg(RegMemErrInfo, 32'h8000_0000, 0, "MEMERR_INFO valid after clear");
    run_one(-1, 1, clean_id);
  end
endtask

// QUEUE FULL, REFUSED SUBMIT, ABORT OF A FULL QUEUE
task automatic test_queue_full(input int seed);
  int ids[JobQueueDepth + 1];
  int clean_id;
  logic [31:0] data;
  longint bound = 0;
  tb_mem_config(mem_seed, 600, 900, 20, 40, 0, 0, 0, 0, 0, 1, 0);
  reg_write(RegIrqEnable, IrqJobDone | IrqSubmitRefused);
  load_scene("smoke", seed, 0);
  tb_batch_begin();
  for (int k = 0; k <= JobQueueDepth; k++) begin
    reg_write(RegJobTag, 'h300 + k);
    submit(ids[k]);
    bound += tb_job_cycle_bound(ids[k], 4);
  end
  expect_reg(RegState, 32'hFFF, 32'h081, "STATE with one running and eight queued");
  reg_write(RegJobTag, 'h3FF);
  reg_write(RegCmd, CmdSubmit);
  expect_reg(RegState, 32'hFFF, 32'h081, "STATE after a refused submit");
  expect_reg(RegErrSticky, '1, 1, "ERR_STICKY after a refused submit");
  expect_reg(RegIrqStatus, IrqSubmitRefused, IrqSubmitRefused, "IRQ_STATUS after a refused submit");
  if (!irq) fail("irq_o low with the submit-refused cause enabled");

  // abort and submit in one write: the abort wins
  reg_write(RegCmd, CmdAbort | CmdSubmit);
  watch_bound = bound;
  watch_on = 1'b1;
  do reg_read(RegState, data); while (data[11:8] != 4'd9);
  watch_on = 1'b0;
  expect_reg(RegState, 32'hFFF, 32'h900, "STATE with nine unread words");
  reg_write(RegCmd, CmdSubmit);
  expect_reg(RegState, 32'hFFF, 32'h900, "STATE after a submit with nine unread words");

  for (int k = 0; k <= JobQueueDepth; k++) begin
    logic [31:0] head;
    reg_read(RegStatHead, head);
    if (!head[31] || head[19:16] != 4'(StatusAbortedCode) || head[15:0] != 16'('h300 + k)) begin
      fail($sformatf("status word %0d: 0x%08h, expected ABORTED with tag 0x%03h", k, head, 'h300 + k
           ));
    end
    reg_write(RegStatPop, 1);
  end
  expect_reg(RegStatHead, '1, 0, "STAT_HEAD after nine pops");
  reg_write(RegErrSticky, 1);
  reg_write(RegIrqStatus, IrqJobDone | IrqSubmitRefused);
  expect_reg(RegErrSticky, '1, 0, "ERR_STICKY cleared");
  expect_reg(RegIrqStatus, '1, 0, "IRQ_STATUS cleared");
  if (irq) fail("irq_o high after the causes were cleared");
  finish_batch(0);

  // the next submit runs normally
  memory_random(1'b0);
  reg_write(RegJobTag, 'h3AA);
  run_one(-1, 1, clean_id);
endtask

// INVALID JOBS
task automatic test_param(input int seed);
  int id;
  logic [31:0] stride;
  reg_write(RegIrqEnable, IrqJobDone);
  for (int variant = 0; variant < ParamVariants + 1; variant++) begin
    longint  reads_before;
    longint  writes_before;
    longint  reads_after;
    longint  writes_after;
    status_t word;
    if (variant < ParamVariants) begin
      load_scene("param_error", seed, variant);
    end else begin
      // FP16 color stride that is a multiple of 64 but not of 128
      load_scene("fp16_out", seed, 0);
      stride = tb_reg_shadow(RegViewBase + 'h50);
      reg_write(RegViewBase + 'h50, stride + 64);
    end
    tb_batch_begin();
    tb_mem_counts(reads_before, writes_before);
    submit(id);
    if (tb_job_model_status(id) != StatusParamCode) begin
      fail($sformatf("variant %0d: the model does not refuse the job", variant));
    end
    collect_status(1, 20000);
    word = statuses.pop_front();
    check_job(id, word, StatusParamCode, 1'b0);
    tb_mem_counts(reads_after, writes_after);
    if (reads_after != reads_before || writes_after != writes_before) begin
      fail($sformatf(
           "variant %0d: a refused job made %0d reads and %0d writes",
           variant,
           reads_after - reads_before,
           writes_after - writes_before
           ));
    end
    finish_batch(0);
  end
  load_scene("smoke", seed, 0);
  run_one(-1, 1, id);
endtask

// MEASURED SCENE
task automatic test_throughput(input int seed);
  int id;
  longint gather_bytes;
  reg_write(RegIrqEnable, IrqJobDone);
  load_scene("throughput", seed, 0);
  memory_plain(150);
  tile_wait_arm();
  run_one(-1, 1, id);
  read_perf();
  report_tile_wait(id);
  if (perf[PerfWork] == 0 || perf[PerfCycles] == 0) begin
    fail("performance counters read zero, so no figure can be measured");
    $display("METRIC accept_rate nan 0.90 miss");
    $display("METRIC job_cycles nan nan miss");
    $display("METRIC gather_bytes_keys nan nan miss");
    $display("METRIC gather_bytes_pairs nan nan miss");
    return;
  end
  $display("METRIC rgba8_within_1lsb_pct %.4f 99.9 %s", tb_job_within(id, 0), tb_job_within(id, 0
           ) >= 99.9 ? "pass" : "miss");
  $display("METRIC rgba8_max_lsb %0d 4 %s", tb_job_max_diff(id, 0), tb_job_max_diff(id, 0
           ) <= 4 ? "pass" : "miss");
  print_rate_metrics("");
  gather_bytes = 32 * perf[PerfGather];
  $display("METRIC gather_bytes_keys %0d %0d %s", gather_bytes, 16 * perf[PerfKeys],
           gather_bytes <= 16 * perf[PerfKeys] ? "pass" : "miss");
  $display("METRIC gather_bytes_pairs %0d %0d %s", gather_bytes, 16 * perf[PerfPairs],
           gather_bytes <= 16 * perf[PerfPairs] ? "pass" : "miss");
  $display("METRIC pass1_cycles %0d %0d %s", perf[PerfPass1], perf[PerfProjected],
           perf[PerfPass1] <= perf[PerfProjected] ? "pass" : "miss");

  // The same scene with the depth and transmittance planes also written, for the report only
  if (!$test$plusargs("ALL_PLANES")) return;
  load_scene("throughput", seed, 1);
  run_one(-1, 1, id);
  read_perf();
  report_tile_wait(id);
  if (perf[PerfWork] == 0 || perf[PerfCycles] == 0) begin
    fail("performance counters read zero with all planes written");
    $display("METRIC accept_rate_all_planes nan 0.90 miss");
    $display("METRIC job_cycles_all_planes nan nan miss");
    return;
  end
  print_rate_metrics("_all_planes");
endtask

// Accept rate and job cycles of the last job read, against the targets
task automatic print_rate_metrics(input string suffix);
  real accept_rate = real'(perf[PerfAccept]) / real'(perf[PerfWork]);
  longint budget = (12 * (perf[PerfPairs] + perf[PerfProjected])) / 10;
  $display("METRIC accept_rate%s %.4f 0.90 %s", suffix, accept_rate,
           accept_rate >= 0.90 ? "pass" : "miss");
  $display("METRIC job_cycles%s %0d %0d %s", suffix, perf[PerfCycles], budget,
           perf[PerfCycles] <= budget ? "pass" : "miss");
endtask
