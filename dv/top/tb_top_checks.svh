// DILATION BOUND
// Variant 0 of the scene renders at DILATION = 2^-10, and variants 8 to 12 hold the illegal
// values 0x3A7F_FFFF, 0, -0.5, +inf and NaN.
task automatic refused_job(input string scene, input int seed, input int variant);
  int id;
  longint reads_before;
  longint writes_before;
  longint reads_after;
  longint writes_after;
  status_t word;
  load_scene(scene, seed, variant);
  tb_batch_begin();
  tb_mem_counts(reads_before, writes_before);
  submit(id);
  $display("DILATION variant %0d: 0x%08h", variant, tb_reg_shadow(RegDilation));
  if (tb_job_model_status(id) != StatusParamCode)
    fail($sformatf("%s variant %0d: the model does not refuse the job", scene, variant));
  collect_status(1, 20000);
  word = statuses.pop_front();
  check_job(id, word, StatusParamCode, 1'b0);
  tb_mem_counts(reads_after, writes_after);
  if (reads_after != reads_before || writes_after != writes_before) begin
    fail($sformatf(
         "%s variant %0d: a refused job made %0d reads and %0d writes",
         scene,
         variant,
         reads_after - reads_before,
         writes_after - writes_before
         ));
  end
  finish_batch(0);
endtask

task automatic test_dilation(input int seed);
  int id;
  reg_write(RegIrqEnable, IrqJobDone);
  load_scene("dilation", seed, 0);
  if (tb_reg_shadow(RegDilation) != 32'h3A80_0000)
    fail($sformatf("dilation scene writes 0x%08h", tb_reg_shadow(RegDilation)));
  run_one(-1, 1, id);
  for (int variant = 8; variant <= 12; variant++) begin
    refused_job("dilation", seed, variant);
    load_scene("smoke", seed, 0);
    run_one(-1, 1, id);
  end
endtask

// MEMORY-ERROR CAPTURE CLEARED IN A JOB
// Reads of the scene fail until the first error is taken, then the injection is held off
// while the capture is read and cleared, and then armed again for the reads still in flight.

// Waits until no new error response has been taken for a while
task automatic error_log_settle();
  int size = tb_mem_error_log_size();
  int quiet = 0;
  while (quiet < 64) begin
    @(negedge clk);
    if (tb_mem_error_log_size() != size) begin
      size  = tb_mem_error_log_size();
      quiet = 0;
    end else begin
      quiet++;
    end
  end
endtask

// Waits for an error response to be taken, under the job's cycle bound
task automatic error_log_wait(input int count, input longint bound, output bit seen);
  longint waited = 0;
  seen = 1'b1;
  while (tb_mem_error_log_size() < count) begin
    @(negedge clk);
    if (++waited > bound) begin
      seen = 1'b0;
      return;
    end
  end
endtask

// MEMERR registers against error response index of the log, client fetch
task automatic expect_capture(input int index, input string what);
  logic [31:0] info;
  logic [31:0] addr_lo;
  logic [31:0] addr_hi;
  longint captured;
  longint addr;
  int write;
  reg_read(RegMemErrInfo, info);
  reg_read(RegMemErrAddrLo, addr_lo);
  reg_read(RegMemErrAddrHi, addr_hi);
  captured = (longint'(addr_hi[7:0]) << 32) | longint'(addr_lo);
  if (index >= tb_mem_error_log_size()) begin
    fail($sformatf("%s: error response %0d was never taken", what, index));
    return;
  end
  tb_mem_error_log(index, addr, write);
  $display("MEMERR %s: info 0x%08h address 0x%0h, error response %0d at 0x%0h (%s)", what, info,
           captured, index, addr, write != 0 ? "write" : "read");
  if (info[31] != 1'b1 || info[4] != 1'(write) || info[2:0] != 3'd0) begin
    fail($sformatf(
         "%s: MEMERR_INFO 0x%08h, expected valid, %s, client 0",
         what,
         info,
         write != 0 ? "write" : "read"
         ));
  end
  if (captured != addr)
    fail($sformatf("%s: MEMERR address 0x%0h, expected 0x%0h", what, captured, addr));
endtask

task automatic expect_no_capture(input string what);
  logic [31:0] info;
  reg_read(RegMemErrInfo, info);
  if (info[31]) fail($sformatf("%s: MEMERR_INFO 0x%08h holds a capture", what, info));
endtask

task automatic test_memerr_clear(input int seed);
  int id;
  int clean_id;
  int second;
  bit seen;
  longint lo;
  longint hi;
  longint bound;
  longint first_addr;
  longint second_addr;
  int write;
  status_t word;
  logic [31:0] state;
  reg_write(RegIrqEnable, IrqJobDone);
  load_scene("smoke", seed, 0);
  reg_write(RegMemErrInfo, 32'h8000_0000);

  // two errors, the capture cleared between them
  tb_mem_config(mem_seed, 300, 900, 20, 40, 0, 0, 0, 0, 0, 1, 0);
  tb_batch_begin();
  tb_mem_error_log_clear();
  submit(id);
  bound = tb_job_cycle_bound(id, 4);
  tb_job_region(id, 0, lo, hi);
  tb_mem_inject(1, lo, hi, 1, 0, 2, 0, 0, 0);
  error_log_wait(1, bound, seen);
  tb_mem_inject(0, 0, 0, 0, 0, 0, 0, 0, 0);
  if (!seen) fail("first scene read error never taken");
  error_log_settle();
  expect_capture(0, "first error");
  reg_read(RegState, state);
  $display("COVER capture cleared while the job runs: %s", state[0] ? "hit" : "not hit");
  if (!state[0]) fail("the job ended before the capture was cleared");
  second = tb_mem_error_log_size();
  reg_write(RegMemErrInfo, 32'h8000_0000);
  expect_no_capture("after the clear with no error since");
  tb_mem_inject(1, lo, hi, 1, 0, 3, 0, 0, 0);
  collect_status(1, bound);
  tb_mem_inject(0, 0, 0, 0, 0, 0, 0, 0, 0);
  word = statuses.pop_front();
  check_job(id, word, StatusMemCode, 1'b0);
  if (tb_mem_idle() == 0) fail("memory transfers outstanding after the MEM status word");
  $display("MEMERR %0d error responses taken, %0d after the clear", tb_mem_error_log_size(),
           tb_mem_error_log_size() - second);
  $display("COVER second error after a clear in one job: %s",
           tb_mem_error_log_size() > second ? "hit" : "not hit");
  expect_capture(second, "second error");
  if (second < tb_mem_error_log_size()) begin
    tb_mem_error_log(0, first_addr, write);
    tb_mem_error_log(second, second_addr, write);
    if (first_addr == second_addr)
      fail($sformatf("both captured errors are of the burst at 0x%0h", first_addr));
  end
  finish_batch(0);

  // one error, the capture cleared after it while the job drains
  reg_write(RegMemErrInfo, 32'h8000_0000);
  tb_batch_begin();
  tb_mem_error_log_clear();
  submit(id);
  bound = tb_job_cycle_bound(id, 4);
  tb_job_region(id, 0, lo, hi);
  tb_mem_inject(1, lo, hi, 1, 0, 2, 0, 0, 0);
  error_log_wait(1, bound, seen);
  tb_mem_inject(0, 0, 0, 0, 0, 0, 0, 0, 0);
  if (!seen) fail("scene read error of the second job never taken");
  error_log_settle();
  expect_capture(0, "error of the second job");
  reg_read(RegState, state);
  if (!state[0]) fail("the second job ended before the capture was cleared");
  reg_write(RegMemErrInfo, 32'h8000_0000);
  collect_status(1, bound);
  word = statuses.pop_front();
  check_job(id, word, StatusMemCode, 1'b0);
  expect_no_capture("end of the job cleared after its error");
  finish_batch(0);

  // an error-free job captures nothing
  memory_random(1'b0);
  run_one(-1, 1, clean_id);
  expect_no_capture("error-free job after a cleared capture");
endtask
