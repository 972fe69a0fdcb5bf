// TRAFFIC BY REGION
// Bursts and bytes accepted on the memory port, sorted by the job object they address. The
// phases of a job are told apart by these counts, since each phase of the job flow reads
// and writes its own objects.
typedef enum int {
  TrafficScene,
  TrafficRecords,
  TrafficKeys,
  TrafficPlanes,
  TrafficRegions
} traffic_region_e;

localparam int TrafficSlots = 8;

longint traffic_lo[TrafficSlots];
longint traffic_hi[TrafficSlots];
traffic_region_e traffic_kind[TrafficSlots];
int traffic_slots = 0;
longint read_bursts[TrafficRegions];
longint read_bytes[TrafficRegions];
longint write_bursts[TrafficRegions];
longint write_bytes[TrafficRegions];

function automatic int traffic_slot(input longint addr);
  for (int k = 0; k < traffic_slots; k++) begin
    if (addr >= traffic_lo[k] && addr < traffic_hi[k]) return k;
  end
  return -1;
endfunction

always @(posedge clk) begin : traffic_count
  int slot;
  if (rst_n && axi_arvalid && axi_arready) begin
    slot = traffic_slot(longint'(axi_araddr));
    if (slot >= 0) begin
      read_bursts[traffic_kind[slot]] += 1;
      read_bytes[traffic_kind[slot]] += axi_arsize == 3'd5 ? 32 : 64 * (longint'(axi_arlen) + 1);
    end
  end
  if (rst_n && axi_awvalid && axi_awready) begin
    slot = traffic_slot(longint'(axi_awaddr));
    if (slot >= 0) begin
      write_bursts[traffic_kind[slot]] += 1;
      write_bytes[traffic_kind[slot]] += 64 * (longint'(axi_awlen) + 1);
    end
  end
end

function automatic void traffic_add(input traffic_region_e kind, input longint lo,
                                    input longint hi);
  if (hi <= lo || traffic_slots == TrafficSlots) return;
  traffic_lo[traffic_slots]   = lo;
  traffic_hi[traffic_slots]   = hi;
  traffic_kind[traffic_slots] = kind;
  traffic_slots++;
endfunction

// Regions of one job, counts from zero
function automatic void traffic_watch(input int id);
  longint lo;
  longint hi;
  traffic_slots = 0;
  tb_job_region(id, 0, lo, hi);
  traffic_add(TrafficScene, lo, hi);
  tb_job_region(id, 1, lo, hi);
  traffic_add(TrafficRecords, lo, hi);
  tb_job_region(id, 4, lo, hi);
  traffic_add(TrafficRecords, lo, hi);
  tb_job_region(id, 2, lo, hi);
  traffic_add(TrafficKeys, lo, hi);
  for (int p = 0; tb_job_plane(id, p, lo, hi) == 0; p++) traffic_add(TrafficPlanes, lo, hi);
  for (int r = 0; r < TrafficRegions; r++) begin
    read_bursts[r]  = 0;
    read_bytes[r]   = 0;
    write_bursts[r] = 0;
    write_bytes[r]  = 0;
  end
endfunction

function automatic string traffic_text();
  return $sformatf(
      "scene reads %0d B, record writes %0d B, record reads %0d B, key writes %0d B, key reads %0d B, plane writes %0d bursts",
      read_bytes[TrafficScene],
      write_bytes[TrafficRecords],
      read_bytes[TrafficRecords],
      write_bytes[TrafficKeys],
      read_bytes[TrafficKeys],
      write_bursts[TrafficPlanes]
  );
endfunction

// ABORT AT ONE PHASE
// Phase 0 aborts while records are fetched and projected, 1 in binner pass one, 2 in pass
// two before any tile is written, 3 while tiles are sorted, blended and written, and 4 while
// the last two tiles of the job are written. A second job waits in the queue at the abort.
localparam int AbortPhases = 5;
localparam string AbortPhaseNames[AbortPhases] = '{
    "fetch and projection",
    "binner pass one",
    "binner pass two",
    "sort and blend",
    "last tiles"
};

function automatic bit abort_due(input int phase, input longint scene_bytes,
                                 input longint record_bytes, input longint plane_rows);
  case (phase)
    0: return read_bytes[TrafficScene] >= scene_bytes / 4;
    1: return write_bytes[TrafficRecords] >= record_bytes / 2;
    2: return write_bursts[TrafficKeys] >= 2;
    3: return write_bursts[TrafficPlanes] >= plane_rows / 4;
    default: return write_bursts[TrafficPlanes] >= plane_rows - 32;
  endcase
endfunction

// Whether the traffic at the abort shows the phase, so that a missed window fails
function automatic bit abort_in_phase(input int phase, input longint scene_bytes,
                                      input longint plane_rows);
  case (phase)
    0: return read_bytes[TrafficScene] < scene_bytes && write_bursts[TrafficKeys] == 0;
    1: return write_bursts[TrafficKeys] == 0;
    2: return write_bursts[TrafficPlanes] == 0;
    3: return write_bursts[TrafficPlanes] < plane_rows / 2;
    default: return write_bursts[TrafficPlanes] < plane_rows;
  endcase
endfunction

task automatic test_abort_phase(input string name, input int seed, input int phase);
  int ids[2];
  int clean_id;
  longint scene_lo;
  longint scene_hi;
  longint records_lo;
  longint records_hi;
  longint plane_rows;
  longint projected;
  longint culled;
  longint nonfinite;
  longint tiles;
  longint keys_min;
  longint bound;
  longint waited = 0;
  longint reads_at_post;
  longint writes_at_post;
  longint reads_later;
  longint writes_later;
  longint planes_at_abort;
  int tiles_x;
  int views;
  bit in_phase;
  logic [31:0] data;
  status_t word;
  if (phase < 0 || phase >= AbortPhases) $fatal(1, "abort phase %0d does not exist", phase);
  reg_write(RegIrqEnable, IrqJobDone);
  memory_plain(150);
  load_scene(name, seed, 0);

  // job under test and one queued behind it
  tb_batch_begin();
  submit(ids[0]);
  traffic_watch(ids[0]);
  reg_write(RegJobTag, tb_reg_shadow(RegJobTag) + 1);
  submit(ids[1]);
  tb_job_region(ids[0], 0, scene_lo, scene_hi);
  tb_job_region(ids[0], 1, records_lo, records_hi);
  tb_job_expected_perf(ids[0], projected, culled, nonfinite, tiles, keys_min);
  views = tb_reg_shadow(RegJobCfg) & 3;
  tiles_x = ((tb_reg_shadow('h114) & 'h7FF) + 15) / 16;
  plane_rows = longint'(views) * tiles_x * ((tb_reg_shadow('h114) >> 16) & 'h7FF);
  bound = tb_job_cycle_bound(ids[0], 2);

  // abort when the traffic reaches the phase
  while (!abort_due(
      phase, scene_hi - scene_lo, views * (records_hi - records_lo), plane_rows
  )) begin
    @(negedge clk);
    if (++waited > bound) begin
      fail($sformatf("phase %0d: the traffic never reached the abort point", phase));
      break;
    end
  end
  in_phase = abort_in_phase(phase, scene_hi - scene_lo, plane_rows);
  planes_at_abort = write_bursts[TrafficPlanes];
  $display("ABORT in %s at cycle %0d: %s", AbortPhaseNames[phase], cycle, traffic_text());
  reg_write(RegCmd, CmdAbort);
  $display("ABORT accepted at cycle %0d: %s", last_write_cycle, traffic_text());
  $display("COVER abort in %s: %s", AbortPhaseNames[phase], in_phase ? "hit" : "not hit");
  if (!in_phase) fail($sformatf("the abort was not taken in %s", AbortPhaseNames[phase]));

  // both jobs post ABORTED in queue order, after the memory traffic has drained
  collect_status(2, bound);
  tb_mem_counts(reads_at_post, writes_at_post);
  if (tb_mem_idle() == 0) fail("memory transfers outstanding after the ABORTED status words");
  expect_reg(RegState, 32'hFFF, 32'h000, "STATE after the aborted jobs");
  for (int k = 0; k < 2; k++) begin
    word = statuses.pop_front();
    check_job(ids[k], word, StatusAbortedCode, 1'b0);
  end
  $display("ABORT after the abort: %s", traffic_text());
  $display("ABORT plane bursts written after the abort point: %0d",
           write_bursts[TrafficPlanes] - planes_at_abort);

  // no transfer after the status words, and nothing written outside the job's objects
  repeat (200) @(negedge clk);
  tb_mem_counts(reads_later, writes_later);
  if (reads_later != reads_at_post || writes_later != writes_at_post) begin
    fail($sformatf(
         "%0d reads and %0d writes issued after the status words",
         reads_later - reads_at_post,
         writes_later - writes_at_post
         ));
  end
  if (tb_job_check_writes(ids[0], 0) != 0) fail("the aborted job changed bytes around its planes");
  finish_batch(0);
  reg_write(RegIrqStatus, IrqJobDone);
  reg_read(RegIrqStatus, data);
  if (data[0] || irq) fail("IRQ_STATUS or irq_o still set after the clear");

  // the next job renders the model's image
  traffic_slots = 0;
  reg_write(RegJobTag, 'h7AA);
  run_one(-1, 1, clean_id);
endtask

// SH DEGREES 0 TO 3
// Each job writes planes of its own, and each degree must change the image, or the
// comparison with the model could not tell one degree from another.
task automatic test_sh_degrees(input int seed);
  int ids[4];
  bit ok;
  reg_write(RegIrqEnable, IrqJobDone);
  for (int degree = 0; degree <= 3; degree++) begin
    load_scene("sh_degrees", seed, degree);
    move_planes(tb_scene_span() * degree);
    run_one(-1, 1, ids[degree]);
    ok = tb_job_model_status(ids[degree]) == StatusOkCode;
    $display("COVER SH degree %0d job: %s", degree, ok ? "hit" : "not hit");
    if (degree > 0 && tb_job_compare_raw(ids[degree-1], ids[degree]) == 0)
      fail($sformatf("SH degrees %0d and %0d give the same image", degree - 1, degree));
  end
endtask

// OUTPUT FORMATS AND PLANES
// Variants of the formats scene: one view FP16, one view RGBA8 with both optional planes,
// two views FP16 with both, one view FP16 with both, two views RGBA8 with depth only and one
// view RGBA8 with transmittance only.
localparam int FormatVariants[6] = '{3, 13, 14, 15, 4, 9};

task automatic test_formats(input int seed);
  int id;
  reg_write(RegIrqEnable, IrqJobDone);
  foreach (FormatVariants[k]) begin
    load_scene("formats", seed, FormatVariants[k]);
    run_one(-1, 1, id);
  end
endtask

// TERMINATION AT THE FIRST, MIDDLE AND LAST SPLAT
// The model must agree with the scene's intent: three tiles terminate, dropping twelve,
// twelve and no fillers. PERF_TERMINATED and PERF_PAIRS measure the implementation, so
// they are printed beside the model's counts and not compared.
task automatic test_termination_points(input int seed);
  int id;
  longint pairs;
  longint max_list;
  longint terminated;
  longint projected;
  longint culled;
  longint nonfinite;
  longint tiles;
  longint keys_min;
  reg_write(RegIrqEnable, IrqJobDone);
  load_scene("termination_points", seed, 0);
  run_one(-1, 1, id);
  tb_job_model_counts(id, pairs, max_list, terminated);
  tb_job_expected_perf(id, projected, culled, nonfinite, tiles, keys_min);
  $display(
      "TERMINATION model: %0d tiles terminated, %0d of %0d pairs evaluated; PERF_TERMINATED %0d, PERF_PAIRS %0d",
      terminated, pairs, keys_min, perf[PerfTerminated], perf[PerfPairs]);
  if (terminated != 3 || keys_min - pairs != 24)
    fail("the scene does not terminate its three tiles at the first, middle and last splat");
endtask

// MEMORY PORT BACKPRESSURE AND FULL QUEUES
// One job at a fixed latency, then one with long AR stalls and 2,000 to 3,000 cycles of
// read latency, and one with long AW and W stalls and 400 to 900 cycles of write latency.
// Output must match the model and the first job byte for byte.
task automatic test_axi_backpressure(input string name, input int seed, input int variant);
  int plain_id;
  int read_id;
  int write_id;
  int reads;
  int writes;
  reg_write(RegIrqEnable, IrqJobDone);
  load_scene(name, seed, variant);
  memory_plain(150);
  run_one(-1, 1, plain_id);

  // read side
  move_planes(tb_scene_span());
  tb_mem_config(mem_seed + 3, 2000, 3000, 20, 40, 0, 0, 1, 0, 0, 1, 0);
  tb_mem_stall_runs(200);
  tb_mem_clear_stats();
  run_one(-1, 30, read_id);
  tb_mem_in_flight(reads, writes);
  $display("BACKPRESSURE read stalls: at most %0d reads in flight", reads);
  $display("COVER 128 reads in flight: %s", reads == 128 ? "hit" : "not hit");
  if (reads > 128) fail($sformatf("%0d reads in flight, more than 128", reads));
  if (tb_job_compare_raw(plain_id, read_id) != 0) fail("output differs under read stalls");

  // write side
  move_planes(tb_scene_span());
  tb_mem_config(mem_seed + 4, 30, 60, 400, 900, 3, 3, 0, 0, 0, 1, 0);
  tb_mem_stall_runs(200);
  tb_mem_clear_stats();
  run_one(-1, 30, write_id);
  tb_mem_in_flight(reads, writes);
  $display("BACKPRESSURE write stalls: at most %0d writes in flight", writes);
  $display("COVER 32 writes in flight: %s", writes == 32 ? "hit" : "not hit");
  if (writes > 32) fail($sformatf("%0d writes in flight, more than 32", writes));
  if (tb_job_compare_raw(plain_id, write_id) != 0) fail("output differs under write stalls");
  tb_mem_stall_runs(1);
endtask

// Requests of one direction accepted while a response of the other waits on the host
longint read_past_write = 0;
longint write_past_read = 0;

always @(posedge clk) begin : host_overlap
  if (rst_n && axil_bvalid && !axil_bready && axil_arvalid && axil_arready) read_past_write += 1;
  if (rst_n && axil_rvalid && !axil_rready && ((axil_awvalid && axil_awready) ||
                                               (axil_wvalid && axil_wready)))
    write_past_read += 1;
end

// REGISTER PORT BACKPRESSURE
// While the job runs, one thread reads status and counters and another writes staging
// registers, and the host holds BREADY and RREADY low for up to 300 cycles at a time. The
// staging writes belong to no job, so the output must still match the model.
task automatic test_axil_backpressure(input string name, input int seed, input int variant);
  int id;
  int reads_done = 0;
  int writes_done = 0;
  logic [31:0] last_tag;
  logic [31:0] last_bg;
  status_t word;
  reg_write(RegIrqEnable, IrqJobDone);
  load_scene(name, seed, variant);
  memory_random(1'b0);
  host_hold_max = 300;
  tb_batch_begin();
  submit(id);
  watch_bound = tb_job_cycle_bound(id, 8);
  watch_on = 1'b1;
  fork
    begin : poll
      logic [31:0] data;
      while (!irq) begin
        reg_read(reads_done % 2 == 0 ? RegState : RegPerf + 4 * PerfTiles, data);
        reads_done++;
      end
    end
    begin : stage
      while (!irq) begin
        last_tag = $urandom;
        last_bg  = $urandom;
        reg_write(RegJobTag, last_tag);
        reg_write('h118, last_bg);
        writes_done++;
      end
    end
  join
  watch_on = 1'b0;
  $display("BACKPRESSURE host: %0d reads and %0d write pairs while the job ran", reads_done,
           writes_done);
  $display("COVER register traffic under host stalls during a job: %s",
           reads_done > 2 && writes_done > 2 ? "hit" : "not hit");
  $display("COVER read accepted while a write response waits: %s (%0d)",
           read_past_write > 0 ? "hit" : "not hit", read_past_write);
  $display("COVER write accepted while a read response waits: %s (%0d)",
           write_past_read > 0 ? "hit" : "not hit", write_past_read);
  if (reads_done < 2 || writes_done < 2) fail("too little register traffic during the job");
  expect_reg(RegJobTag, '1, last_tag, "JOB_TAG after writes under host stalls");
  expect_reg('h118, '1, last_bg, "BG_R after writes under host stalls");
  collect_status(1, tb_job_cycle_bound(id, 8));
  word = statuses.pop_front();
  check_job(id, word, -1, 1'b1);
  finish_batch(0);
  host_hold_max = 0;
endtask
