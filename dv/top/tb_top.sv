`include "dgs_config.svh"

module tb_top;
  import dgs_pkg::*;
  import dgs_tb_pkg::*;

  localparam int unsigned Lanes = `DGS_LANES;
  localparam int unsigned SortEntries = `DGS_SORT_ENTRIES;
  localparam int unsigned ShDegreeMax = `DGS_SH_DEGREE_MAX;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  bit reset_seen;
  longint unsigned cycle;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
  end

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // AXI4-LITE
  logic                   axil_awvalid = 1'b0;
  logic                   axil_awready;
  logic [  AxilAddrW-1:0] axil_awaddr = '0;
  logic [            2:0] axil_awprot = '0;
  logic                   axil_wvalid = 1'b0;
  logic                   axil_wready;
  logic [  AxilDataW-1:0] axil_wdata = '0;
  logic [AxilDataW/8-1:0] axil_wstrb = '0;
  logic                   axil_bvalid;
  logic                   axil_bready = 1'b0;
  logic [            1:0] axil_bresp;
  logic                   axil_arvalid = 1'b0;
  logic                   axil_arready;
  logic [  AxilAddrW-1:0] axil_araddr = '0;
  logic [            2:0] axil_arprot = '0;
  logic                   axil_rvalid;
  logic                   axil_rready = 1'b0;
  logic [  AxilDataW-1:0] axil_rdata;
  logic [            1:0] axil_rresp;

  // AXI4
  logic                   axi_awvalid;
  logic                   axi_awready;
  logic [     AxiIdW-1:0] axi_awid;
  logic [      AddrW-1:0] axi_awaddr;
  logic [            7:0] axi_awlen;
  logic [            2:0] axi_awsize;
  logic [            1:0] axi_awburst;
  logic [            3:0] axi_awcache;
  logic [            2:0] axi_awprot;
  logic                   axi_wvalid;
  logic                   axi_wready;
  logic [   AxiDataW-1:0] axi_wdata;
  logic [   AxiStrbW-1:0] axi_wstrb;
  logic                   axi_wlast;
  logic                   axi_bvalid;
  logic                   axi_bready;
  logic [     AxiIdW-1:0] axi_bid;
  logic [            1:0] axi_bresp;
  logic                   axi_arvalid;
  logic                   axi_arready;
  logic [     AxiIdW-1:0] axi_arid;
  logic [      AddrW-1:0] axi_araddr;
  logic [            7:0] axi_arlen;
  logic [            2:0] axi_arsize;
  logic [            1:0] axi_arburst;
  logic [            3:0] axi_arcache;
  logic [            2:0] axi_arprot;
  logic                   axi_rvalid;
  logic                   axi_rready;
  logic [     AxiIdW-1:0] axi_rid;
  logic [   AxiDataW-1:0] axi_rdata;
  logic [            1:0] axi_rresp;
  logic                   axi_rlast;
  logic                   irq;

  // DESIGN
  dgs_top #(
      .Lanes      (Lanes),
      .SortEntries(SortEntries),
      .ShDegreeMax(ShDegreeMax)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(axil_awvalid),
      .s_axil_awready_o(axil_awready),
      .s_axil_awaddr_i (axil_awaddr),
      .s_axil_awprot_i (axil_awprot),
      .s_axil_wvalid_i (axil_wvalid),
      .s_axil_wready_o (axil_wready),
      .s_axil_wdata_i  (axil_wdata),
      .s_axil_wstrb_i  (axil_wstrb),
      .s_axil_bvalid_o (axil_bvalid),
      .s_axil_bready_i (axil_bready),
      .s_axil_bresp_o  (axil_bresp),
      .s_axil_arvalid_i(axil_arvalid),
      .s_axil_arready_o(axil_arready),
      .s_axil_araddr_i (axil_araddr),
      .s_axil_arprot_i (axil_arprot),
      .s_axil_rvalid_o (axil_rvalid),
      .s_axil_rready_i (axil_rready),
      .s_axil_rdata_o  (axil_rdata),
      .s_axil_rresp_o  (axil_rresp),
      .m_axi_awvalid_o (axi_awvalid),
      .m_axi_awready_i (axi_awready),
      .m_axi_awid_o    (axi_awid),
      .m_axi_awaddr_o  (axi_awaddr),
      .m_axi_awlen_o   (axi_awlen),
      .m_axi_awsize_o  (axi_awsize),
      .m_axi_awburst_o (axi_awburst),
      .m_axi_awcache_o (axi_awcache),
      .m_axi_awprot_o  (axi_awprot),
      .m_axi_wvalid_o  (axi_wvalid),
      .m_axi_wready_i  (axi_wready),
      .m_axi_wdata_o   (axi_wdata),
      .m_axi_wstrb_o   (axi_wstrb),
      .m_axi_wlast_o   (axi_wlast),
      .m_axi_bvalid_i  (axi_bvalid),
      .m_axi_bready_o  (axi_bready),
      .m_axi_bid_i     (axi_bid),
      .m_axi_bresp_i   (axi_bresp),
      .m_axi_arvalid_o (axi_arvalid),
      .m_axi_arready_i (axi_arready),
      .m_axi_arid_o    (axi_arid),
      .m_axi_araddr_o  (axi_araddr),
      .m_axi_arlen_o   (axi_arlen),
      .m_axi_arsize_o  (axi_arsize),
      .m_axi_arburst_o (axi_arburst),
      .m_axi_arcache_o (axi_arcache),
      .m_axi_arprot_o  (axi_arprot),
      .m_axi_rvalid_i  (axi_rvalid),
      .m_axi_rready_o  (axi_rready),
      .m_axi_rid_i     (axi_rid),
      .m_axi_rdata_i   (axi_rdata),
      .m_axi_rresp_i   (axi_rresp),
      .m_axi_rlast_i   (axi_rlast),
      .irq_o           (irq)
  );

  // MEMORY MODEL
  // The model returns int for narrow fields, so their upper bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  bit mem_aw_ready;
  bit mem_w_ready;
  bit mem_ar_ready;
  bit mem_b_valid;
  int mem_b_id;
  int mem_b_resp;
  bit mem_r_valid;
  int mem_r_id;
  bit [AxiDataW-1:0] mem_r_data;
  int mem_r_resp;
  bit mem_r_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // The model sees the values before the edge and its outputs change after it, like flops
  always @(posedge clk) begin : memory_step
    tb_mem_step(!rst_n, axi_awvalid, int'(axi_awid), longint'(axi_awaddr), int'(axi_awlen),
                int'(axi_awsize), int'(axi_awburst), axi_wvalid, axi_wdata, longint'(axi_wstrb),
                axi_wlast, axi_bready, axi_arvalid, int'(axi_arid), longint'(axi_araddr),
                int'(axi_arlen), int'(axi_arsize), int'(axi_arburst), axi_rready, mem_aw_ready,
                mem_w_ready, mem_ar_ready, mem_b_valid, mem_b_id, mem_b_resp, mem_r_valid, mem_r_id,
                mem_r_data, mem_r_resp, mem_r_last);
    axi_awready <= mem_aw_ready;
    axi_wready  <= mem_w_ready;
    axi_arready <= mem_ar_ready;
    axi_bvalid  <= mem_b_valid;
    axi_bid     <= AxiIdW'(mem_b_id);
    axi_bresp   <= 2'(mem_b_resp);
    axi_rvalid  <= mem_r_valid;
    axi_rid     <= AxiIdW'(mem_r_id);
    axi_rdata   <= mem_r_data;
    axi_rresp   <= 2'(mem_r_resp);
    axi_rlast   <= mem_r_last;
  end

  // ERRORS
  int errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // HANDSHAKE ASSERTIONS
  `define TB_HOLD(name, valid, ready, payload) \
  name: assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else fail($sformatf("%s: valid dropped or payload changed before ready", `"name`"));

  `TB_HOLD(hold_axi_aw, axi_awvalid, axi_awready, {axi_awid, axi_awaddr, axi_awlen, axi_awsize,
                                                   axi_awburst, axi_awcache, axi_awprot})
  `TB_HOLD(hold_axi_w, axi_wvalid, axi_wready, {axi_wdata, axi_wstrb, axi_wlast})
  `TB_HOLD(hold_axi_ar, axi_arvalid, axi_arready, {axi_arid, axi_araddr, axi_arlen, axi_arsize,
                                                   axi_arburst, axi_arcache, axi_arprot})
  `TB_HOLD(hold_axi_r, axi_rvalid, axi_rready, {axi_rid, axi_rdata, axi_rresp, axi_rlast})
  `TB_HOLD(hold_axi_b, axi_bvalid, axi_bready, {axi_bid, axi_bresp})
  `TB_HOLD(hold_axil_aw, axil_awvalid, axil_awready, {axil_awaddr, axil_awprot})
  `TB_HOLD(hold_axil_w, axil_wvalid, axil_wready, {axil_wdata, axil_wstrb})
  `TB_HOLD(hold_axil_b, axil_bvalid, axil_bready, axil_bresp)
  `TB_HOLD(hold_axil_ar, axil_arvalid, axil_arready, {axil_araddr, axil_arprot})
  `TB_HOLD(hold_axil_r, axil_rvalid, axil_rready, {axil_rdata, axil_rresp})

  // Request attributes fixed by the interface
  axi_aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid |-> axi_awburst == 2'b01 && axi_awcache == 4'b0011 && axi_awprot == 3'b000 &&
                      axi_awsize == 3'd6)
  else fail("AW burst, cache, prot or size differs from INCR, 0011, 000, 6");

  axi_ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> axi_arburst == 2'b01 && axi_arcache == 4'b0011 && axi_arprot == 3'b000 &&
                      (axi_arsize == 3'd6 || (axi_arsize == 3'd5 && axi_arlen == 8'd0)))
  else fail("AR burst, cache, prot or size differs from INCR, 0011, 000, 6 or narrow 5");

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        axi_awvalid,
        axi_wvalid,
        axi_arvalid,
        axi_bready,
        axi_rready,
        axil_awready,
        axil_wready,
        axil_arready,
        axil_bvalid,
        axil_rvalid,
        irq
      }
  ))
  else fail("control output unknown after reset");

  // RESET ASSERTIONS
  int unsigned since_reset;

  // A random start state can leave the internal reset low without an edge, so the flops take
  // it at the first clock edge; the check starts after that edge.
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 3) since_reset <= since_reset + 1;
  end

  reset_quiet :
  assert property (@(posedge clk) reset_seen && (!rst_n || since_reset < 2) |->
      !(axi_awvalid || axi_wvalid || axi_arvalid || axil_awready || axil_wready || axil_arready))
  else
    fail($sformatf(
         "in reset or the two cycles after: AWVALID %b WVALID %b ARVALID %b, lite AWREADY %b WREADY %b ARREADY %b",
         $sampled(
             axi_awvalid
         ),
         $sampled(
             axi_wvalid
         ),
         $sampled(
             axi_arvalid
         ),
         $sampled(
             axil_awready
         ),
         $sampled(
             axil_wready
         ),
         $sampled(
             axil_arready
         )
         ));

  // RUN STATE
  longint unsigned watch_bound = 0;
  longint unsigned watch_count;
  bit watch_on = 1'b0;
  longint unsigned last_write_cycle;
  longint unsigned last_read_cycle;

  always @(posedge clk) begin : watchdog
    if (watch_on) begin
      watch_count <= watch_count + 1;
      if (watch_count > watch_bound) begin
        tb_mem_report();
        tb_batch_progress();
        tb_batch_accuracy();
        $fatal(1, "WATCHDOG: jobs did not end within %0d cycles", watch_bound);
      end
    end else begin
      watch_count <= 0;
    end
  end

  // AXI4-LITE DRIVER
  // Signals change at the falling edge and are sampled shortly after it, so that a handshake
  // seen there takes place at the next rising edge.

  task automatic sample_point();
    #1;
  endtask

  // HOST READY
  // With host_hold_max above zero the host also holds BREADY or RREADY low for runs of up to
  // that many cycles, so that a response waits while the other direction goes on.
  int host_hold_max = 0;
  int b_hold = 0;
  int r_hold = 0;

  function automatic bit host_ready(ref int hold);
    if (host_hold_max == 0) return $urandom_range(0, 3) != 0;
    if (hold > 0) begin
      hold--;
      return 1'b0;
    end
    if ($urandom_range(0, 3) != 0) return 1'b1;
    hold = $urandom_range(0, host_hold_max);
    return 1'b0;
  endfunction

  // order: 0 AW and W together, 1 AW first, 2 W first, -1 random
  task automatic axil_write_raw(input logic [AxilAddrW-1:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, input int order, output logic [1:0] resp);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int gap = $urandom_range(0, 2);
    int waited = 0;
    if (order < 0) order = $urandom_range(0, 2);
    @(negedge clk);
    axil_awaddr  = addr;
    axil_wdata   = data;
    axil_wstrb   = strb;
    axil_awvalid = order != 2;
    axil_wvalid  = order != 1;
    while (!(aw_done && w_done)) begin
      bit aw_fire;
      bit w_fire;
      sample_point();
      aw_fire = axil_awvalid && axil_awready;
      w_fire  = axil_wvalid && axil_wready;
      @(negedge clk);
      if (aw_fire) begin
        aw_done = 1'b1;
        axil_awvalid = 1'b0;
      end
      if (w_fire) begin
        w_done = 1'b1;
        axil_wvalid = 1'b0;
      end
      if (aw_fire || w_fire) last_write_cycle = cycle;
      if (order == 1 && aw_done && !w_done && !axil_wvalid) begin
        if (gap == 0) axil_wvalid = 1'b1;
        else gap--;
      end
      if (order == 2 && w_done && !aw_done && !axil_awvalid) begin
        if (gap == 0) axil_awvalid = 1'b1;
        else gap--;
      end
      if (++waited > 2000) $fatal(1, "AXI-Lite write to 0x%03h not accepted", addr);
    end
    axil_bready = host_ready(b_hold);
    forever begin
      bit b_fire;
      sample_point();
      b_fire = axil_bvalid && axil_bready;
      if (b_fire) resp = axil_bresp;
      @(negedge clk);
      if (b_fire) break;
      axil_bready = host_ready(b_hold);
      if (++waited > 4000 + 2 * host_hold_max)
        $fatal(1, "AXI-Lite write to 0x%03h got no response", addr);
    end
    axil_bready = 1'b0;
    if (resp == RespOkay) tb_reg_write(int'(addr), int'(data), int'(strb));
  endtask

  task automatic axil_read_raw(input logic [AxilAddrW-1:0] addr, output logic [31:0] data,
                               output logic [1:0] resp);
    int waited = 0;
    bit ar_fire = 1'b0;
    @(negedge clk);
    axil_araddr  = addr;
    axil_arvalid = 1'b1;
    while (!ar_fire) begin
      sample_point();
      ar_fire = axil_arready;
      @(negedge clk);
      if (ar_fire) begin
        axil_arvalid = 1'b0;
        last_read_cycle = cycle;
      end
      if (++waited > 2000) $fatal(1, "AXI-Lite read of 0x%03h not accepted", addr);
    end
    axil_rready = host_ready(r_hold);
    forever begin
      bit r_fire;
      sample_point();
      r_fire = axil_rvalid && axil_rready;
      if (r_fire) begin
        data = axil_rdata;
        resp = axil_rresp;
      end
      @(negedge clk);
      if (r_fire) break;
      axil_rready = host_ready(r_hold);
      if (++waited > 4000 + 2 * host_hold_max)
        $fatal(1, "AXI-Lite read of 0x%03h got no response", addr);
    end
    axil_rready = 1'b0;
  endtask

  task automatic reg_write(input int offset, input logic [31:0] data);
    logic [1:0] resp;
    axil_write_raw(AxilAddrW'(offset), data, 4'hF, -1, resp);
    if (resp != RespOkay)
      fail($sformatf("write of 0x%08h to 0x%03h: response %0d", data, offset, resp));
  endtask

  task automatic reg_read(input int offset, output logic [31:0] data);
    logic [1:0] resp;
    axil_read_raw(AxilAddrW'(offset), data, resp);
    if (resp != RespOkay) fail($sformatf("read of 0x%03h: response %0d", offset, resp));
  endtask

  task automatic expect_reg(input int offset, input logic [31:0] mask, input logic [31:0] value,
                            input string what);
    logic [31:0] data;
    reg_read(offset, data);
    if ((data & mask) != (value & mask)) begin
      fail($sformatf(
           "%s: register 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)",
           what,
           offset,
           data,
           value,
           mask
           ));
    end
  endtask

  // RESET
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    #3;
    rst_n = 1'b0;
    axil_awvalid = 1'b0;
    axil_wvalid = 1'b0;
    axil_arvalid = 1'b0;
    axil_bready = 1'b0;
    axil_rready = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    tb_reg_reset();
  endtask

  // JOB FLOW
  typedef struct {
    int code;
    int tag;
    longint keys;
  } status_t;

  status_t statuses[$];
  longint perf[PerfCount];

  task automatic load_scene(input string name, input int seed, input int variant);
    int count;
    int offset;
    int value;
    if (tb_scene_open(name, seed, variant) != 0) $fatal(1, "scene %s is not in the model", name);
    count = tb_scene_reg_count();
    for (int i = 0; i < count; i++) begin
      tb_scene_reg(i, offset, value);
      reg_write(offset, value);
    end
  endtask

  // Moves every plane of both views by shift bytes, so that queued jobs keep their output apart
  task automatic move_planes(input longint shift);
    for (int v = 0; v < 2; v++) begin
      foreach (PlaneBaseOffsets[p]) begin
        int lo_offset = RegViewBase + RegViewStep * v + PlaneBaseOffsets[p];
        longint base = longint'(tb_reg_shadow(lo_offset)) & 64'hFFFF_FFFF;
        base |= (longint'(tb_reg_shadow(lo_offset + 4)) & 64'hFF) << 32;
        base += shift;
        reg_write(lo_offset, base[31:0]);
        reg_write(lo_offset + 4, {24'h0, base[39:32]});
      end
    end
  endtask

  task automatic submit(output int id);
    reg_write(RegCmd, CmdSubmit);
    $display("SUBMIT at cycle %0d (time %0t)", last_write_cycle, $time);
    id = tb_job_submitted();
  endtask

  task automatic wait_irq();
    @(negedge clk);
    while (!irq) @(negedge clk);
  endtask

  // Collects status words until count are held, under the cycle watchdog
  task automatic collect_status(input int count, input longint bound);
    logic [31:0] head;
    logic [31:0] keys;
    watch_bound = longint'(bound);
    watch_on = 1'b1;
    while (statuses.size() < count) begin
      wait_irq();
      reg_write(RegIrqStatus, IrqJobDone);
      forever begin
        status_t word;
        reg_read(RegStatHead, head);
        if (!head[31]) break;
        reg_read(RegStatKeys, keys);
        word.code = int'(head[19:16]);
        word.tag  = int'(head[15:0]);
        word.keys = longint'(keys);
        statuses.push_back(word);
        reg_write(RegStatPop, 1);
      end
    end
    watch_on = 1'b0;
  endtask

  task automatic read_perf();
    logic [31:0] value;
    for (int i = 0; i < PerfCount; i++) begin
      reg_read(RegPerf + 4 * i, value);
      perf[i] = longint'(value);
    end
  endtask

  // Status, tag, keys and output of one finished job; expect_code -1 takes the model's status
  task automatic check_job(input int id, input status_t word, input int expect_code,
                           input bit check_perf);
    int model_code = tb_job_model_status(id);
    int code = expect_code < 0 ? model_code : expect_code;
    longint projected;
    longint culled;
    longint nonfinite;
    longint tiles;
    longint keys_min;
    tb_job_expected_perf(id, projected, culled, nonfinite, tiles, keys_min);
    $display("STATUS job %0d tag 0x%04h: code %0d (expected %0d), keys %0d (model at least %0d)",
             id, word.tag, word.code, code, word.keys, keys_min);
    if (word.code != code)
      fail($sformatf("job %0d: status %0d, expected %0d", id, word.code, code));
    if (word.tag != tb_job_tag(id)) begin
      fail($sformatf("job %0d: tag 0x%04h, expected 0x%04h", id, word.tag, tb_job_tag(id)));
    end
    check_spill(id);
    if (code == StatusOkCode && word.code == StatusOkCode) begin
      if (word.keys < keys_min)
        fail($sformatf("job %0d: %0d keys, model needs %0d", id, word.keys, keys_min));
      if (tb_job_check_output(id) != 0)
        fail($sformatf("job %0d: output differs from the model", id));
      if (tb_job_check_writes(id, 1) != 0) fail($sformatf("job %0d: plane writes wrong", id));
      if (check_perf) begin
        read_perf();
        if (perf[PerfProjected] != projected)
          fail($sformatf(
               "job %0d: PERF_PROJECTED %0d, model %0d", id, perf[PerfProjected], projected));
        if (perf[PerfCulled] != culled)
          fail($sformatf("job %0d: PERF_CULLED %0d, model %0d", id, perf[PerfCulled], culled));
        if (perf[PerfNonfinite] != nonfinite)
          fail($sformatf(
               "job %0d: PERF_NONFINITE %0d, model %0d", id, perf[PerfNonfinite], nonfinite));
        if (perf[PerfTiles] != tiles)
          fail($sformatf("job %0d: PERF_TILES %0d, model %0d", id, perf[PerfTiles], tiles));
        if (perf[PerfKeys] != word.keys)
          fail($sformatf("job %0d: PERF_KEYS %0d, STAT_KEYS %0d", id, perf[PerfKeys], word.keys));
        $display(
            "PERF job %0d: cycles %0d pass1 %0d projected %0d culled %0d keys %0d bands %0d work %0d accept %0d pairs %0d terminated %0d gather %0d tiles %0d",
            id, perf[PerfCycles], perf[PerfPass1], perf[PerfProjected], perf[PerfCulled],
            perf[PerfKeys], perf[PerfBands], perf[PerfWork], perf[PerfAccept], perf[PerfPairs],
            perf[PerfTerminated], perf[PerfGather], perf[PerfTiles]);
      end
    end else if (code == StatusParamCode || code == StatusKeybufCode) begin
      if (tb_job_check_writes(id, 0) != 0) fail($sformatf("job %0d: guard bytes changed", id));
    end
  endtask

  task automatic finish_batch(input int no_plane_mask);
    int stray = tb_batch_stray_writes(no_plane_mask);
    if (stray != 0) fail($sformatf("%0d bytes written outside planes and scratch", stray));
  endtask

  // One job of the loaded scene, start to end
  task automatic run_one(input int expect_code, input int slowdown, output int id);
    status_t word;
    string dump_path;
    logic [31:0] state;
    tb_batch_begin();
    submit(id);
    reg_read(RegState, state);
    $display("STATE after submit 0x%03h", state[11:0]);
    collect_status(1, tb_job_cycle_bound(id, slowdown));
    word = statuses.pop_front();
    check_job(id, word, expect_code, 1'b1);
    finish_batch(0);
    if ($value$plusargs("DUMP=%s", dump_path)) begin
      if (tb_job_dump(id, dump_path) != 0) fail("output dump failed");
    end
  endtask

  // MEMORY SETTINGS
  int mem_seed;

  task automatic memory_plain(input int latency);
    tb_mem_config(mem_seed, latency, latency, 20, 20, 0, 0, 0, 0, 0, 0, 0);
  endtask

  task automatic memory_random(input bit heavy);
    if (heavy) tb_mem_config(mem_seed + 1, 1, 400, 1, 300, 40, 40, 40, 40, 40, 1, 0);
    else tb_mem_config(mem_seed, 30, 250, 10, 120, 10, 10, 10, 10, 10, 1, 0);
  endtask

  // MEMORY REQUESTS AFTER A STOP
  // Edges are numbered by the value of cycle that a block sees at the rising edge. The stop
  // point of an ABORT is the first edge at which BVALID of the CMD write is sampled high, and a
  // handshake at that edge is in the clock of the stop point. A request is new at the first edge
  // at which its valid is high while no earlier request of its channel waits for ready. From
  // stop_from on, every new request and every handshake is logged with its edge.
  localparam longint NoEdge = -64'sd1_000_000_000;
  longint axil_bvalid_edge = 0;
  longint stop_from = -1;
  longint stop_ar_new[$];
  longint stop_aw_new[$];
  longint stop_ar_fire[$];
  longint stop_aw_fire[$];
  longint stop_ar_addr[$];
  longint stop_aw_addr[$];
  longint error_edge = NoEdge;  // first error response since stop_from
  bit ar_waiting = 1'b0;
  bit aw_waiting = 1'b0;
  bit b_waiting = 1'b0;

  always @(posedge clk) begin : request_edges
    if (!rst_n) begin
      ar_waiting <= 1'b0;
      aw_waiting <= 1'b0;
      b_waiting  <= 1'b0;
    end else begin
      if (axil_bvalid && !b_waiting) axil_bvalid_edge = longint'(cycle);
      if (stop_from >= 0 && longint'(cycle) >= stop_from) begin
        if (error_edge == NoEdge && ((axi_rvalid && axi_rready && axi_rresp[1]) ||
                                     (axi_bvalid && axi_bready && axi_bresp[1])))
          error_edge = longint'(cycle);
        if (axi_arvalid && !ar_waiting) stop_ar_new.push_back(longint'(cycle));
        if (axi_awvalid && !aw_waiting) stop_aw_new.push_back(longint'(cycle));
        if (axi_arvalid && axi_arready) begin
          stop_ar_fire.push_back(longint'(cycle));
          stop_ar_addr.push_back(longint'(axi_araddr));
        end
        if (axi_awvalid && axi_awready) begin
          stop_aw_fire.push_back(longint'(cycle));
          stop_aw_addr.push_back(longint'(axi_awaddr));
        end
      end
      ar_waiting <= axi_arvalid && !axi_arready;
      aw_waiting <= axi_awvalid && !axi_awready;
      b_waiting  <= axil_bvalid && !axil_bready;
    end
  end

  function automatic void stop_watch_start();
    stop_from = longint'(cycle);
    stop_ar_new.delete();
    stop_aw_new.delete();
    stop_ar_fire.delete();
    stop_aw_fire.delete();
    stop_ar_addr.delete();
    stop_aw_addr.delete();
    error_edge = NoEdge;
  endfunction

  // Entries of an edge log at or after first, and the last entry as clocks after first
  function automatic int edges_from(input longint log[$], input longint first, output longint last);
    int count = 0;
    last = NoEdge;
    foreach (log[k]) begin
      if (log[k] >= first) count++;
      last = log[k] - first;
    end
    return count;
  endfunction

  function automatic string edge_text(input longint offset);
    if (offset == NoEdge) return "none";
    return $sformatf("%0d", offset);
  endfunction

  // No read or write issued after a post: the transfer counts at the post are still the counts
  // the given number of clocks later
  task automatic expect_no_transfers_since(input longint reads_at_post,
                                           input longint writes_at_post, input int clocks,
                                           input string post);
    longint reads_later;
    longint writes_later;
    repeat (clocks) @(negedge clk);
    tb_mem_counts(reads_later, writes_later);
    if (reads_later != reads_at_post || writes_later != writes_at_post)
      fail($sformatf(
           "%0d reads and %0d writes issued after %s",
           reads_later - reads_at_post,
           writes_later - writes_at_post,
           post
           ));
  endtask

  // Handshakes of a stopped job in and after the clock of its stop point, against the limits
  // of the memory port and the units that may still hold a request
  task automatic check_stop(input string what, input longint stop_edge);
    longint last[4];
    int count[4];
    count[0]  = edges_from(stop_ar_fire, stop_edge, last[0]);
    count[1]  = edges_from(stop_aw_fire, stop_edge, last[1]);
    count[2]  = edges_from(stop_ar_new, stop_edge, last[2]);
    count[3]  = edges_from(stop_aw_new, stop_edge, last[3]);
    stop_from = -1;
    $display(
        "STOP %s: from the stop point %0d AR and %0d AW handshakes (at most %0d and %0d), %0d new AR and %0d new AW; last AR handshake %s, AW %s, new AR %s, new AW %s clocks after it",
        what, count[0], count[1], StopArLimit, StopAwLimit, count[2], count[3], edge_text(last[0]),
        edge_text(last[1]), edge_text(last[2]), edge_text(last[3]));
    foreach (stop_ar_fire[k]) begin
      if (stop_ar_fire[k] >= stop_edge)
        $display(
            "STOP AR handshake at 0x%010h, %0d clocks after the stop point",
            stop_ar_addr[k],
            stop_ar_fire[k] - stop_edge
        );
    end
    foreach (stop_aw_fire[k]) begin
      if (stop_aw_fire[k] >= stop_edge)
        $display(
            "STOP AW handshake at 0x%010h, %0d clocks after the stop point",
            stop_aw_addr[k],
            stop_aw_fire[k] - stop_edge
        );
    end
    if (count[0] > StopArLimit || count[1] > StopAwLimit)
      fail($sformatf(
           "%s: %0d AR and %0d AW handshakes from the stop point, limits %0d and %0d",
           what,
           count[0],
           count[1],
           StopArLimit,
           StopAwLimit
           ));
  endtask

  // WHETHER A STOPPED JOB STARTED
  // A job that never started leaves every counter as the last job that ran left it, and must
  // not have accessed memory. perf holds the counters of the last job read.
  task automatic stopped_job_started(input int id, input longint reads, input longint writes,
                                     output bit started);
    longint previous[PerfCount] = perf;
    read_perf();
    started = perf != previous;
    $display("START job %0d %s: PERF_CYCLES %0d, %0d read and %0d write bursts", id,
             started ? "started" : "never started", perf[PerfCycles], reads, writes);
    if (!started && (reads != 0 || writes != 0))
      fail($sformatf(
           "job %0d never started and made %0d read and %0d write bursts", id, reads, writes));
  endtask

  // STAT_KEYS OF A STOPPED JOB
  // A job that started holds the keys emitted before its stop in STAT_KEYS and PERF_KEYS, which
  // is read here before any later job starts. A job that never started has STAT_KEYS 0.
  task automatic check_stopped_keys(input int id, input status_t word, input bit started);
    logic [31:0] keys;
    $display("KEYS job %0d, status %0d, %s: STAT_KEYS %0d", id, word.code,
             started ? "started" : "never started", word.keys);
    if (!started) begin
      if (word.keys != 0)
        fail($sformatf("job %0d never started and has STAT_KEYS %0d", id, word.keys));
      return;
    end
    reg_read(RegPerf + 4 * PerfKeys, keys);
    if (longint'(keys) != word.keys)
      fail($sformatf("job %0d: STAT_KEYS %0d, PERF_KEYS %0d after the post", id, word.keys, keys));
  endtask

  `include "tb_top_tests.svh"
  `include "tb_top_long.svh"
  `include "tb_top_checks.svh"
  `include "tb_top_phases.svh"
  `include "tb_top_array.svh"

  // MAIN
  initial begin : main
    string test;
    string scene;
    int variant;
    int scene_seed;
    if (!$value$plusargs("TEST=%s", test)) test = "smoke";
    if (!$value$plusargs("SCENE=%s", scene)) scene = "smoke";
    if (!$value$plusargs("VARIANT=%d", variant)) variant = 0;
    if (!$value$plusargs("SCENE_SEED=%d", scene_seed)) scene_seed = 1;
    mem_seed = int'($urandom);
    tb_set_build(Lanes, SortEntries, ShDegreeMax);
    memory_random(1'b0);
    #1 rst_n = 1'b0;
    $display("TEST %s, scene %s variant %0d seed %0d, build %0d lanes, %0d sort entries, SH %0d",
             test, scene, variant, scene_seed, Lanes, SortEntries, ShDegreeMax);
    apply_reset(4);
    case (test)
      "regs": test_regs();
      "smoke": test_scene("smoke", scene_seed, 0);
      "scene": test_scene(scene, scene_seed, variant);
      "queue": test_queue(scene_seed);
      "reset": test_reset(scene_seed);
      "random_mem": test_random_mem(scene, scene_seed, variant);
      "mem_error": test_mem_error(scene_seed);
      "queue_full": test_queue_full(scene_seed);
      "param": test_param(scene_seed);
      "throughput": test_throughput(scene_seed);
      "spill_small": test_spill_small(scene, scene_seed, variant);
      "spill_mem_error": test_spill_mem_error(scene, scene_seed, variant);
      "dilation": test_dilation(scene_seed);
      "memerr_clear": test_memerr_clear(scene_seed);
      "abort_phase": test_abort_phase(scene, scene_seed, variant);
      "sh_degrees": test_sh_degrees(scene_seed);
      "formats": test_formats(scene_seed);
      "termination_points": test_termination_points(scene_seed);
      "axi_backpressure": test_axi_backpressure(scene, scene_seed, variant);
      "axil_backpressure": test_axil_backpressure(scene, scene_seed, variant);
      "internal": test_internal(scene, scene_seed, variant);
      "abort_error": test_abort_error(scene_seed);
      "abort_start": test_abort_start(scene_seed);
      "abort_load": test_abort_load(scene_seed);
      "axil_directions": test_axil_directions(scene_seed);
      "abort_drain": test_drain_stop(scene_seed, 1'b0);
      "error_drain": test_drain_stop(scene_seed, 1'b1);
      "term_next": test_term_next(scene_seed);
      "stop_readback": test_stop_readback(scene_seed);
      "stop_plan": test_stop_plan(scene_seed);
      "stop_outbuf": test_stop_outbuf(scene_seed);
      "stop_withdraw": test_stop_withdraw(scene_seed);
      default: $fatal(1, "unknown test %s", test);
    endcase
    repeat (20) @(negedge clk);
    if (tb_mem_errors() != 0)
      fail($sformatf("memory model found %0d AXI rule errors", tb_mem_errors()));
    tb_mem_report();
    if (errors != 0) $fatal(1, "TEST %s: FAIL, %0d errors", test, errors);
    $display("TEST %s: PASS", test);
    $finish;
  end

  // The probes' processes are declared after MAIN, so that MAIN and the processes ahead of it
  // keep the random seeds, and so the memory timing, that they had without them.
  `include "tb_top_wait.svh"
  `include "tb_top_stop_binner.svh"
  `include "tb_top_stop_mem.svh"

endmodule
