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
// The running job's handshakes from the stop point on must stay within the stop limits, and
// the queued job never starts, so its STAT_KEYS is 0.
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
  longint planes_at_abort;
  longint stop_edge;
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
  stop_watch_start();
  reg_write(RegCmd, CmdAbort);
  stop_edge = axil_bvalid_edge;
  $display("ABORT accepted at cycle %0d: %s", last_write_cycle, traffic_text());
  $display("COVER abort in %s: %s", AbortPhaseNames[phase], in_phase ? "hit" : "not hit");
  if (!in_phase) fail($sformatf("the abort was not taken in %s", AbortPhaseNames[phase]));

  // both jobs post ABORTED in queue order, after the memory traffic has drained
  collect_status(2, bound);
  tb_mem_counts(reads_at_post, writes_at_post);
  if (tb_mem_idle() == 0) fail("memory transfers outstanding after the ABORTED status words");
  check_stop(AbortPhaseNames[phase], stop_edge);
  expect_reg(RegState, 32'hFFF, 32'h000, "STATE after the aborted jobs");
  for (int k = 0; k < 2; k++) begin
    word = statuses.pop_front();
    check_job(ids[k], word, StatusAbortedCode, 1'b0);
    check_stopped_keys(ids[k], word, k == 0);
  end
  $display("ABORT after the abort: %s", traffic_text());
  $display("ABORT plane bursts written after the abort point: %0d",
           write_bursts[TrafficPlanes] - planes_at_abort);

  // no transfer after the status words, and nothing written outside the job's objects
  expect_no_transfers_since(reads_at_post, writes_at_post, 200, "the status words");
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
// twelve and no fillers. Variants 1 to 3 keep one of the three tiles each, and variant 4 the
// first with a hundred fillers behind its opaque splat, more than any build's window. The
// pairs that the design evaluates past the model's are those of dropped splats (keys above
// the model's least count are evaluated too, so they are taken off), and each terminated tile
// may evaluate at most TermLateSplats of its dropped splats, the termination window of the
// interface for the build's lane count.
localparam int TermWindow256 = 47;
localparam int TermWindow128 = 24;
localparam int TermWindow64 = 12;
localparam int TermLateSplats = Lanes == 64 ? TermWindow64 :
    Lanes == 128 ? TermWindow128 : TermWindow256;
localparam int TermDropped[5] = '{24, 12, 12, 0, 100};

task automatic test_termination_points(input int seed);
  longint pairs;
  longint max_list;
  longint terminated;
  longint projected;
  longint culled;
  longint nonfinite;
  longint tiles;
  longint keys_min;
  longint dropped;
  longint late;
  longint allowed;
  if (!(Lanes inside {64, 128, 256}))
    fail($sformatf("no termination window is given for %0d lanes", Lanes));
  if (TermDropped[4] <= TermLateSplats)
    fail($sformatf(
         "variant 4 drops %0d splats, not more than the window of %0d",
         TermDropped[4],
         TermLateSplats
         ));
  reg_write(RegIrqEnable, IrqJobDone);
  for (int variant = 0; variant < 5; variant++) begin
    int id;
    load_scene("termination_points", seed, variant);
    run_one(-1, 1, id);
    tb_job_model_counts(id, pairs, max_list, terminated);
    tb_job_expected_perf(id, projected, culled, nonfinite, tiles, keys_min);
    dropped = keys_min - pairs;
    late = perf[PerfPairs] - pairs - (perf[PerfKeys] - keys_min);
    allowed = terminated * TermLateSplats < dropped ? terminated * TermLateSplats : dropped;
    $display(
        "TERMINATION variant %0d: model %0d tiles terminated, %0d of %0d pairs evaluated; PERF_TERMINATED %0d, PERF_PAIRS %0d, PERF_KEYS %0d; %0d dropped pairs evaluated, at most %0d allowed by a window of %0d",
        variant, terminated, pairs, keys_min, perf[PerfTerminated], perf[PerfPairs],
        perf[PerfKeys], late, allowed, TermLateSplats);
    if (variant == 0 && (terminated != 3 || dropped != TermDropped[0]))
      fail("the scene does not terminate its three tiles at the first, middle and last splat");
    if (variant > 0 && (terminated != 1 || dropped != TermDropped[variant]))
      fail($sformatf("variant %0d does not terminate its one tile as the scene intends", variant));
    if (late > allowed)
      fail($sformatf(
           "variant %0d: %0d pairs of dropped splats evaluated, at most %0d allowed",
           variant,
           late,
           allowed
           ));
  end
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

// Open transfers of the register port: a write from its AW or W handshake to its B handshake,
// a read from its AR handshake to its R handshake. With ready_rule_on, a ready may be low only
// while its own direction has a transfer open. A test arms the rule only after its first
// register accesses, so that the clocks after a reset are left to the reset check.
bit axil_aw_held = 1'b0;
bit axil_w_held = 1'b0;
bit axil_read_open = 1'b0;
bit ready_rule_on = 1'b0;

always @(posedge clk or negedge rst_n) begin : axil_open
  if (!rst_n) begin
    axil_aw_held   <= 1'b0;
    axil_w_held    <= 1'b0;
    axil_read_open <= 1'b0;
  end else begin
    if (axil_bvalid && axil_bready) begin
      axil_aw_held <= 1'b0;
      axil_w_held  <= 1'b0;
    end
    if (axil_awvalid && axil_awready) axil_aw_held <= 1'b1;
    if (axil_wvalid && axil_wready) axil_w_held <= 1'b1;
    if (axil_rvalid && axil_rready) axil_read_open <= 1'b0;
    if (axil_arvalid && axil_arready) axil_read_open <= 1'b1;
  end
end

axil_ready_rule :
assert property (@(posedge clk) disable iff (!rst_n || !ready_rule_on)
    (axil_awready || axil_aw_held) && (axil_wready || axil_w_held) &&
    (axil_arready || axil_read_open))
else
  fail($sformatf(
       "register port ready low with no transfer of its own open: AWREADY %b WREADY %b ARREADY %b, write held %b%b, read open %b",
       $sampled(
           axil_awready
       ),
       $sampled(
           axil_wready
       ),
       $sampled(
           axil_arready
       ),
       $sampled(
           axil_aw_held
       ),
       $sampled(
           axil_w_held
       ),
       $sampled(
           axil_read_open
       )
       ));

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
  ready_rule_on = 1'b1;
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
  ready_rule_on = 1'b0;
endtask

// RECORD DATA IN MEMORY
// W beats are matched to their bursts in AW order, and every 32-byte record that a beat
// writes with any strobe set is marked, so that a test can tell when the data of the record
// arrays has reached memory and not only the requests.
longint w_burst_addr[$];
bit w_burst_records[$];
int w_burst_beat[$];
int w_burst_beats[$];
logic [AxiStrbW-1:0] w_strobes[$];
bit record_written[longint];

always @(posedge clk) begin : record_data
  int slot;
  longint beat_addr;
  logic [AxiStrbW-1:0] strobes;
  if (!rst_n) begin
    w_burst_addr.delete();
    w_burst_records.delete();
    w_burst_beat.delete();
    w_burst_beats.delete();
    w_strobes.delete();
  end else begin
    if (axi_awvalid && axi_awready) begin
      slot = traffic_slot(longint'(axi_awaddr));
      w_burst_addr.push_back(longint'(axi_awaddr));
      w_burst_records.push_back(slot >= 0 && traffic_kind[slot] == TrafficRecords);
      w_burst_beat.push_back(0);
      w_burst_beats.push_back(int'(axi_awlen) + 1);
    end
    if (axi_wvalid && axi_wready) w_strobes.push_back(axi_wstrb);
    while (w_strobes.size() > 0 && w_burst_addr.size() > 0) begin
      beat_addr = w_burst_addr[0] + 64 * longint'(w_burst_beat[0]);
      strobes   = w_strobes.pop_front();
      if (w_burst_records[0]) begin
        if (|strobes[31:0]) record_written[beat_addr] = 1'b1;
        if (|strobes[63:32]) record_written[beat_addr+32] = 1'b1;
      end
      if (++w_burst_beat[0] == w_burst_beats[0]) begin
        void'(w_burst_addr.pop_front());
        void'(w_burst_records.pop_front());
        void'(w_burst_beat.pop_front());
        void'(w_burst_beats.pop_front());
      end
    end
  end
end

// Reads of one address range, for the read-back of the records of view 1
longint read_watch_lo = 0;
longint read_watch_hi = 0;
longint read_watch_bursts = 0;

always @(posedge clk) begin : read_watch
  if (rst_n && axi_arvalid && axi_arready && longint'(axi_araddr) >= read_watch_lo &&
      longint'(axi_araddr) < read_watch_hi)
    read_watch_bursts += 1;
end

// PASS-TWO COUNT DIFFERS FROM PASS ONE
// Once the data of every 2D record of both views has reached memory, pass one is over. The
// test then rewrites every record of view 1, which is read back only in its own bands, after
// those of view 0, so the rewrite lands before its read-back. Variant 0 clears byte 31, which
// holds the valid bit, so that pass two finds no splat where pass one counted keys. Variant 1
// writes a valid splat of radius 30 at the viewport center in every record, so that pass two
// finds keys in tiles that pass one left empty.
localparam int StatusInternalCode = 5;

import "DPI-C" function void tb_mem_poke(
  input longint addr,
  input int value
);

// Packed record of a round splat: u, v, z, conic a, r, e, opacity, color, radius, valid
function automatic logic [255:0] wide_record(input int width, input int height);
  logic [255:0] record;
  shortreal center_x = shortreal'(width) / 2.0;
  shortreal center_y = shortreal'(height) / 2.0;
  record[31:0] = $shortrealtobits(center_x);
  record[63:32] = $shortrealtobits(center_y);
  record[95:64] = $shortrealtobits(shortreal'(5.0));
  record[119:96] = 24'h3C23D7;  // 0.01, sigma of 10 pixels
  record[143:120] = 24'h0;
  record[167:144] = 24'h3C23D7;
  record[186:168] = 19'h3F000;  // 0.5
  record[205:187] = 19'h3F000;
  record[224:206] = 19'h3F000;
  record[243:225] = 19'h3F000;
  record[254:244] = 11'd30;
  record[255] = 1'b1;
  return record;
endfunction

task automatic rewrite_view1_records(input int id, input longint bound, input int variant,
                                     output bit in_window);
  int viewport = tb_reg_shadow('h114);
  logic [255:0] record = wide_record(viewport & 'h7FF, (viewport >> 16) & 'h7FF);
  longint lo0;
  longint hi0;
  longint lo1;
  longint hi1;
  longint waited = 0;
  tb_job_region(id, 1, lo0, hi0);
  tb_job_region(id, 4, lo1, hi1);
  read_watch_lo = lo1;
  read_watch_hi = hi1;
  read_watch_bursts = 0;
  record_written.delete();

  while (longint'(record_written.num()) < ((hi0 - lo0) + (hi1 - lo1)) / 32) begin
    @(negedge clk);
    if (++waited > bound) begin
      fail("the 2D records of both views were never written");
      in_window = 1'b0;
      return;
    end
  end
  in_window = read_watch_bursts == 0 && write_bursts[TrafficPlanes] == 0;
  $display("INTERNAL records of view 1 rewritten at cycle %0d: %s, %0d reads of view 1 records",
           cycle, traffic_text(), read_watch_bursts);
  // The binner asserts that its two passes count alike, which holds only while software
  // leaves the record arrays alone, so that one assertion is off until this job has posted.
  // Only assert directives are turned off, and the arguments are literals as Verilator
  // requires. The scope is ignored there, and $assertoff also stopped every cover property,
  // so the INTERNAL post was never counted.
  $assertcontrol(4, 15, 1, 0, u_dut.u_binner.count_check);  // off, all kinds, asserts
  for (longint addr = lo1; addr < hi1; addr += 32) begin
    if (variant == 0) tb_mem_poke(addr + 31, 0);
    else for (int b = 0; b < 32; b++) tb_mem_poke(addr + b, int'(record[8*b+:8]));
  end
  $display("COVER records rewritten between pass one and pass two: %s",
           in_window ? "hit" : "not hit");
  if (!in_window) fail("view 1 records were read back or planes written before the rewrite");
endtask

// Counters of a job that ended after pass one: projection ran on unchanged records, so its
// counts are the model's, and every counter holds after the post
task automatic check_internal_perf(input int id, input status_t word);
  longint projected;
  longint culled;
  longint nonfinite;
  longint tiles;
  longint keys_min;
  logic [31:0] cycles_again;
  tb_job_expected_perf(id, projected, culled, nonfinite, tiles, keys_min);
  read_perf();
  $display(
      "PERF job %0d: cycles %0d pass1 %0d projected %0d culled %0d nonfinite %0d keys %0d bands %0d tiles %0d (model %0d tiles, at least %0d keys)",
      id, perf[PerfCycles], perf[PerfPass1], perf[PerfProjected], perf[PerfCulled],
      perf[PerfNonfinite], perf[PerfKeys], perf[PerfBands], perf[PerfTiles], tiles, keys_min);
  if (perf[PerfProjected] != projected)
    fail($sformatf("job %0d: PERF_PROJECTED %0d, model %0d", id, perf[PerfProjected], projected));
  if (perf[PerfCulled] != culled)
    fail($sformatf("job %0d: PERF_CULLED %0d, model %0d", id, perf[PerfCulled], culled));
  if (perf[PerfNonfinite] != nonfinite)
    fail($sformatf("job %0d: PERF_NONFINITE %0d, model %0d", id, perf[PerfNonfinite], nonfinite));
  if (perf[PerfTiles] > tiles)
    fail($sformatf("job %0d: PERF_TILES %0d, more than the model's %0d", id, perf[PerfTiles], tiles
         ));
  if (perf[PerfKeys] != word.keys)
    fail($sformatf("job %0d: PERF_KEYS %0d, STAT_KEYS %0d", id, perf[PerfKeys], word.keys));
  if (perf[PerfPass1] == 0 || perf[PerfPass1] > perf[PerfCycles])
    fail(
        $sformatf(
        "job %0d: PERF_PASS1_CYCLES %0d with PERF_CYCLES %0d", id, perf[PerfPass1], perf[PerfCycles]
        ));
  repeat (100) @(negedge clk);
  reg_read(RegPerf + 4 * PerfCycles, cycles_again);
  if (longint'(cycles_again) != perf[PerfCycles])
    fail($sformatf(
         "job %0d: PERF_CYCLES moved from %0d to %0d after the post",
         id,
         perf[PerfCycles],
         cycles_again
         ));
endtask

// One job alone, then the same job with a second one queued behind it
task automatic test_internal(input string name, input int seed, input int variant);
  int ids[3];
  longint internal_keys[2];
  longint bound;
  longint reads_at_post;
  longint writes_at_post;
  longint waited = 0;
  bit in_window;
  logic [31:0] head;
  logic [31:0] data;
  status_t word;
  reg_write(RegIrqEnable, IrqJobDone);
  memory_random(1'b0);
  load_scene(name, seed, variant);
  if ((tb_reg_shadow(RegJobCfg) & 3) != 2) $fatal(1, "scene %s does not render two views", name);

  // alone
  tb_batch_begin();
  submit(ids[0]);
  traffic_watch(ids[0]);
  bound = tb_job_cycle_bound(ids[0], 8);
  if (tb_job_model_status(ids[0]) != StatusOkCode)
    fail($sformatf("the model does not render job %0d", ids[0]));
  rewrite_view1_records(ids[0], bound, variant, in_window);
  while (!irq) begin
    @(negedge clk);
    if (++waited > bound)
      $fatal(1, "WATCHDOG: job %0d did not post within %0d cycles", ids[0], bound);
  end
  tb_mem_counts(reads_at_post, writes_at_post);
  $assertcontrol(3, 15, 1, 0, u_dut.u_binner.count_check);  // on, all kinds, asserts
  if (tb_mem_idle() == 0) fail("memory transfers outstanding at the INTERNAL status post");
  expect_reg(RegIrqStatus, '1, IrqJobDone, "IRQ_STATUS after the INTERNAL post");
  expect_reg(RegState, 32'hFFF, 32'h100, "STATE after the INTERNAL post");
  expect_reg(RegMemErrInfo, 32'h8000_0000, 0, "MEMERR_INFO after the INTERNAL post");
  reg_read(RegStatHead, head);
  reg_read(RegStatKeys, data);
  word.code = int'(head[19:16]);
  word.tag  = int'(head[15:0]);
  word.keys = longint'(data);
  if (!head[31]) fail("STAT_HEAD holds no word after the post");
  $display("COVER status INTERNAL: %s", word.code == StatusInternalCode ? "hit" : "not hit");
  check_job(ids[0], word, StatusInternalCode, 1'b0);
  check_internal_perf(ids[0], word);
  internal_keys[0] = word.keys;
  reg_write(RegStatPop, 1);
  reg_write(RegIrqStatus, IrqJobDone);
  expect_reg(RegStatHead, '1, 0, "STAT_HEAD after the pop");
  if (irq) fail("irq_o still high after IRQ_STATUS was cleared");
  expect_no_transfers_since(reads_at_post, writes_at_post, 0, "the INTERNAL status word");
  $display("INTERNAL after the post: %s", traffic_text());
  if (tb_job_check_writes(ids[0], 0) != 0) fail("the job changed bytes around its planes");
  finish_batch(0);

  // queued behind a second job, which renders the model's image
  tb_batch_begin();
  move_planes(tb_scene_span());
  reg_write(RegJobTag, 'h5A0);
  submit(ids[1]);
  traffic_watch(ids[1]);
  move_planes(tb_scene_span());
  reg_write(RegJobTag, 'h5A1);
  submit(ids[2]);
  bound = tb_job_cycle_bound(ids[1], 8) + tb_job_cycle_bound(ids[2], 8);
  rewrite_view1_records(ids[1], bound, variant, in_window);
  collect_status(1, bound);
  $assertcontrol(3, 15, 1, 0, u_dut.u_binner.count_check);  // on, all kinds, asserts
  collect_status(2, bound);
  word = statuses.pop_front();
  check_job(ids[1], word, StatusInternalCode, 1'b0);
  internal_keys[1] = word.keys;
  if (tb_job_check_writes(ids[1], 0) != 0) fail("the job changed bytes around its planes");
  word = statuses.pop_front();
  check_job(ids[2], word, -1, 1'b1);

  // STAT_KEYS of an INTERNAL job counts the keys of pass two up to the stop. With the records
  // of view 1 made invalid, pass two emits keys of view 0 alone, fewer than the whole job's.
  $display("KEYS INTERNAL jobs %0d and %0d, the same job rendered %0d", internal_keys[0],
           internal_keys[1], word.keys);
  if (variant == 0) begin
    foreach (internal_keys[k]) begin
      if (internal_keys[k] >= word.keys)
        fail($sformatf(
             "INTERNAL job %0d: STAT_KEYS %0d, the rendered job has %0d",
             ids[k],
             internal_keys[k],
             word.keys
             ));
    end
  end
  finish_batch(0);
endtask

// ABORT WHILE AN ERROR DRAINS
// The first job takes an error response on a fetch read or on a tile writer write, and the
// ABORT is written while it drains, with a second job queued. The running job keeps MEM,
// because an ABORT changes only the code of a job without an error, and the queued job posts
// ABORTED. The ports do not show when the design has detected an error, so the ABORT waits
// 16 clocks after the design took the error response, and the job must not have posted by
// then. IRQ_STATUS is cleared before each first job, because the post of the second job of
// the previous round can set it again after the clear of the status collection.
localparam int AbortErrorTargets[2] = '{0, 5};

task automatic test_abort_error(input int seed);
  int clean_id;
  reg_write(RegIrqEnable, IrqJobDone);
  load_scene("abort_phases", seed, 0);
  foreach (AbortErrorTargets[k]) begin
    int target = AbortErrorTargets[k];
    int ids[2];
    longint lo;
    longint hi;
    longint bound;
    longint error_cycle;
    longint reads_at_post;
    longint writes_at_post;
    bit seen;
    bit draining;
    logic [31:0] info;
    status_t word;
    tb_mem_config(mem_seed + k, 300, 900, 300, 900, 0, 0, 0, 0, 0, 1, 0);
    tb_batch_begin();
    tb_mem_error_log_clear();
    reg_write(RegMemErrInfo, 32'h8000_0000);
    reg_write(RegIrqStatus, IrqJobDone);
    reg_write(RegJobTag, 'h6E0 + 2 * k);
    submit(ids[0]);
    move_planes(tb_scene_span());
    reg_write(RegJobTag, 'h6E1 + 2 * k);
    submit(ids[1]);
    move_planes(tb_scene_span());
    bound = tb_job_cycle_bound(ids[0], 8) + tb_job_cycle_bound(ids[1], 8);
    tb_job_region(ids[0], MemErrorRegion[target], lo, hi);
    tb_mem_inject(1, lo, hi, int'(!MemErrorWrite[target]), int'(MemErrorWrite[target]), 2, 0, 0, 0);

    // abort in the drain
    error_log_wait(1, bound, seen);
    error_cycle = longint'(cycle);
    if (!seen) fail($sformatf("no %s error response was taken", MemErrorNames[target]));
    repeat (16) @(negedge clk);
    draining = !irq;
    reg_write(RegCmd, CmdAbort);
    $display("ABORT %0d clocks after the first %s error response: %s",
             longint'(last_write_cycle) - error_cycle, MemErrorNames[target],
             draining ? "in the drain" : "after the post");
    $display("COVER abort while a %s error drains: %s", MemErrorNames[target],
             draining ? "hit" : "not hit");
    if (!draining) fail("the job had posted before the ABORT");

    // MEM for the running job, ABORTED for the queued one
    collect_status(2, bound);
    tb_mem_counts(reads_at_post, writes_at_post);
    tb_mem_inject(0, 0, 0, 0, 0, 0, 0, 0, 0);
    if (tb_mem_idle() == 0) fail("memory transfers outstanding after both status words");
    word = statuses.pop_front();
    check_job(ids[0], word, StatusMemCode, 1'b0);
    word = statuses.pop_front();
    check_job(ids[1], word, StatusAbortedCode, 1'b0);
    reg_read(RegMemErrInfo, info);
    if (info[31] != 1'b1 || info[4] != MemErrorWrite[target] ||
        int'(info[2:0]) != MemErrorClient[target])
      fail($sformatf(
           "MEMERR_INFO 0x%08h, expected valid, write %0d, client %0d",
           info,
           MemErrorWrite[target],
           MemErrorClient[target]
           ));
    expect_no_transfers_since(reads_at_post, writes_at_post, 200, "the status words");
    for (int j = 0; j < 2; j++) begin
      if (tb_job_check_writes(ids[j], 0) != 0)
        fail($sformatf("job %0d changed bytes around its planes", ids[j]));
    end
    finish_batch(0);
    reg_write(RegMemErrInfo, 32'h8000_0000);
  end

  // the next job renders the model's image
  memory_random(1'b0);
  run_one(-1, 1, clean_id);
endtask

// ABORT IN THE FIRST CLOCKS OF A JOB
// SUBMIT to an idle block, then ABORT 0 to 7 clocks after its response, both with AW and W
// together, so that the earliest aborts meet the job before its first memory access. Every
// job posts ABORTED within the stop limits and leaves nothing in flight, and a job that never
// started has accessed no memory.
task automatic test_abort_start(input int seed);
  int clean_id;
  int early = 0;
  int unstarted = 0;
  reg_write(RegIrqEnable, IrqJobDone);
  memory_random(1'b0);
  load_scene("smoke", seed, 0);
  for (int gap = 0; gap < 8; gap++) begin
    int id;
    longint submit_cycle;
    longint reads_before;
    longint writes_before;
    longint reads_at_abort;
    longint writes_at_abort;
    longint reads_at_post;
    longint writes_at_post;
    longint stop_edge;
    bit started;
    logic [1:0] resp;
    status_t word;
    tb_batch_begin();
    reg_write(RegJobTag, 'h6A0 + gap);
    tb_mem_counts(reads_before, writes_before);
    axil_write_raw(AxilAddrW'(RegCmd), CmdSubmit, 4'hF, 0, resp);
    submit_cycle = longint'(last_write_cycle);
    if (resp != RespOkay) fail($sformatf("SUBMIT: response %0d", resp));
    id = tb_job_submitted();
    repeat (gap) @(negedge clk);
    stop_watch_start();
    axil_write_raw(AxilAddrW'(RegCmd), CmdAbort, 4'hF, 0, resp);
    stop_edge = axil_bvalid_edge;
    tb_mem_counts(reads_at_abort, writes_at_abort);
    if (resp != RespOkay) fail($sformatf("ABORT: response %0d", resp));
    if (reads_at_abort == reads_before && writes_at_abort == writes_before) early++;
    $display("ABORT accepted %0d clocks after the SUBMIT, %0d read bursts before its response",
             longint'(last_write_cycle) - submit_cycle, reads_at_abort - reads_before);

    collect_status(1, tb_job_cycle_bound(id, 8));
    tb_mem_counts(reads_at_post, writes_at_post);
    if (tb_mem_idle() == 0) fail("memory transfers outstanding after the ABORTED status word");
    check_stop($sformatf("abort %0d clocks after the SUBMIT response", gap), stop_edge);
    word = statuses.pop_front();
    check_job(id, word, StatusAbortedCode, 1'b0);
    stopped_job_started(id, reads_at_post - reads_before, writes_at_post - writes_before, started);
    check_stopped_keys(id, word, started);
    if (!started) unstarted++;
    expect_no_transfers_since(reads_at_post, writes_at_post, 100, "the status word");
    expect_reg(RegState, 32'hFFF, 0, "STATE after the aborted job");
    if (tb_job_check_writes(id, 0) != 0) fail("the aborted job changed bytes around its planes");
    finish_batch(0);
  end
  $display("COVER abort before the job's first memory access: %s (%0d of 8)",
           early > 0 ? "hit" : "not hit", early);
  $display("COVER abort of a job taken from the queue before it started: %s (%0d of 8)",
           unstarted > 0 ? "hit" : "not hit", unstarted);
  reg_write(RegJobTag, 'h6AF);
  run_one(-1, 1, clean_id);
endtask

// ABORT WHILE A POPPED JOB LOADS
// SUBMIT to an idle block with AW and W together and BREADY high, then the ABORT with AW and
// W together, first presented delay clocks after the edge of the SUBMIT's response (0 presents
// it at that edge). The sweep puts one ABORT on each clock from the response on, across the
// clocks in which the job pops from the queue and loads. Each aborted job is followed by one
// that must render the model's image.
localparam int AbortLoadDelays = 13;

// Edges of the pair: SUBMIT accepted, SUBMIT response, ABORT accepted, ABORT response
task automatic submit_then_abort(input int delay, output longint edges[4],
                                 output logic [1:0] responses[2]);
  bit aw_done = 1'b0;
  bit w_done = 1'b0;
  bit aborting = 1'b0;
  bit raised = 1'b0;
  bit done = 1'b0;
  longint raise_edge = -1;
  int waited = 0;
  @(negedge clk);
  axil_awaddr  = AxilAddrW'(RegCmd);
  axil_wdata   = CmdSubmit;
  axil_wstrb   = 4'hF;
  axil_awvalid = 1'b1;
  axil_wvalid  = 1'b1;
  axil_bready  = 1'b1;
  forever begin
    bit aw_fire;
    bit w_fire;
    bit b_fire;
    sample_point();

    // response of the SUBMIT, and the ABORT raised for its edge
    b_fire = axil_bvalid && axil_bready;
    if (b_fire && !aborting) begin
      edges[1] = longint'(cycle);
      responses[0] = axil_bresp;
      raise_edge = longint'(cycle) + delay;
      aborting = 1'b1;
      aw_done = 1'b0;
      w_done = 1'b0;
    end else if (b_fire) begin
      edges[3] = longint'(cycle);
      responses[1] = axil_bresp;
      done = 1'b1;
    end
    if (aborting && !raised && longint'(cycle) == raise_edge) begin
      axil_wdata = CmdAbort;
      axil_awvalid = 1'b1;
      axil_wvalid = 1'b1;
      raised = 1'b1;
    end

    // address and data handshakes, sampled once the readies have seen a raise
    #1;
    aw_fire = axil_awvalid && axil_awready;
    w_fire  = axil_wvalid && axil_wready;
    if (aw_fire) aw_done = 1'b1;
    if (w_fire) w_done = 1'b1;
    if ((aw_fire || w_fire) && aw_done && w_done) begin
      if (aborting) edges[2] = longint'(cycle);
      else edges[0] = longint'(cycle);
    end
    @(negedge clk);
    if (aw_fire) axil_awvalid = 1'b0;
    if (w_fire) axil_wvalid = 1'b0;
    if (done) break;
    if (++waited > 4000) $fatal(1, "SUBMIT and ABORT pair with delay %0d did not complete", delay);
  end
  axil_bready = 1'b0;
endtask

task automatic test_abort_load(input int seed);
  int early = 0;
  int unstarted = 0;
  reg_write(RegIrqEnable, IrqJobDone);
  memory_random(1'b0);
  load_scene("smoke", seed, 0);
  for (int delay = 0; delay < AbortLoadDelays; delay++) begin
    int id;
    int clean_id;
    longint edges[4];
    longint reads_before;
    longint writes_before;
    longint reads_at_abort;
    longint writes_at_abort;
    longint reads_at_post;
    longint writes_at_post;
    longint stop_edge;
    logic [1:0] responses[2];
    bit started;
    status_t word;
    tb_batch_begin();
    reg_write(RegJobTag, 'h6C0 + delay);
    tb_mem_counts(reads_before, writes_before);
    stop_watch_start();
    submit_then_abort(delay, edges, responses);
    stop_edge = axil_bvalid_edge;
    tb_mem_counts(reads_at_abort, writes_at_abort);
    id = tb_job_submitted();
    if (responses[0] != RespOkay) fail($sformatf("SUBMIT: response %0d", responses[0]));
    if (responses[1] != RespOkay) fail($sformatf("ABORT: response %0d", responses[1]));
    if (reads_at_abort == reads_before && writes_at_abort == writes_before) early++;
    $display(
        "ABORT delay %0d: SUBMIT accepted at edge %0d, response %0d; ABORT accepted %0d clocks after the SUBMIT, %0d after its response; %0d read bursts before the ABORT response",
        delay, edges[0], edges[1], edges[2] - edges[0], edges[2] - edges[1],
        reads_at_abort - reads_before);

    // ABORTED, the requests stopped and drained, no write to the planes
    collect_status(1, tb_job_cycle_bound(id, 8));
    tb_mem_counts(reads_at_post, writes_at_post);
    if (tb_mem_idle() == 0) fail("memory transfers outstanding after the ABORTED status word");
    check_stop($sformatf("abort at delay %0d", delay), stop_edge);
    word = statuses.pop_front();
    check_job(id, word, StatusAbortedCode, 1'b0);
    stopped_job_started(id, reads_at_post - reads_before, writes_at_post - writes_before, started);
    check_stopped_keys(id, word, started);
    if (!started) unstarted++;
    expect_no_transfers_since(reads_at_post, writes_at_post, 100, "the status word");
    expect_reg(RegState, 32'hFFF, 0, "STATE after the aborted job");
    if (tb_job_check_writes(id, 0) != 0) fail("the aborted job changed bytes around its planes");
    finish_batch(0);

    // the next job renders the model's image
    reg_write(RegJobTag, 'h6D0 + delay);
    run_one(-1, 1, clean_id);
  end
  $display("COVER abort before the job's first memory access: %s (%0d of %0d)",
           early > 0 ? "hit" : "not hit", early, AbortLoadDelays);
  $display("COVER abort of a job taken from the queue before it started: %s (%0d of %0d)",
           unstarted > 0 ? "hit" : "not hit", unstarted, AbortLoadDelays);
endtask

// ONE AXI4-LITE DIRECTION WHILE THE OTHER'S RESPONSE WAITS
// First a write of JOB_TAG whose B response the host holds with BREADY low for
// DirectionHoldClocks clocks, while reads go on. Then a read whose R response the host holds
// with RREADY low as long, while writes of BG_R go on. At least one transfer of the other
// direction must complete while the held response waits, every read must return the value
// written before it, and the ready rule is armed throughout.
localparam int DirectionHoldClocks = 200;

longint reads_in_hold = 0;
longint writes_in_hold = 0;

always @(posedge clk) begin : direction_counts
  if (rst_n && axil_bvalid && !axil_bready && axil_rvalid && axil_rready) reads_in_hold += 1;
  if (rst_n && axil_rvalid && !axil_rready && axil_bvalid && axil_bready) writes_in_hold += 1;
end

// A write with AW and W together whose response waits hold clocks after BVALID
task automatic write_held(input int offset, input logic [31:0] data, input int hold,
                          output logic [1:0] resp);
  bit aw_done = 1'b0;
  bit w_done = 1'b0;
  int waited = 0;
  @(negedge clk);
  axil_awaddr  = AxilAddrW'(offset);
  axil_wdata   = data;
  axil_wstrb   = 4'hF;
  axil_awvalid = 1'b1;
  axil_wvalid  = 1'b1;
  axil_bready  = 1'b0;
  while (!(aw_done && w_done)) begin
    sample_point();
    if (axil_awvalid && axil_awready) aw_done = 1'b1;
    if (axil_wvalid && axil_wready) w_done = 1'b1;
    @(negedge clk);
    if (aw_done) axil_awvalid = 1'b0;
    if (w_done) axil_wvalid = 1'b0;
    if (++waited > 2000) $fatal(1, "AXI-Lite write to 0x%03h not accepted", offset);
  end
  while (!axil_bvalid) begin
    @(negedge clk);
    if (++waited > 4000) $fatal(1, "AXI-Lite write to 0x%03h got no response", offset);
  end
  repeat (hold) @(negedge clk);
  axil_bready = 1'b1;
  sample_point();
  if (!axil_bvalid) fail($sformatf("BVALID of the write to 0x%03h dropped while held", offset));
  resp = axil_bresp;
  @(negedge clk);
  axil_bready = 1'b0;
  tb_reg_write(offset, int'(data), 'hF);
endtask

// A read whose response waits hold clocks after RVALID
task automatic read_held(input int offset, input int hold, output logic [31:0] data,
                         output logic [1:0] resp);
  int waited = 0;
  bit ar_fire = 1'b0;
  @(negedge clk);
  axil_araddr  = AxilAddrW'(offset);
  axil_arvalid = 1'b1;
  axil_rready  = 1'b0;
  while (!ar_fire) begin
    sample_point();
    ar_fire = axil_arready;
    @(negedge clk);
    if (ar_fire) axil_arvalid = 1'b0;
    if (++waited > 2000) $fatal(1, "AXI-Lite read of 0x%03h not accepted", offset);
  end
  while (!axil_rvalid) begin
    @(negedge clk);
    if (++waited > 4000) $fatal(1, "AXI-Lite read of 0x%03h got no response", offset);
  end
  repeat (hold) @(negedge clk);
  axil_rready = 1'b1;
  sample_point();
  if (!axil_rvalid) fail($sformatf("RVALID of the read of 0x%03h dropped while held", offset));
  data = axil_rdata;
  resp = axil_rresp;
  @(negedge clk);
  axil_rready = 1'b0;
endtask

task automatic test_axil_directions(input int seed);
  logic [31:0] tag = 32'h0000_5A5A;
  logic [31:0] background = '0;
  logic [31:0] data;
  logic [1:0] resp;
  bit held_done;
  int reads_done = 0;
  int writes_done = 0;
  int id;
  logic [31:0] scene_background;
  load_scene("smoke", seed, 0);
  scene_background = tb_reg_shadow('h118);
  ready_rule_on = 1'b1;

  // reads while a write response waits
  held_done = 1'b0;
  reads_in_hold = 0;
  fork
    begin
      write_held(RegJobTag, tag, DirectionHoldClocks, resp);
      if (resp != RespOkay) fail($sformatf("held write of JOB_TAG: response %0d", resp));
      held_done = 1'b1;
    end
    begin
      // the first read waits for the held write to be accepted
      while (!axil_bvalid) @(negedge clk);
      while (!held_done) begin
        case (reads_done % 3)
          0: expect_reg(RegId, '1, 32'h4447_5352, "ID while a write response waits");
          1: expect_reg(RegJobTag, '1, tag, "JOB_TAG while its write response waits");
          default: expect_reg(RegState, 32'hFFF, 0, "STATE while a write response waits");
        endcase
        reads_done++;
      end
    end
  join
  $display("DIRECTIONS %0d reads completed, %0d of them while the write response waited",
           reads_done, reads_in_hold);
  $display("COVER read completed while a write response waits: %s",
           reads_in_hold > 0 ? "hit" : "not hit");
  if (reads_in_hold == 0) fail("no read completed while the write response waited");

  // writes while a read response waits
  held_done = 1'b0;
  writes_in_hold = 0;
  fork
    begin
      read_held(RegJobTag, DirectionHoldClocks, data, resp);
      if (resp != RespOkay) fail($sformatf("held read of JOB_TAG: response %0d", resp));
      if (data != tag) fail($sformatf("held read of JOB_TAG: 0x%08h, expected 0x%08h", data, tag));
      held_done = 1'b1;
    end
    begin
      while (!axil_rvalid) @(negedge clk);
      while (!held_done) begin
        background = $urandom;
        reg_write('h118, background);
        writes_done++;
      end
    end
  join
  $display("DIRECTIONS %0d writes completed, %0d of them while the read response waited",
           writes_done, writes_in_hold);
  $display("COVER write completed while a read response waits: %s",
           writes_in_hold > 0 ? "hit" : "not hit");
  if (writes_in_hold == 0) fail("no write completed while the read response waited");
  expect_reg('h118, '1, background, "BG_R after the writes under a held read response");

  // a job staged around the held responses renders the model's image
  reg_write(RegIrqEnable, IrqJobDone);
  reg_write(RegJobTag, 'h6E0);
  reg_write('h118, scene_background);
  run_one(-1, 1, id);
endtask
