// Control unit testbench: register access, queue, status FIFO, abort, errors and reset.
`timescale 1ns / 1ps

module tb_ctrl;
  import dgs_pkg::*;

  localparam int unsigned Lanes = 256;
  localparam int unsigned SortEntries = 4096;
  localparam int unsigned ShDegreeMax = 3;
  localparam int unsigned Watchdog = 200000;

  // REGISTER OFFSETS, typed in from the register header
  localparam logic [11:0] AId = 12'h000;
  localparam logic [11:0] ABuild = 12'h004;
  localparam logic [11:0] ACmd = 12'h008;
  localparam logic [11:0] AState = 12'h00C;
  localparam logic [11:0] AIrqStatus = 12'h010;
  localparam logic [11:0] AIrqEnable = 12'h014;
  localparam logic [11:0] AErrSticky = 12'h018;
  localparam logic [11:0] AStatHead = 12'h01C;
  localparam logic [11:0] AStatKeys = 12'h020;
  localparam logic [11:0] AStatPop = 12'h024;
  localparam logic [11:0] AMemerrInfo = 12'h028;
  localparam logic [11:0] AMemerrLo = 12'h02C;
  localparam logic [11:0] AMemerrHi = 12'h030;
  localparam logic [11:0] ARdWeight = 12'h034;
  localparam logic [11:0] AWrWeight = 12'h038;
  localparam logic [11:0] APerfCycles = 12'h040;
  localparam logic [11:0] APerfKeys = 12'h054;
  localparam logic [11:0] APerfTiles = 12'h070;
  localparam logic [11:0] ATag = 12'h100;
  localparam logic [11:0] ACfg = 12'h104;
  localparam logic [11:0] ASceneLo = 12'h108;
  localparam logic [11:0] ASceneHi = 12'h10C;
  localparam logic [11:0] AGauss = 12'h110;
  localparam logic [11:0] AViewport = 12'h114;
  localparam logic [11:0] ADilation = 12'h128;
  localparam logic [11:0] ATiling = 12'h144;
  localparam logic [11:0] AKeybufLo = 12'h148;
  localparam logic [11:0] AKeybufSize = 12'h150;
  localparam logic [11:0] ASpillLo = 12'h154;
  localparam logic [11:0] ASpillSize = 12'h15C;
  localparam logic [11:0] AView0 = 12'h200;
  localparam logic [11:0] AView1 = 12'h280;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog: no end after %0d cycles", Watchdog);
  end

  // DUT
  logic awvalid = 1'b0, awready, wvalid = 1'b0, wready, bvalid, bready = 1'b0;
  logic arvalid = 1'b0, arready, rvalid, rready = 1'b0;
  logic [11:0] awaddr = '0, araddr = '0;
  logic [31:0] wdata = '0, rdata;
  logic [3:0] wstrb = '0;
  logic [1:0] bresp, rresp;
  logic irq;
  job_t job;
  logic job_start, job_flush;
  logic [NumUnits-1:0] unit_idle = '1;
  logic force_busy = 1'b0;
  logic job_done = 1'b0;
  logic err_keybuf = 1'b0, err_internal = 1'b0, err_spill = 1'b0;
  logic mem_err = 1'b0, mem_err_write = 1'b0;
  client_e mem_err_client = ClientFetch;
  addr_t   mem_err_addr = '0;
  logic [NumClients-1:0][WeightW-1:0] rd_weight, wr_weight;
  logic [12:0] perf_event = '0;  // one per counter, in register order; bit 5 unused (keys)
  logic [ 3:0] perf_keys = '0;

  dgs_ctrl #(
      .Lanes      (Lanes),
      .SortEntries(SortEntries),
      .ShDegreeMax(ShDegreeMax)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awprot_i (3'b000),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_bresp_o  (bresp),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_araddr_i (araddr),
      .s_axil_arprot_i (3'b000),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .irq_o           (irq),
      .job_o           (job),
      .job_start_o     (job_start),
      .job_flush_o     (job_flush),
      .unit_idle_i     (force_busy ? '0 : unit_idle),
      .job_done_i      (job_done),
      .err_keybuf_i    (err_keybuf),
      .err_internal_i  (err_internal),
      .err_spill_i     (err_spill),
      .mem_err_i       (mem_err),
      .mem_err_client_i(mem_err_client),
      .mem_err_write_i (mem_err_write),
      .mem_err_addr_i  (mem_err_addr),
      .rd_weight_o     (rd_weight),
      .wr_weight_o     (wr_weight),
      .perf_proj_i     (perf_event[2]),
      .perf_cull_i     (perf_event[3]),
      .perf_nonfinite_i(perf_event[4]),
      .perf_pass1_i    (perf_event[1]),
      .perf_keys_i     (perf_keys),
      .perf_band_i     (perf_event[6]),
      .perf_work_i     (perf_event[7]),
      .perf_accept_i   (perf_event[8]),
      .perf_pair_i     (perf_event[9]),
      .perf_term_i     (perf_event[10]),
      .perf_gather_i   (perf_event[11]),
      .perf_tile_i     (perf_event[12])
  );

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  task automatic expect_eq(string what, logic [31:0] got, logic [31:0] want);
    if (got !== want) fail($sformatf("%s: got %h, expected %h", what, got, want));
  endtask

  // AXI4-LITE MANAGER, order 0 sends AW and W together, 1 AW first, 2 W first
  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp, input int order = 0);
    logic aw_left, w_left;
    aw_left = 1'b1;
    w_left  = 1'b1;
    @(negedge clk);
    if (order != 2) begin
      awvalid = 1'b1;
      awaddr  = addr;
    end
    if (order != 1) begin
      wvalid = 1'b1;
      wdata  = data;
      wstrb  = strb;
    end
    while (aw_left || w_left) begin
      logic aw_took, w_took;
      @(posedge clk);
      aw_took = awvalid && awready;
      w_took  = wvalid && wready;
      @(negedge clk);
      if (aw_took) begin
        awvalid = 1'b0;
        aw_left = 1'b0;
      end
      if (w_took) begin
        wvalid = 1'b0;
        w_left = 1'b0;
      end
      if (order == 1 && !aw_left && w_left && !wvalid) begin
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
      end
      if (order == 2 && !w_left && aw_left && !awvalid) begin
        awvalid = 1'b1;
        awaddr  = addr;
      end
    end
    repeat ($urandom % 3) @(negedge clk);
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    repeat ($urandom % 3) @(negedge clk);
    rready = 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data, logic [1:0] want = Okay);
    logic [1:0] resp;
    write(addr, data, 4'hf, resp, $urandom % 3);
    if (resp !== want) fail($sformatf("write %h: response %0d, expected %0d", addr, resp, want));
  endtask

  task automatic rd_check(logic [11:0] addr, logic [31:0] want, logic [1:0] want_resp = Okay);
    logic [31:0] data;
    logic [ 1:0] resp;
    read(addr, data, resp);
    if (resp !== want_resp) fail($sformatf("read %h: response %0d", addr, resp));
    expect_eq($sformatf("read %h", addr), data, want);
  endtask

  // UNITS: busy for job_cycles after a start, idle a few cycles after a flush
  int unsigned job_cycles = 50;
  int unsigned busy_left = 0;
  int unsigned flush_left = 0;
  int unsigned starts = 0;
  logic hold_units = 1'b0;
  job_t last_job;
  job_t started_jobs[$];

  // The units are reset with the control unit
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_left = 0;
      unit_idle <= '1;
      job_done  <= 1'b0;
    end else if (job_start) begin
      starts++;
      last_job = job;
      started_jobs.push_back(job);
      busy_left = job_cycles;
      unit_idle <= '0;
      job_done  <= 1'b0;
      flush_left = 3 + ($urandom % 5);
    end else if (job_flush) begin
      if (flush_left > 0) begin
        flush_left--;
      end else begin
        unit_idle <= '1;
      end
    end else if (busy_left > 0 && !hold_units) begin
      busy_left--;
      if (busy_left == 0) begin
        job_done  <= 1'b1;
        unit_idle <= '1;
      end
    end
  end

  // Random event pulses while the units are busy, counted here as well
  int unsigned keys_sum = 0;
  int unsigned event_sum[13];

  always @(negedge clk) begin
    if (job_start) begin
      keys_sum = 0;
      for (int p = 0; p < 13; p++) event_sum[p] = 0;
    end
    perf_keys = (!unit_idle[0]) ? 4'(($urandom % 9)) : 4'd0;
    keys_sum += perf_keys;
    for (int p = 1; p < 13; p++) begin
      perf_event[p] = !unit_idle[0] && (p != 5) && (($urandom % 4) != 0);
      event_sum[p] += perf_event[p];
    end
  end

  // JOB SETUP
  task automatic stage_valid_job(logic [15:0] tag);
    wr(ATag, {16'h0, tag});
    wr(ACfg, 32'h0000_0132);
    wr(ASceneLo, 32'h0001_0000);
    wr(ASceneHi, 32'h0000_0001);
    wr(AGauss, 32'd20000);
    wr(AViewport, {5'd0, 11'd256, 5'd0, 11'd256});
    wr(AKeybufLo, 32'h0010_0000);
    wr(AKeybufSize, 32'h0010_0000);
    wr(ASpillLo, 32'h0020_0000);
    wr(ASpillSize, 32'h0001_0000);
    for (int v = 0; v < 2; v++) begin
      logic [11:0] base;
      base = v ? AView1 : AView0;
      wr(base + 12'h40, 32'h0100_0000 + v * 32'h0010_0000);  // rec2d
      wr(base + 12'h48, 32'h0200_0000 + v * 32'h0010_0000);  // color
      wr(base + 12'h50, 32'd1024);  // stride
    end
  endtask

  task automatic wait_posts(int unsigned words);
    logic [31:0] state;
    logic [1:0] resp;
    int unsigned guard;
    guard = 0;
    do begin
      read(AState, state, resp);
      guard++;
      if (guard > 2000) begin
        fail("status words did not arrive");
        return;
      end
    end while (state[11:8] < words);
  endtask

  task automatic pop_check(logic [15:0] tag, logic [3:0] code);
    logic [31:0] head;
    logic [ 1:0] resp;
    read(AStatHead, head, resp);
    expect_eq($sformatf("status of tag %h", tag), head, {1'b1, 11'd0, code, tag});
    wr(AStatPop, 32'h1);
  endtask

  // A write that lets the units report idle in the clock it takes effect
  task automatic release_in_write(logic [11:0] addr, logic [31:0] data);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = 4'hf;
    do @(posedge clk); while (!(awready && wready));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    force_busy = 1'b0;
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    @(negedge clk);
    bready = 1'b0;
  endtask

  // FAILED TRANSFERS, one clock each as the memory port reports them
  task automatic fail_transfer(client_e client, logic write, addr_t addr);
    @(negedge clk);
    mem_err = 1'b1;
    mem_err_client = client;
    mem_err_write = write;
    mem_err_addr = addr;
    @(negedge clk);
    mem_err = 1'b0;
  endtask

  // A clear of MEMERR_INFO bit 31 in the clock of a failed transfer
  task automatic clear_in_failure(client_e client, logic write, addr_t addr);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = AMemerrInfo;
    wvalid  = 1'b1;
    wdata   = 32'h8000_0000;
    wstrb   = 4'hf;
    do @(posedge clk); while (!(awready && wready));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    mem_err = 1'b1;
    mem_err_client = client;
    mem_err_write = write;
    mem_err_addr = addr;
    @(posedge clk);
    if (!(u_dut.u_regs.wr_valid_i && (u_dut.u_regs.wr_addr_i == AMemerrInfo)))
      fail("the clear did not take effect in the clock of the failure");
    @(negedge clk);
    mem_err = 1'b0;
    bready  = 1'b1;
    do @(posedge clk); while (!bvalid);
    @(negedge clk);
    bready = 1'b0;
  endtask

  // SAME-CYCLE WRITE AND READ
  task automatic same_cycle(logic [11:0] addr, logic [31:0] old_value, logic [31:0] new_value);
    logic [31:0] data;
    logic [ 1:0] resp;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = 1'b1;
    wdata   = new_value;
    wstrb   = 4'hf;
    arvalid = 1'b1;
    araddr  = addr;
    @(posedge clk);
    if (!(awready && wready && arready)) fail("write and read not accepted together");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    do @(posedge clk); while (!rvalid);
    expect_eq("read beside a write", rdata, old_value);
    @(negedge clk);
    bready = 1'b0;
    rready = 1'b0;
    rd_check(addr, new_value);
  endtask

  // SCENARIOS
  logic [31:0] value;
  logic [1:0] resp;
  int unsigned target;

  initial begin
    repeat (4) @(negedge clk);
    if (awready || wready || arready) fail("ready high in reset");
    rst_n = 1'b1;

    // Reset values and identity
    rd_check(AId, 32'h4447_5352);
    rd_check(ABuild, {2'b00, 2'(ShDegreeMax), 16'(SortEntries), 3'b000, 9'(Lanes)});
    rd_check(ACfg, 32'h0000_0132);
    rd_check(ADilation, 32'h3E99_999A);
    rd_check(12'h12C, 32'h4040_0000);
    rd_check(12'h130, 32'h3F7D_70A4);
    rd_check(12'h134, 32'h3B80_8081);
    rd_check(12'h138, 32'h38D1_B717);
    rd_check(12'h13C, 32'h3E4C_CCCD);
    rd_check(12'h140, 32'h4380_0000);
    rd_check(ATiling, 32'h00C0_0400);
    rd_check(ARdWeight, 32'h0001_4244);
    rd_check(AWrWeight, 32'h0004_1241);
    rd_check(AIrqEnable, 32'h0);
    rd_check(AState, 32'h0);
    rd_check(AStatHead, 32'h0);
    if (rd_weight !== {4'd1, 4'd4, 4'd2, 4'd4, 4'd4}) fail("read weights at reset");
    if (wr_weight !== {4'd4, 4'd1, 4'd2, 4'd4, 4'd1}) fail("write weights at reset");

    // Access rules
    rd_check(ACmd, 32'h0);
    rd_check(AStatPop, 32'h0);
    rd_check(12'h03C, 32'h0, SlvErr);
    rd_check(12'h074, 32'h0, SlvErr);
    rd_check(12'h0FC, 32'h0, SlvErr);
    rd_check(12'h1A0, 32'h0, SlvErr);
    rd_check(12'h26C, 32'h0, SlvErr);
    rd_check(12'h27C, 32'h0, SlvErr);
    rd_check(12'h2EC, 32'h0, SlvErr);
    rd_check(12'h300, 32'h0, SlvErr);
    rd_check(12'hFFC, 32'h0, SlvErr);
    wr(12'h26C, 32'h1234_5678, SlvErr);
    wr(12'h300, 32'h1234_5678, SlvErr);
    wr(AId, 32'h0, SlvErr);
    wr(AState, 32'hffff_ffff, SlvErr);
    wr(APerfCycles, 32'h5, SlvErr);
    wr(AMemerrLo, 32'h5, SlvErr);
    rd_check(AId, 32'h4447_5352);
    rd_check(12'h268, 32'h0);
    wr(12'h268, 32'hcafe_f00d);
    rd_check(12'h268 + 2, 32'hcafe_f00d);  // bits 1:0 of the address are ignored
    wr(12'h2E8, 32'h0bad_cafe);
    rd_check(12'h2E8, 32'h0bad_cafe);

    // WSTRB on a read-write register
    write(ADilation, 32'h1122_3344, 4'b0101, resp);
    expect_eq("strobe response", resp, Okay);
    rd_check(ADilation, 32'h3E22_9944);
    write(ARdWeight, 32'h000f_0000, 4'b0100, resp);
    rd_check(ARdWeight, 32'h000f_4244);
    if (rd_weight[4] !== 4'hf) fail("weight register not forwarded");
    wr(ARdWeight, 32'h0001_4244);
    wr(ADilation, 32'h3E99_999A);

    // Same-cycle write and read of one register
    same_cycle(12'h1A0 - 4, 32'h0, 32'h4242_4242);
    same_cycle(AIrqEnable, 32'h0, 32'h3);
    wr(AIrqEnable, 32'h0);

    // A valid job runs, the parameters reach the units and the status word is posted
    stage_valid_job(16'h0001);
    wr(ACmd, 32'h1);
    wait_posts(1);
    if (starts != 1) fail("valid job did not start");
    if (last_job.tag != 16'h0001 || last_job.gauss_count != 20'd20000 ||
        last_job.width != 11'd256 || last_job.view_count != 2'd2 ||
        last_job.scene_base != 40'h01_0001_0000 || last_job.view[1].color_base != 40'h0210_0000 ||
        last_job.view[0].color_stride != 32'd1024 || last_job.sh_degree != 2'd3 ||
        last_job.strip_height != 8'd4 || last_job.run_ahead != 9'd192 ||
        last_job.k_sigma != 32'h4040_0000)
      fail("job fields do not match the staging registers");
    read(AStatKeys, value, resp);
    expect_eq("keys of job 1", value, keys_sum);
    for (int p = 1; p < 13; p++) begin
      read(APerfCycles + 12'(4 * p), value, resp);
      expect_eq($sformatf("counter at %h", APerfCycles + 12'(4 * p)), value,
                (p == 5) ? keys_sum : event_sum[p]);
    end
    read(APerfCycles, value, resp);
    if (value < job_cycles || value > job_cycles + 4) fail($sformatf("cycle counter %0d", value));
    read(AIrqStatus, value, resp);
    expect_eq("job-done interrupt cause", value, 32'h1);
    if (irq) fail("interrupt raised while disabled");
    wr(AIrqEnable, 32'h1);
    @(negedge clk);
    if (!irq) fail("interrupt not raised");
    pop_check(16'h0001, StatusOk);
    write(AIrqStatus, 32'h1, 4'b0000, resp);
    rd_check(AIrqStatus, 32'h1);  // no strobe, no clear
    wr(AIrqStatus, 32'h1);
    rd_check(AIrqStatus, 32'h0);
    @(negedge clk);
    if (irq) fail("interrupt not cleared");

    // A post in the clock of an IRQ_STATUS clear leaves the bit set
    wr(AIrqStatus, 32'h3);
    wr(ATag, 32'h0002);
    target = starts + 1;
    wr(ACmd, 32'h1);
    wait (starts == target);
    force_busy = 1'b1;
    @(negedge clk);
    wait (job_done);
    repeat (3) @(negedge clk);
    rd_check(AIrqStatus, 32'h0);
    release_in_write(AIrqStatus, 32'h1);
    rd_check(AIrqStatus, 32'h1);
    pop_check(16'h0002, StatusOk);
    wr(AIrqStatus, 32'h1);

    // Parameter errors post PARAM and start nothing
    begin
      typedef struct {
        logic [11:0] addr;
        logic [31:0] bad;
        logic [31:0] good;
      } case_t;
      case_t cases[$];
      cases.push_back('{ACfg, 32'h0000_0130, 32'h0000_0132});  // no views
      cases.push_back('{ACfg, 32'h0000_0133, 32'h0000_0132});  // three views
      cases.push_back('{ACfg, 32'h0000_0126, 32'h0000_0132});  // FP32 with SH 2
      cases.push_back('{AViewport, 32'h0100_0000, 32'h0100_0100});  // width 0
      cases.push_back('{AViewport, 32'h0100_05A1, 32'h0100_0100});  // width 1441
      cases.push_back('{AViewport, 32'h05A1_0100, 32'h0100_0100});  // height 1441
      cases.push_back('{AGauss, 32'd0, 32'd20000});
      cases.push_back('{AGauss, 32'd524289, 32'd20000});
      cases.push_back('{AGauss, 32'h0010_0001, 32'd20000});
      cases.push_back('{ASceneLo, 32'h0001_0020, 32'h0001_0000});
      cases.push_back('{AKeybufLo, 32'h0010_0080, 32'h0010_0000});
      cases.push_back('{AKeybufSize, 32'h0010_0100, 32'h0010_0000});
      cases.push_back('{AKeybufSize, 32'h0, 32'h0010_0000});
      cases.push_back('{ASpillSize, 32'h0001_0020, 32'h0001_0000});
      cases.push_back('{ASpillLo, 32'h0020_0010, 32'h0020_0000});
      cases.push_back('{ATiling, 32'h00C0_0000, 32'h00C0_0400});  // strip height 0
      cases.push_back('{AView1 + 12'h40, 32'h0110_0200, 32'h0110_0000});  // rec2d of view 1
      cases.push_back('{AView0 + 12'h50, 32'd960, 32'd1024});  // stride below a tile row
      cases.push_back('{AView0 + 12'h50, 32'd1056, 32'd1024});  // stride not 64-aligned
      cases.push_back('{AView0 + 12'h48, 32'h0200_0020, 32'h0200_0000});  // color base
      cases.push_back('{ACfg, 32'h0000_013A, 32'h0000_0132});  // FP16 out, stride 1024 < 2048
      cases.push_back('{ADilation, 32'h3A7F_FFFF, 32'h3E99_999A});  // just below 2^-10
      cases.push_back('{ADilation, 32'h0000_0000, 32'h3E99_999A});  // +0
      cases.push_back('{ADilation, 32'h8000_0000, 32'h3E99_999A});  // -0
      cases.push_back('{ADilation, 32'h0040_0000, 32'h3E99_999A});  // subnormal
      cases.push_back('{ADilation, 32'hBA80_0000, 32'h3E99_999A});  // -2^-10
      cases.push_back('{ADilation, 32'hBE99_999A, 32'h3E99_999A});  // -0.3
      cases.push_back('{ADilation, 32'h7F80_0000, 32'h3E99_999A});  // +infinity
      cases.push_back('{ADilation, 32'hFF80_0000, 32'h3E99_999A});  // -infinity
      cases.push_back('{ADilation, 32'h7FC0_0000, 32'h3E99_999A});  // quiet NaN
      cases.push_back('{ADilation, 32'h7F80_0001, 32'h3E99_999A});  // signalling NaN
      cases.push_back('{ADilation, 32'hFFC0_0000, 32'h3E99_999A});  // negative NaN
      foreach (cases[i]) begin
        int unsigned starts_before;
        starts_before = starts;
        wr(ATag, 32'h100 + i);
        wr(cases[i].addr, cases[i].bad);
        wr(ACmd, 32'h1);
        wr(cases[i].addr, cases[i].good);
        wait_posts(1);
        pop_check(16'h100 + i, StatusParam);
        if (starts != starts_before) fail($sformatf("invalid job %0d started", i));
      end
      // a single view leaves view 1 unchecked, and FP16 output with a wide stride passes
      wr(AView1 + 12'h40, 32'h0110_0200);
      wr(ACfg, 32'h0000_0131);
      wr(ATag, 32'h200);
      wr(ACmd, 32'h1);
      wait_posts(1);
      pop_check(16'h200, StatusOk);
      wr(AView1 + 12'h40, 32'h0110_0000);
      wr(ACfg, 32'h0000_013A);
      wr(AView0 + 12'h50, 32'd2048);
      wr(AView1 + 12'h50, 32'd2048);
      wr(ATag, 32'h201);
      wr(ACmd, 32'h1);
      wait_posts(1);
      pop_check(16'h201, StatusOk);
      wr(ACfg, 32'h0000_0132);
      // the dilation bound itself and the largest finite value pass
      wr(ADilation, 32'h3A80_0000);
      wr(ATag, 32'h202);
      wr(ACmd, 32'h1);
      wait_posts(1);
      pop_check(16'h202, StatusOk);
      if (last_job.dilation != 32'h3A80_0000) fail("dilation at the bound did not reach the units");
      wr(ADilation, 32'h7F7F_FFFF);
      wr(ATag, 32'h203);
      wr(ACmd, 32'h1);
      wait_posts(1);
      pop_check(16'h203, StatusOk);
      wr(ADilation, 32'h3E99_999A);
    end

    // Queue of eight behind a running job, a refused submit, then ABORT of all nine
    wr(AIrqStatus, 32'h3);
    hold_units = 1'b1;
    for (int j = 0; j < 9; j++) begin
      wr(ATag, 32'h300 + j);
      wr(ACmd, 32'h1);
    end
    rd_check(AState, {20'd0, 4'd0, 4'd8, 3'd0, 1'b1});
    rd_check(AErrSticky, 32'h0);
    wr(ATag, 32'h3ff);
    wr(ACmd, 32'h1);
    rd_check(AState, {20'd0, 4'd0, 4'd8, 3'd0, 1'b1});
    rd_check(AErrSticky, 32'h1);
    rd_check(AIrqStatus, 32'h2);
    wr(AErrSticky, 32'h1);
    rd_check(AErrSticky, 32'h0);
    wr(ACmd, 32'h3);  // ABORT wins over SUBMIT in one write
    hold_units = 1'b0;
    wait_posts(9);
    rd_check(AState, {20'd0, 4'd9, 4'd0, 3'd0, 1'b0});
    wr(ATag, 32'h3fe);
    wr(ACmd, 32'h1);  // nine unread words leave no room
    rd_check(AErrSticky, 32'h1);
    rd_check(AState, {20'd0, 4'd9, 4'd0, 3'd0, 1'b0});
    for (int j = 0; j < 9; j++) pop_check(16'h300 + j, StatusAborted);
    if (starts != 7) fail($sformatf("%0d starts, expected 7", starts));
    wr(AErrSticky, 32'h1);
    wr(AIrqStatus, 32'h3);
    wr(ACmd, 32'h2);  // nothing to abort
    rd_check(AState, 32'h0);
    rd_check(AStatHead, 32'h0);
    rd_check(AStatKeys, 32'h0);
    wr(AStatPop, 32'h1);  // empty FIFO
    rd_check(AState, 32'h0);

    // ABORT in the cycle the head leaves the queue: the head is aborted, the rest cancelled
    force_busy = 1'b1;
    wr(ATag, 32'h380);
    wr(ACmd, 32'h1);
    wr(ATag, 32'h381);
    wr(ACmd, 32'h1);
    rd_check(AState, {20'd0, 4'd0, 4'd2, 3'd0, 1'b0});
    release_in_write(ACmd, 32'h2);
    wr(ATag, 32'h382);
    wr(ACmd, 32'h1);
    wait_posts(3);
    pop_check(16'h380, StatusAborted);
    pop_check(16'h381, StatusAborted);
    pop_check(16'h382, StatusOk);

    // A submit after ABORT is queued and runs
    hold_units = 1'b1;
    wr(ATag, 32'h400);
    wr(ACmd, 32'h1);
    wr(ATag, 32'h401);
    wr(ACmd, 32'h1);
    wr(ACmd, 32'h2);
    wr(ATag, 32'h402);
    wr(ACmd, 32'h1);
    hold_units = 1'b0;
    wait_posts(3);
    pop_check(16'h400, StatusAborted);
    pop_check(16'h401, StatusAborted);
    pop_check(16'h402, StatusOk);

    // Jobs that wait in the queue reach the units intact, with fields in every beat of the entry
    hold_units = 1'b1;
    wr(ATag, 32'h440);
    wr(ACmd, 32'h1);
    for (int j = 0; j < 4; j++) begin
      wr(ATag, 32'h441 + j);
      wr(ADilation, 32'h3E99_999A + j);
      wr(AView0 + 12'h50, 32'd2048 + 64 * j);
      wr(AView1 + 12'h48, 32'h0300_0000 + j * 32'h0001_0000);
      wr(ACmd, 32'h1);
    end
    started_jobs.delete();
    hold_units = 1'b0;
    wait_posts(5);
    for (int j = 0; j < 5; j++) pop_check(16'h440 + j, StatusOk);
    if (started_jobs.size() != 4) fail($sformatf("%0d queued jobs started", started_jobs.size()));
    for (int j = 0; j < 4 && j < started_jobs.size(); j++) begin
      if (started_jobs[j].tag != 16'h441 + j || started_jobs[j].dilation != 32'h3E99_999A + j ||
          started_jobs[j].view[0].color_stride != 32'd2048 + 64 * j ||
          started_jobs[j].view[1].color_base != 40'h0300_0000 + j * 40'h0001_0000 ||
          started_jobs[j].gauss_count != 20'd20000 || started_jobs[j].k_sigma != 32'h4040_0000)
        fail($sformatf("queued job %0d does not match its staging registers", j));
    end
    wr(ADilation, 32'h3E99_999A);
    wr(AView0 + 12'h50, 32'd1024);
    wr(AView1 + 12'h48, 32'h0210_0000);

    // Unit errors, the first one of a job sets the code
    job_cycles = 400;
    wr(ATag, 32'h500);
    wr(ACmd, 32'h1);
    repeat (40) @(negedge clk);
    err_spill = 1'b1;
    @(negedge clk);
    err_spill  = 1'b0;
    err_keybuf = 1'b1;
    @(negedge clk);
    err_keybuf = 1'b0;
    if (!job_flush) fail("no flush after an error");
    wait_posts(1);
    if (job_flush) fail("flush held after the post");
    pop_check(16'h500, StatusSpill);

    // A memory error ends the job with MEM and is captured
    wr(ATag, 32'h501);
    wr(ACmd, 32'h1);
    repeat (40) @(negedge clk);
    fail_transfer(ClientSorter, 1'b1, 40'hA5_1234_5680);
    wait_posts(1);
    pop_check(16'h501, StatusMem);
    rd_check(AMemerrInfo, 32'h8000_0012);
    rd_check(AMemerrLo, 32'h1234_5680);
    rd_check(AMemerrHi, 32'h0000_00A5);

    // No capture while valid is set, and the status word does not depend on it
    wr(ATag, 32'h502);
    wr(ACmd, 32'h1);
    repeat (20) @(negedge clk);
    fail_transfer(ClientFetch, 1'b0, 40'h00_0000_0040);
    wait_posts(1);
    pop_check(16'h502, StatusMem);
    rd_check(AMemerrInfo, 32'h8000_0012);
    rd_check(AMemerrLo, 32'h1234_5680);
    wr(AMemerrInfo, 32'h8000_0000);
    rd_check(AMemerrInfo, 32'h0000_0012);
    rd_check(AMemerrLo, 32'h1234_5680);
    wr(ATag, 32'h503);
    wr(ACmd, 32'h1);
    wait_posts(1);
    pop_check(16'h503, StatusOk);
    rd_check(AMemerrInfo, 32'h0000_0012);

    // Within one job: capture, clear, a second capture, none while set, then a clear in the
    // clock of a failure, which is captured
    wr(ATag, 32'h505);
    target = starts + 1;
    wr(ACmd, 32'h1);
    wait (starts == target);
    force_busy = 1'b1;
    repeat (10) @(negedge clk);
    fail_transfer(ClientFetch, 1'b0, 40'h12_0000_0100);
    if (!job_flush) fail("no flush after a memory error");
    rd_check(AMemerrInfo, 32'h8000_0000);
    rd_check(AMemerrLo, 32'h0000_0100);
    rd_check(AMemerrHi, 32'h0000_0012);
    wr(AMemerrInfo, 32'h8000_0000);
    rd_check(AMemerrInfo, 32'h0000_0000);
    fail_transfer(ClientWriter, 1'b1, 40'h34_5678_9AC0);
    rd_check(AMemerrInfo, 32'h8000_0014);
    rd_check(AMemerrLo, 32'h5678_9AC0);
    rd_check(AMemerrHi, 32'h0000_0034);
    fail_transfer(ClientBinner, 1'b1, 40'h00_0000_1000);
    rd_check(AMemerrInfo, 32'h8000_0014);
    rd_check(AMemerrLo, 32'h5678_9AC0);
    clear_in_failure(ClientSorter, 1'b0, 40'h56_0000_2000);
    rd_check(AMemerrInfo, 32'h8000_0002);
    rd_check(AMemerrLo, 32'h0000_2000);
    rd_check(AMemerrHi, 32'h0000_0056);
    wr(AMemerrInfo, 32'h8000_0000);
    clear_in_failure(ClientSplat, 1'b0, 40'h78_0000_3020);
    rd_check(AMemerrInfo, 32'h8000_0003);
    rd_check(AMemerrLo, 32'h0000_3020);
    rd_check(AMemerrHi, 32'h0000_0078);
    force_busy = 1'b0;
    wait_posts(1);
    pop_check(16'h505, StatusMem);
    wr(AMemerrInfo, 32'h8000_0000);
    rd_check(AMemerrInfo, 32'h0000_0003);

    // ABORT of a running job with an error keeps the error
    wr(ATag, 32'h504);
    wr(ACmd, 32'h1);
    repeat (30) @(negedge clk);
    hold_units = 1'b1;
    err_spill  = 1'b1;
    @(negedge clk);
    err_spill = 1'b0;
    wr(ACmd, 32'h2);
    hold_units = 1'b0;
    wait_posts(1);
    pop_check(16'h504, StatusSpill);
    job_cycles = 50;

    // Reset with a job running, then an access in the first cycle after it
    wr(ATag, 32'h600);
    wr(ACmd, 32'h1);
    repeat (10) @(negedge clk);
    rst_n = 1'b0;
    #0.1;
    if (awready || wready || arready || job_flush) fail("ready or flush high in reset");
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    arvalid = 1'b1;
    araddr  = AState;
    @(posedge clk);
    while (!arready) @(posedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    do @(posedge clk); while (!rvalid);
    expect_eq("state after reset", rdata, 32'h0);
    @(negedge clk);
    rready = 1'b0;
    rd_check(ATag, 32'h0);
    rd_check(ACfg, 32'h0000_0132);

    if (errors == 0) begin
      $display("tb_ctrl: PASS in %0d cycles, %0d jobs started", cycle, starts);
    end else begin
      $fatal(1, "tb_ctrl: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
