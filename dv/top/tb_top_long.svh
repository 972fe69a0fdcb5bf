// LONG LISTS
localparam int SorterClient = 2;

// Spill rules of one finished job: the model must decide SPILL, and a job whose lists all fit
// the sort entries leaves the spill area alone
task automatic check_spill(input int id);
  longint need_min;
  longint need_max;
  longint list_bound;
  longint written;
  int undecided;
  tb_job_spill(id, need_min, need_max, list_bound, undecided, written);
  if (list_bound <= SortEntries && written == 0) return;
  $display("SPILL job %0d: need %0d to %0d bytes, longest list at most %0d keys, %0d bytes written",
           id, need_min, need_max, list_bound, written);
  if (undecided != 0)
    fail($sformatf("job %0d: SPILL_SIZE lies between the needs of the list bounds", id));
  if (list_bound <= SortEntries && written != 0)
    fail($sformatf(
         "job %0d: no list exceeds %0d keys, yet %0d spill bytes were written",
         id,
         SortEntries,
         written
         ));
endtask

// SPILL_SIZE of one burst, one burst short of the need and exactly the need. The first long
// tile does not fit one burst, so the first job may write no spill byte. The last job must
// render the image.
task automatic test_spill_small(input string name, input int seed, input int variant);
  longint need_min;
  longint need_max;
  longint sizes[3];
  reg_write(RegIrqEnable, IrqJobDone);
  load_scene(name, seed, variant);
  tb_staged_spill_need(need_min, need_max);
  if (need_min != need_max || need_min <= 64)
    $fatal(
        1,
        "scene %s needs %0d to %0d spill bytes, not one size past a burst",
        name,
        need_min,
        need_max
    );
  sizes = '{64, need_min - 64, need_min};
  foreach (sizes[k]) begin
    int id;
    longint need_lo;
    longint need_hi;
    longint list_bound;
    longint written;
    int undecided;
    reg_write(RegSpillSize, 32'(sizes[k]));
    run_one(k < 2 ? StatusSpillCode : StatusOkCode, 1, id);
    tb_job_spill(id, need_lo, need_hi, list_bound, undecided, written);
    $display("SPILL_SIZE %0d of %0d needed: status expected %s, %0d spill bytes written", sizes[k],
             need_min, k < 2 ? "SPILL" : "OK", written);
    if (k == 0 && written != 0)
      fail($sformatf("job %0d: %0d spill bytes written before SPILL", id, written));
  end
endtask

// SLVERR on the sorter's run writes, then on its run reads, each followed by a clean job
task automatic test_spill_mem_error(input string name, input int seed, input int variant);
  reg_write(RegIrqEnable, IrqJobDone);
  load_scene(name, seed, variant);
  for (int on_write = 1; on_write >= 0; on_write--) begin
    int id;
    int clean_id;
    longint lo;
    longint hi;
    longint first_addr;
    int first_write;
    int taken;
    status_t word;
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    longint captured;
    string what = on_write ? "run write" : "run read";
    memory_random(1'b0);
    tb_batch_begin();
    stop_watch_start();
    submit(id);
    tb_job_region(id, RegionSpill, lo, hi);
    tb_mem_inject(1, lo, hi, 1 - on_write, on_write, 2, 0, 0, 0);
    $display("MEMERR %s: spill area 0x%0h-0x%0h", what, lo, hi);
    collect_status(1, tb_job_cycle_bound(id, 2));
    word = statuses.pop_front();
    check_job(id, word, StatusMemCode, 1'b0);
    if (tb_mem_idle() == 0) fail("memory transfers outstanding after the MEM status word");
    if (error_edge == NoEdge) fail($sformatf("%s: no error response handshake seen", what));
    else check_stop($sformatf("MEM on a sorter %s", what), error_edge + MemStopClocks);
    check_stopped_keys(id, word, 1'b1);
    tb_mem_injection_result(first_addr, first_write, taken);
    tb_mem_inject(0, 0, 0, 0, 0, 0, 0, 0, 0);
    reg_read(RegMemErrInfo, info);
    reg_read(RegMemErrAddrLo, addr_lo);
    reg_read(RegMemErrAddrHi, addr_hi);
    captured = (longint'(addr_hi[7:0]) << 32) | longint'(addr_lo);
    $display("MEMERR %s: info 0x%08h address 0x%0h, first error taken at 0x%0h (%0d taken)", what,
             info, captured, first_addr, taken);
    $display("COVER memory error taken on a sorter %s: %s", what, taken > 0 ? "hit" : "not hit");
    if (taken == 0) fail($sformatf("%s: no error response was taken", what));
    if (info != (32'h8000_0000 | (32'(on_write) << 4) | 32'(SorterClient))) begin
      fail($sformatf(
           "%s: MEMERR_INFO 0x%08h, expected valid, write %0d, client %0d",
           what,
           info,
           on_write,
           SorterClient
           ));
    end
    if (captured != first_addr)
      fail($sformatf(
           "%s: MEMERR address 0x%0h, first failed burst at 0x%0h", what, captured, first_addr));
    finish_batch(0);
    reg_write(RegMemErrInfo, 32'h8000_0000);
    run_one(-1, 1, clean_id);
  end
endtask

// Progress lines every PROGRESS cycles, for long runs
longint unsigned progress_every = 0;

initial if (!$value$plusargs("PROGRESS=%d", progress_every)) progress_every = 0;

always @(posedge clk) begin : progress
  longint reads;
  longint writes;
  if (progress_every != 0 && cycle != 0 && cycle % progress_every == 0) begin
    tb_mem_counts(reads, writes);
    $display("PROGRESS cycle %0d: %0d read and %0d write bursts", cycle, reads, writes);
    tb_batch_progress();
  end
end
