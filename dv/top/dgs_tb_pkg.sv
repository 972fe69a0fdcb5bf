package dgs_tb_pkg;

  // RESPONSES
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // REGISTERS
  localparam int RegId = 'h000;
  localparam int RegCmd = 'h008;
  localparam int RegState = 'h00C;
  localparam int RegIrqStatus = 'h010;
  localparam int RegIrqEnable = 'h014;
  localparam int RegErrSticky = 'h018;
  localparam int RegStatHead = 'h01C;
  localparam int RegStatKeys = 'h020;
  localparam int RegStatPop = 'h024;
  localparam int RegMemErrInfo = 'h028;
  localparam int RegMemErrAddrLo = 'h02C;
  localparam int RegMemErrAddrHi = 'h030;
  localparam int RegPerf = 'h040;
  localparam int RegJobTag = 'h100;
  localparam int RegJobCfg = 'h104;
  localparam int RegDilation = 'h128;
  localparam int RegSpillSize = 'h15C;
  localparam int RegViewBase = 'h200;
  localparam int RegViewStep = 'h80;
  localparam int PlaneBaseOffsets[3] = '{'h48, 'h54, 'h60};

  localparam logic [31:0] CmdSubmit = 32'h1;
  localparam logic [31:0] CmdAbort = 32'h2;
  localparam logic [31:0] IrqJobDone = 32'h1;
  localparam logic [31:0] IrqSubmitRefused = 32'h2;

  // PERFORMANCE COUNTERS, index from RegPerf in words
  localparam int PerfCount = 13;
  localparam int PerfCycles = 0;
  localparam int PerfPass1 = 1;
  localparam int PerfProjected = 2;
  localparam int PerfCulled = 3;
  localparam int PerfNonfinite = 4;
  localparam int PerfKeys = 5;
  localparam int PerfBands = 6;
  localparam int PerfWork = 7;
  localparam int PerfAccept = 8;
  localparam int PerfPairs = 9;
  localparam int PerfTerminated = 10;
  localparam int PerfGather = 11;
  localparam int PerfTiles = 12;

  // STATUS CODES
  localparam int StatusOkCode = 0;
  localparam int StatusParamCode = 1;
  localparam int StatusMemCode = 2;
  localparam int StatusKeybufCode = 3;
  localparam int StatusSpillCode = 4;
  localparam int StatusAbortedCode = 6;

  // STOP POINT OF A MEM ERROR AFTER ITS RESPONSE, AND THE HANDSHAKES OF A STOPPED JOB IN AND
  // AFTER THE CLOCK OF ITS STOP POINT
  localparam int MemStopClocks = 4;
  localparam int StopArLimit = 7;
  localparam int StopAwLimit = 6;

  // REGISTER PROBES
  localparam int RoProbe[5] = '{'h000, 'h004, 'h00C, 'h040, 'h070};
  localparam int UnmappedProbe[9] = '{
      'h03C,
      'h074,
      'h0FC,
      'h1A0,
      'h26C,
      'h27C,
      'h2EC,
      'h300,
      'hFFC
  };
  localparam int ParamVariants = 14;

  // MEMORY ERROR TARGETS
  // Region codes of tb_job_region: 0 scene, 1 records of view 0, 2 key buffer,
  // 3 color plane of view 0, 4 records of view 1, 5 spill area
  localparam int MemErrorTargets = 7;
  localparam int RegionSpill = 5;
  localparam string MemErrorNames[MemErrorTargets] = '{
      "fetch",
      "binner",
      "binner",
      "sorter",
      "splat fetch",
      "tile writer",
      "binner"
  };
  localparam int MemErrorRegion[MemErrorTargets] = '{0, 1, 4, 2, 1, 3, 2};
  localparam bit MemErrorWrite[MemErrorTargets] = '{0, 1, 0, 0, 0, 1, 1};
  localparam bit MemErrorTriggered[MemErrorTargets] = '{0, 0, 0, 0, 1, 0, 0};
  localparam int MemErrorClient[MemErrorTargets] = '{0, 1, 1, 2, 3, 4, 1};

  // ACCESS TYPES
  typedef enum int {
    AccessNone,
    AccessRo,
    AccessWo,
    AccessRw,
    AccessW1c,
    AccessMemErr
  } access_e;

  function automatic access_e reg_access(input int offset);
    if (offset inside {'h000, 'h004, 'h00C, 'h01C, 'h020, 'h02C, 'h030}) return AccessRo;
    if (offset >= 'h040 && offset <= 'h070) return AccessRo;
    if (offset inside {'h008, 'h024}) return AccessWo;
    if (offset inside {'h010, 'h018}) return AccessW1c;
    if (offset == 'h028) return AccessMemErr;
    if (offset inside {'h014, 'h034, 'h038}) return AccessRw;
    if (offset >= 'h100 && offset <= 'h19C) return AccessRw;
    if (offset >= 'h200 && offset <= 'h268) return AccessRw;
    if (offset >= 'h280 && offset <= 'h2E8) return AccessRw;
    return AccessNone;
  endfunction

  function automatic logic [31:0] reg_reset(input int offset, input int lanes,
                                            input int sort_entries, input int sh_degree_max);
    case (offset)
      'h000:   return 32'h4447_5352;
      'h004:   return (32'(sh_degree_max) << 28) | (32'(sort_entries) << 12) | 32'(lanes);
      'h034:   return 32'h0001_4244;
      'h038:   return 32'h0004_1241;
      'h104:   return 32'h0000_0132;
      'h128:   return 32'h3E99_999A;
      'h12C:   return 32'h4040_0000;
      'h130:   return 32'h3F7D_70A4;
      'h134:   return 32'h3B80_8081;
      'h138:   return 32'h38D1_B717;
      'h13C:   return 32'h3E4C_CCCD;
      'h140:   return 32'h4380_0000;
      'h144:   return 32'h00C0_0400;
      default: return 32'h0;
    endcase
  endfunction

  // MEMORY MODEL
  import "DPI-C" function void tb_mem_config(
    input int seed,
    input int read_min,
    input int read_max,
    input int write_min,
    input int write_max,
    input int aw_stall_pct,
    input int w_stall_pct,
    input int ar_stall_pct,
    input int r_gap_pct,
    input int b_gap_pct,
    input int reorder,
    input int interleave
  );
  import "DPI-C" function void tb_mem_inject(
    input int enable,
    input longint lo,
    input longint hi,
    input int on_read,
    input int on_write,
    input int resp,
    input int triggered,
    input longint trigger_lo,
    input longint trigger_hi
  );
  import "DPI-C" function void tb_mem_injection_result(
    output longint first_addr,
    output int first_write,
    output int taken
  );
  import "DPI-C" function void tb_mem_step(
    input bit reset,
    input bit aw_valid,
    input int aw_id,
    input longint aw_addr,
    input int aw_len,
    input int aw_size,
    input int aw_burst,
    input bit w_valid,
    input bit [511:0] w_data,
    input longint w_strb,
    input bit w_last,
    input bit b_ready,
    input bit ar_valid,
    input int ar_id,
    input longint ar_addr,
    input int ar_len,
    input int ar_size,
    input int ar_burst,
    input bit r_ready,
    output bit aw_ready,
    output bit w_ready,
    output bit ar_ready,
    output bit b_valid,
    output int b_id,
    output int b_resp,
    output bit r_valid,
    output int r_id,
    output bit [511:0] r_data,
    output int r_resp,
    output bit r_last
  );
  import "DPI-C" function void tb_mem_stall_runs(input int run);
  import "DPI-C" function void tb_mem_clear_stats();
  import "DPI-C" function void tb_mem_in_flight(
    output int reads,
    output int writes
  );
  import "DPI-C" function int tb_mem_errors();
  import "DPI-C" function void tb_mem_error_log_clear();
  import "DPI-C" function int tb_mem_error_log_size();
  import "DPI-C" function void tb_mem_error_log(
    input int index,
    output longint addr,
    output int write
  );
  import "DPI-C" function int tb_mem_idle();
  import "DPI-C" function void tb_mem_counts(
    output longint read_bursts,
    output longint write_bursts
  );
  import "DPI-C" function void tb_mem_report();

  // SCENE, REGISTERS AND JOBS
  import "DPI-C" function void tb_set_build(
    input int lanes,
    input int sort_entries,
    input int sh_degree_max
  );
  import "DPI-C" function int tb_scene_open(
    input string name,
    input int seed,
    input int variant
  );
  import "DPI-C" function int tb_scene_reg_count();
  import "DPI-C" function void tb_scene_reg(
    input  int index,
    output int offset,
    output int value
  );
  import "DPI-C" function longint tb_scene_span();
  import "DPI-C" function void tb_reg_reset();
  import "DPI-C" function void tb_reg_write(
    input int offset,
    input int data,
    input int strb
  );
  import "DPI-C" function int tb_reg_shadow(input int offset);
  import "DPI-C" function void tb_batch_begin();
  import "DPI-C" function int tb_job_submitted();
  import "DPI-C" function int tb_job_model_status(input int id);
  import "DPI-C" function int tb_job_tag(input int id);
  import "DPI-C" function longint tb_job_cycle_bound(
    input int id,
    input int slowdown
  );
  import "DPI-C" function void tb_job_expected_perf(
    input int id,
    output longint projected,
    output longint culled,
    output longint nonfinite,
    output longint tiles,
    output longint keys_min
  );
  import "DPI-C" function void tb_job_model_counts(
    input int id,
    output longint pairs_model,
    output longint max_list,
    output longint terminated
  );
  import "DPI-C" function int tb_job_check_output(input int id);
  import "DPI-C" function int tb_job_check_tiles(input int id);
  import "DPI-C" function int tb_job_tile_list(
    input int id,
    input int view,
    input int tile,
    output longint length,
    output longint taken
  );
  import "DPI-C" function real tb_job_within(
    input int id,
    input int kind
  );
  import "DPI-C" function int tb_job_max_diff(
    input int id,
    input int kind
  );
  import "DPI-C" function int tb_job_check_writes(
    input int id,
    input int exactly_once
  );
  import "DPI-C" function int tb_batch_stray_writes(input int no_plane_mask);
  import "DPI-C" function void tb_batch_progress();
  import "DPI-C" function void tb_batch_accuracy();
  import "DPI-C" function int tb_job_dump(
    input int id,
    input string path
  );
  import "DPI-C" function int tb_job_compare_raw(
    input int id_a,
    input int id_b
  );
  import "DPI-C" function void tb_job_spill(
    input int id,
    output longint need_min,
    output longint need_max,
    output longint list_bound,
    output int undecided,
    output longint written
  );
  import "DPI-C" function void tb_staged_spill_need(
    output longint need_min,
    output longint need_max
  );
  import "DPI-C" function void tb_job_region(
    input int id,
    input int which,
    output longint lo,
    output longint hi
  );
  import "DPI-C" function int tb_job_plane(
    input int id,
    input int index,
    output longint lo,
    output longint hi
  );

endpackage
