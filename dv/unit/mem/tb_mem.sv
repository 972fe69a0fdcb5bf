// Memory port testbench with a random-latency AXI memory model and five clients.
`timescale 1ns / 1ps

module tb_mem;
  import dgs_pkg::*;

  localparam int unsigned ShareBeats[NumClients] = '{256, 256, 128, 128, 0};
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned ErrEvery = 23;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  // DUT PORTS
  logic m_axi_awvalid, m_axi_awready;
  logic [AxiIdW-1:0] m_axi_awid;
  addr_t m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid, m_axi_wready;
  logic [AxiDataW-1:0] m_axi_wdata;
  logic [AxiStrbW-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid, m_axi_bready;
  logic [AxiIdW-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid, m_axi_arready;
  logic [AxiIdW-1:0] m_axi_arid;
  addr_t m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid, m_axi_rready;
  logic [AxiIdW-1:0] m_axi_rid;
  logic [AxiDataW-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic [NumClients-1:0] rd_req_valid, rd_req_ready, rd_valid, rd_ready;
  rd_req_t  [NumClients-1:0] rd_req;
  rd_beat_t [NumClients-1:0] rd_beat;
  logic [NumClients-1:0] wr_req_valid, wr_req_ready, wr_valid, wr_ready;
  wr_req_t  [NumClients-1:0] wr_req;
  wr_beat_t [NumClients-1:0] wr_beat;
  logic [NumClients-1:0] wr_resp_valid, wr_resp_err;
  logic [NumClients-1:0][WrOutstandingW-1:0] wr_outstanding;
  logic [NumClients-1:0][WeightW-1:0] rd_weight, wr_weight;
  logic job_start;
  logic mem_err, mem_err_write;
  client_e mem_err_client;
  addr_t mem_err_addr;
  logic idle;

  dgs_mem_port u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .m_axi_awvalid_o (m_axi_awvalid),
      .m_axi_awready_i (m_axi_awready),
      .m_axi_awid_o    (m_axi_awid),
      .m_axi_awaddr_o  (m_axi_awaddr),
      .m_axi_awlen_o   (m_axi_awlen),
      .m_axi_awsize_o  (m_axi_awsize),
      .m_axi_awburst_o (m_axi_awburst),
      .m_axi_awcache_o (m_axi_awcache),
      .m_axi_awprot_o  (m_axi_awprot),
      .m_axi_wvalid_o  (m_axi_wvalid),
      .m_axi_wready_i  (m_axi_wready),
      .m_axi_wdata_o   (m_axi_wdata),
      .m_axi_wstrb_o   (m_axi_wstrb),
      .m_axi_wlast_o   (m_axi_wlast),
      .m_axi_bvalid_i  (m_axi_bvalid),
      .m_axi_bready_o  (m_axi_bready),
      .m_axi_bid_i     (m_axi_bid),
      .m_axi_bresp_i   (m_axi_bresp),
      .m_axi_arvalid_o (m_axi_arvalid),
      .m_axi_arready_i (m_axi_arready),
      .m_axi_arid_o    (m_axi_arid),
      .m_axi_araddr_o  (m_axi_araddr),
      .m_axi_arlen_o   (m_axi_arlen),
      .m_axi_arsize_o  (m_axi_arsize),
      .m_axi_arburst_o (m_axi_arburst),
      .m_axi_arcache_o (m_axi_arcache),
      .m_axi_arprot_o  (m_axi_arprot),
      .m_axi_rvalid_i  (m_axi_rvalid),
      .m_axi_rready_o  (m_axi_rready),
      .m_axi_rid_i     (m_axi_rid),
      .m_axi_rdata_i   (m_axi_rdata),
      .m_axi_rresp_i   (m_axi_rresp),
      .m_axi_rlast_i   (m_axi_rlast),
      .rd_req_valid_i  (rd_req_valid),
      .rd_req_ready_o  (rd_req_ready),
      .rd_req_i        (rd_req),
      .rd_valid_o      (rd_valid),
      .rd_ready_i      (rd_ready),
      .rd_beat_o       (rd_beat),
      .wr_req_valid_i  (wr_req_valid),
      .wr_req_ready_o  (wr_req_ready),
      .wr_req_i        (wr_req),
      .wr_valid_i      (wr_valid),
      .wr_ready_o      (wr_ready),
      .wr_beat_i       (wr_beat),
      .wr_resp_valid_o (wr_resp_valid),
      .wr_resp_err_o   (wr_resp_err),
      .wr_outstanding_o(wr_outstanding),
      .rd_weight_i     (rd_weight),
      .wr_weight_i     (wr_weight),
      .job_start_i     (job_start),
      .job_flush_i     (1'b0),
      .mem_err_o       (mem_err),
      .mem_err_client_o(mem_err_client),
      .mem_err_write_o (mem_err_write),
      .mem_err_addr_o  (mem_err_addr),
      .idle_o          (idle)
  );

  // DATA AND ERROR PATTERNS
  function automatic logic [31:0] mix(logic [63:0] x);
    logic [63:0] h;
    h = x * 64'h9E3779B97F4A7C15;
    h = h ^ (h >> 29);
    h = h * 64'hBF58476D1CE4E5B9;
    h = h ^ (h >> 32);
    return h[31:0];
  endfunction

  function automatic logic [AxiDataW-1:0] line_data(addr_t line, logic write);
    logic [AxiDataW-1:0] d;
    for (int w = 0; w < AxiDataW / 32; w++) begin
      d[32*w+:32] = mix({write, 7'(w), 16'h5a5a, line});
    end
    return d;
  endfunction

  function automatic logic [AxiStrbW-1:0] line_strb(addr_t line);
    logic [AxiStrbW-1:0] s;
    s = {mix({24'h1, line}), mix({24'h2, line})};
    return (line[6] == 1'b0) ? '1 : s;
  endfunction

  logic err_enable = 1'b0;

  function automatic logic line_err(addr_t line);
    return err_enable && ((mix({24'h77, line}) % ErrEvery) == 0);
  endfunction

  // TEST KNOBS
  int unsigned lat_min = 150, lat_max = 150;
  int unsigned p_arready = 100, p_awready = 100, p_wready = 100, p_rvalid = 100, p_bvalid = 100;
  int unsigned p_interleave = 0;
  int unsigned p_rd_ready[NumClients] = '{100, 100, 100, 100, 100};
  int unsigned p_rd_req[NumClients] = '{100, 100, 100, 100, 0};
  int unsigned p_wr_req[NumClients] = '{0, 100, 100, 0, 100};
  int unsigned p_wr_bubble = 0;
  int unsigned rd_quota[NumClients];
  int unsigned wr_quota[NumClients];
  int unsigned max_len_sel = 4;  // bursts of up to 2^max_len_sel beats
  logic [NumClients-1:0] stalled = '0;
  logic fixed_len = 1'b0;
  int unsigned errors = 0;

  function automatic int unsigned pick(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // MEMORY MODEL STATE
  typedef struct {
    int unsigned id;
    addr_t addr;
    int unsigned len;
    int unsigned size;
    int unsigned beat;
    longint unsigned ready_at;
  } rd_burst_t;

  typedef struct {
    int unsigned id;
    addr_t addr;
    int unsigned len;
  } aw_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic last;
  } w_t;

  typedef struct {
    int unsigned id;
    logic [1:0] resp;
    longint unsigned ready_at;
  } b_t;

  rd_burst_t mem_reads[$];
  aw_t mem_aws[$];
  w_t mem_ws[$];
  b_t mem_bs[$];
  int r_current = -1;
  int b_current = -1;
  logic [127:0] ids_in_flight = '0;

  // CLIENT STATE
  typedef struct {
    addr_t line;
    logic  narrow;
    logic  lane;
    logic  err;
    logic  last;
  } exp_beat_t;

  typedef struct {
    addr_t addr;
    int unsigned len;
  } wr_burst_t;

  exp_beat_t exp_rd[NumClients][$];
  wr_burst_t wr_pending[NumClients][$];
  int unsigned wr_beat_idx[NumClients];
  logic exp_wr_err[NumClients][$];
  int unsigned rd_issued[NumClients], rd_done[NumClients];
  int unsigned wr_issued[NumClients], wr_done[NumClients];
  int unsigned tb_outstanding[NumClients];
  int unsigned reserved[NumClients];
  int unsigned others_granted_rd[NumClients], others_granted_wr[NumClients];
  int unsigned worst_rd_wait[NumClients], worst_wr_wait[NumClients];
  addr_t err_rd_addrs[NumClients][$];
  addr_t err_wr_addrs[NumClients][$];
  int unsigned beats_taken;
  int unsigned total_beats = 0, err_beats = 0, total_writes = 0, err_writes = 0;
  longint unsigned first_req_cycle, first_beat_cycle;
  logic latency_probe = 1'b0;
  logic latency_seen = 1'b0;
  logic mem_err_q = 1'b0;
  logic mem_err_seen = 1'b0;  // an error reported since the last job start

  function automatic int unsigned weight_eff(logic [WeightW-1:0] w);
    return (w == 0) ? 1 : int'(w);
  endfunction

  function automatic int unsigned others_weight(logic [NumClients-1:0][WeightW-1:0] w, int c);
    int unsigned s = 0;
    for (int o = 0; o < NumClients; o++) begin
      if (o != c) s += weight_eff(w[o]);
    end
    return s;
  endfunction

  function automatic rd_req_t new_rd_req(int c);
    rd_req_t r;
    int unsigned beats;
    r.narrow = 1'b0;
    if ((c == ClientSplat) && chance(70)) begin
      r.narrow = 1'b1;
      r.len = '0;
      r.addr = {8'(c + 1), 27'($urandom), 5'b0};
      return r;
    end
    beats  = fixed_len ? 16 : (1 << pick(0, max_len_sel));
    r.len  = 8'(beats - 1);
    r.addr = {8'(c + 1), 26'($urandom), 6'b0};
    r.addr = r.addr & ~addr_t'(beats * 64 - 1);
    return r;
  endfunction

  function automatic wr_req_t new_wr_req(int c);
    wr_req_t r;
    int unsigned beats;
    beats  = 1 << pick(0, max_len_sel);
    r.len  = 8'(beats - 1);
    r.addr = {8'(c + 9), 26'($urandom), 6'b0};
    r.addr = r.addr & ~addr_t'(beats * 64 - 1);
    return r;
  endfunction

  task automatic clear_state();
    mem_reads.delete();
    mem_aws.delete();
    mem_ws.delete();
    mem_bs.delete();
    r_current = -1;
    b_current = -1;
    ids_in_flight = '0;
    for (int c = 0; c < NumClients; c++) begin
      exp_rd[c].delete();
      wr_pending[c].delete();
      exp_wr_err[c].delete();
      err_rd_addrs[c].delete();
      err_wr_addrs[c].delete();
      wr_beat_idx[c] = 0;
      tb_outstanding[c] = 0;
      reserved[c] = 0;
      rd_quota[c] = 0;
      wr_quota[c] = 0;
      rd_issued[c] = 0;
      rd_done[c] = 0;
      wr_issued[c] = 0;
      wr_done[c] = 0;
    end
    m_axi_arready <= 1'b0;
    m_axi_awready <= 1'b0;
    m_axi_wready <= 1'b0;
    m_axi_rvalid <= 1'b0;
    m_axi_bvalid <= 1'b0;
    rd_req_valid <= '0;
    wr_req_valid <= '0;
    wr_valid <= '0;
    rd_ready <= '0;
    job_start <= 1'b0;
    mem_err_q = 1'b0;
  endtask

  // MEMORY MODEL: sample handshakes of the cycle that ends at this edge
  task automatic model_sample();
    if (m_axi_arvalid && m_axi_arready) begin
      rd_burst_t   b;
      int unsigned bytes;
      bytes = (int'(m_axi_arlen) + 1) << m_axi_arsize;
      if (m_axi_arburst != 2'b01 || m_axi_arcache != 4'b0011 || m_axi_arprot != 3'b000)
        fail("AR attributes");
      if (!(m_axi_arsize == 3'd6 || (m_axi_arsize == 3'd5 && m_axi_arlen == 0)))
        fail($sformatf("AR size %0d len %0d", m_axi_arsize, m_axi_arlen));
      if ((int'(m_axi_araddr[11:0]) + bytes) > 4096) fail("AR crosses 4 KB");
      if ((m_axi_araddr % bytes) != 0) fail("AR not aligned to its size");
      if (ids_in_flight[m_axi_arid]) fail($sformatf("AR reuses ID %0d in flight", m_axi_arid));
      ids_in_flight[m_axi_arid] = 1'b1;
      b.id = m_axi_arid;
      b.addr = m_axi_araddr;
      b.len = m_axi_arlen;
      b.size = m_axi_arsize;
      b.beat = 0;
      b.ready_at = cycle + pick(lat_min, lat_max);
      mem_reads.push_back(b);
    end
    if (m_axi_rvalid && m_axi_rready) begin
      mem_reads[r_current].beat++;
      if (mem_reads[r_current].beat > mem_reads[r_current].len) begin
        ids_in_flight[mem_reads[r_current].id] = 1'b0;
        mem_reads.delete(r_current);
        r_current = -1;
      end
    end
    if (m_axi_awvalid && m_axi_awready) begin
      aw_t a;
      if (m_axi_awburst != 2'b01 || m_axi_awcache != 4'b0011 || m_axi_awprot != 3'b000 ||
          m_axi_awsize != 3'd6)
        fail("AW attributes");
      if ((int'(m_axi_awaddr[11:0]) + (int'(m_axi_awlen) + 1) * 64) > 4096) fail("AW crosses 4 KB");
      if ((m_axi_awaddr % ((int'(m_axi_awlen) + 1) * 64)) != 0) fail("AW not aligned");
      a.id   = m_axi_awid;
      a.addr = m_axi_awaddr;
      a.len  = m_axi_awlen;
      mem_aws.push_back(a);
    end
    if (m_axi_wvalid && m_axi_wready) begin
      w_t w;
      w.data = m_axi_wdata;
      w.strb = m_axi_wstrb;
      w.last = m_axi_wlast;
      mem_ws.push_back(w);
    end
    // match W beats to AW bursts in order
    while (mem_aws.size() > 0 && mem_ws.size() > mem_aws[0].len) begin
      aw_t  a;
      b_t   b;
      logic bad;
      a   = mem_aws.pop_front();
      bad = 1'b0;
      for (int unsigned i = 0; i <= a.len; i++) begin
        w_t w;
        addr_t line;
        w = mem_ws.pop_front();
        line = a.addr + addr_t'(i * 64);
        if (w.last != (i == a.len)) fail("WLAST misplaced");
        if (w.strb != line_strb(line)) fail($sformatf("W strobe wrong at %h", line));
        if ((w.data & strb_mask(w.strb)) != (line_data(line, 1'b1) & strb_mask(w.strb)))
          fail($sformatf("W data wrong at %h", line));
        bad = bad | line_err(line);
      end
      b.id = a.id;
      b.resp = bad ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
      b.ready_at = cycle + pick(lat_min, lat_max);
      mem_bs.push_back(b);
    end
    if (m_axi_bvalid && m_axi_bready) begin
      mem_bs.delete(b_current);
      b_current = -1;
    end
  endtask

  function automatic logic [AxiDataW-1:0] strb_mask(logic [AxiStrbW-1:0] s);
    logic [AxiDataW-1:0] m;
    for (int k = 0; k < AxiStrbW; k++) m[8*k+:8] = {8{s[k]}};
    return m;
  endfunction

  // MEMORY MODEL: drive the next cycle
  task automatic model_drive();
    m_axi_arready <= chance(p_arready);
    m_axi_awready <= chance(p_awready);
    m_axi_wready  <= chance(p_wready);
    // R: keep the held beat, else pick a due burst, switching bursts between beats at times
    if (!(m_axi_rvalid && !m_axi_rready)) begin
      int candidates[$];
      if (r_current >= 0 && !chance(p_interleave)) begin
        candidates.push_back(r_current);
      end else begin
        for (int i = 0; i < mem_reads.size(); i++) begin
          if (mem_reads[i].ready_at <= cycle) candidates.push_back(i);
        end
      end
      if (candidates.size() > 0 && chance(p_rvalid)) begin
        rd_burst_t b;
        addr_t beat_addr, line;
        logic [AxiDataW-1:0] d;
        r_current = candidates[$urandom%candidates.size()];
        b = mem_reads[r_current];
        beat_addr = b.addr + addr_t'(b.beat << b.size);
        line = {beat_addr[AddrW-1:6], 6'b0};
        d = line_data(line, 1'b0);
        if (b.size == 5) begin
          // only the addressed half is defined on a narrow transfer
          for (int w = 0; w < 8; w++) d[256*(1-beat_addr[5])+32*w+:32] = $urandom;
        end
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= AxiIdW'(b.id);
        m_axi_rdata <= d;
        m_axi_rresp <= line_err(line) ? (chance(50) ? 2'b10 : 2'b11) : (chance(10) ? 2'b01 : 2'b00);
        m_axi_rlast <= (b.beat == b.len);
      end else begin
        m_axi_rvalid <= 1'b0;
        r_current = (r_current >= 0 && mem_reads[r_current].beat > 0) ? r_current : -1;
      end
    end
    // B: oldest due response of an ID first
    if (!(m_axi_bvalid && !m_axi_bready)) begin
      int candidates[$];
      logic [NumClients-1:0] seen;
      seen = '0;
      for (int i = 0; i < mem_bs.size(); i++) begin
        if (mem_bs[i].id >= NumClients) begin
          fail("AWID out of range");
        end else if (!seen[mem_bs[i].id]) begin
          seen[mem_bs[i].id] = 1'b1;
          if (mem_bs[i].ready_at <= cycle) candidates.push_back(i);
        end
      end
      if (candidates.size() > 0 && chance(p_bvalid)) begin
        b_current = candidates[$urandom%candidates.size()];
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= AxiIdW'(mem_bs[b_current].id);
        m_axi_bresp <= mem_bs[b_current].resp;
      end else begin
        m_axi_bvalid <= 1'b0;
        b_current = -1;
      end
    end
  endtask

  // CLIENTS: sample handshakes
  task automatic clients_sample();
    for (int c = 0; c < NumClients; c++) begin
      int unsigned beats;
      logic eligible;
      // read request
      if (!rd_req_valid[c]) others_granted_rd[c] = 0;
      if (rd_req_valid[c]) begin
        beats = int'(rd_req[c].len) + 1;
        eligible = (reserved[c] + beats) <= ShareBeats[c];
        if (rd_req_ready[c]) begin
          for (int unsigned i = 0; i < beats; i++) begin
            exp_beat_t e;
            addr_t a;
            a = rd_req[c].addr + addr_t'(i * 64);
            e.line = {a[AddrW-1:6], 6'b0};
            e.narrow = rd_req[c].narrow;
            e.lane = a[5];
            e.err = line_err(e.line);
            e.last = (i == beats - 1);
            if (e.err) err_rd_addrs[c].push_back(rd_req[c].addr);
            exp_rd[c].push_back(e);
          end
          reserved[c] += beats;
          rd_issued[c]++;
          tb_outstanding[c]++;
          others_granted_rd[c] = 0;
          if (latency_probe && !latency_seen) first_req_cycle = cycle;
        end else if (eligible) begin
          for (int o = 0; o < NumClients; o++) begin
            if (o != c && rd_req_ready[o]) others_granted_rd[c]++;
          end
          if (others_granted_rd[c] > worst_rd_wait[c]) worst_rd_wait[c] = others_granted_rd[c];
          if (others_granted_rd[c] > others_weight(rd_weight, c))
            fail($sformatf("read client %0d passed over %0d times", c, others_granted_rd[c]));
        end else begin
          others_granted_rd[c] = 0;
        end
      end
      // read data
      if (rd_valid[c] && rd_ready[c]) begin
        exp_beat_t e;
        if (exp_rd[c].size() == 0) begin
          fail($sformatf("client %0d got an unexpected beat", c));
        end else begin
          e = exp_rd[c].pop_front();
          if (rd_beat[c].err != e.err) fail($sformatf("client %0d err flag at %h", c, e.line));
          if (rd_beat[c].last != e.last) fail($sformatf("client %0d last flag at %h", c, e.line));
          if (!e.err) begin
            logic [AxiDataW-1:0] want;
            want = line_data(e.line, 1'b0);
            if (e.narrow) begin
              if (rd_beat[c].data[256*e.lane+:256] != want[256*e.lane+:256])
                fail($sformatf("client %0d narrow data at %h", c, e.line));
            end else if (rd_beat[c].data != want) begin
              fail($sformatf("client %0d data at %h", c, e.line));
            end
          end
          reserved[c]--;
          beats_taken++;
          total_beats++;
          if (e.err) err_beats++;
          if (e.last) begin
            rd_done[c]++;
            tb_outstanding[c]--;
          end
          if (latency_probe && !latency_seen) begin
            latency_seen = 1'b1;
            first_beat_cycle = cycle;
          end
        end
      end
      // write request
      if (!wr_req_valid[c]) others_granted_wr[c] = 0;
      if (wr_req_valid[c]) begin
        if (wr_req_ready[c]) begin
          wr_burst_t w;
          logic bad;
          w.addr = wr_req[c].addr;
          w.len  = wr_req[c].len;
          wr_pending[c].push_back(w);
          bad = 1'b0;
          for (int unsigned i = 0; i <= w.len; i++) bad = bad | line_err(w.addr + addr_t'(i * 64));
          exp_wr_err[c].push_back(bad);
          total_writes++;
          if (bad) err_writes++;
          if (bad) err_wr_addrs[c].push_back(w.addr);
          wr_issued[c]++;
          tb_outstanding[c]++;
          others_granted_wr[c] = 0;
        end else begin
          for (int o = 0; o < NumClients; o++) begin
            if (o != c && wr_req_ready[o]) others_granted_wr[c]++;
          end
          if (others_granted_wr[c] > worst_wr_wait[c]) worst_wr_wait[c] = others_granted_wr[c];
          if (others_granted_wr[c] > others_weight(wr_weight, c))
            fail($sformatf("write client %0d passed over %0d times", c, others_granted_wr[c]));
        end
      end
      // write beats
      if (wr_valid[c] && wr_ready[c]) begin
        wr_beat_idx[c]++;
        if (wr_beat_idx[c] > wr_pending[c][0].len) begin
          void'(wr_pending[c].pop_front());
          wr_beat_idx[c] = 0;
        end
      end
      // write response
      if (wr_resp_valid[c]) begin
        if (exp_wr_err[c].size() == 0) begin
          fail($sformatf("client %0d got an unexpected write response", c));
        end else begin
          logic e;
          e = exp_wr_err[c].pop_front();
          if (wr_resp_err[c] != e) fail($sformatf("client %0d write response err", c));
          wr_done[c]++;
          tb_outstanding[c]--;
        end
      end
    end
  endtask

  // CLIENTS: drive the next cycle
  task automatic clients_drive();
    for (int c = 0; c < NumClients; c++) begin
      if (!(rd_req_valid[c] && !rd_req_ready[c])) begin
        if (rd_issued[c] < rd_quota[c] && chance(p_rd_req[c])) begin
          rd_req_valid[c] <= 1'b1;
          rd_req[c] <= new_rd_req(c);
        end else begin
          rd_req_valid[c] <= 1'b0;
        end
      end
      rd_ready[c] <= !stalled[c] && chance(p_rd_ready[c]);
      if (!(wr_req_valid[c] && !wr_req_ready[c])) begin
        if (wr_issued[c] < wr_quota[c] && chance(p_wr_req[c])) begin
          wr_req_valid[c] <= 1'b1;
          wr_req[c] <= new_wr_req(c);
        end else begin
          wr_req_valid[c] <= 1'b0;
        end
      end
      if (!(wr_valid[c] && !wr_ready[c])) begin
        if (wr_pending[c].size() > 0 && !chance(p_wr_bubble)) begin
          addr_t line;
          line = wr_pending[c][0].addr + addr_t'(wr_beat_idx[c] * 64);
          wr_valid[c] <= 1'b1;
          wr_beat[c].data <= line_data(
              line, 1'b1
          ) & strb_mask(
              line_strb(line)
          ) | ({AxiDataW / 32{32'hdead_beef}} & ~strb_mask(
              line_strb(line)
          ));
          wr_beat[c].strb <= line_strb(line);
          wr_beat[c].last <= (wr_beat_idx[c] == wr_pending[c][0].len);
        end else begin
          wr_valid[c] <= 1'b0;
        end
      end
    end
  endtask

  // PER-CYCLE CHECKS
  task automatic checks();
    int unsigned busy;
    busy = 0;
    for (int c = 0; c < NumClients; c++) begin
      busy += tb_outstanding[c];
      if (int'(wr_outstanding[c]) != (wr_issued[c] - wr_done[c]))
        fail($sformatf(
             "client %0d write count %0d, expected %0d",
             c,
             wr_outstanding[c],
             wr_issued[c] - wr_done[c]
             ));
    end
    if (busy != 0 && idle) fail("idle while transfers are outstanding");
    if (mem_err) begin
      logic found;
      found = 1'b0;
      if (mem_err_write) begin
        for (int i = 0; i < err_wr_addrs[mem_err_client].size(); i++)
        if (err_wr_addrs[mem_err_client][i] == mem_err_addr) found = 1'b1;
      end else begin
        for (int i = 0; i < err_rd_addrs[mem_err_client].size(); i++)
        if (err_rd_addrs[mem_err_client][i] == mem_err_addr) found = 1'b1;
      end
      if (!found)
        fail($sformatf(
             "error capture client %0d write %0d addr %h matches no failing request",
             mem_err_client,
             mem_err_write,
             mem_err_addr
             ));
    end
    mem_err_q = mem_err;
    if (mem_err) mem_err_seen = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      checks();
      model_sample();
      clients_sample();
      model_drive();
      clients_drive();
      if (cycle > Watchdog) begin
        $fatal(1, "watchdog: no end after %0d cycles", Watchdog);
      end
    end
  end

  // PHASE HELPERS
  function automatic logic quotas_met();
    for (int c = 0; c < NumClients; c++) begin
      if (rd_done[c] < rd_quota[c] || wr_done[c] < wr_quota[c]) return 1'b0;
      if (tb_outstanding[c] != 0 || rd_req_valid[c] || wr_req_valid[c]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_done(string phase);
    longint unsigned start;
    start = cycle;
    while (!quotas_met()) begin
      @(posedge clk);
      if (cycle - start > 150000) begin
        fail($sformatf("%s: quotas not met", phase));
        return;
      end
    end
    repeat (4) @(posedge clk);
    if (!idle) fail($sformatf("%s: not idle after the last transfer", phase));
    for (int c = 0; c < NumClients; c++) begin
      if (exp_rd[c].size() != 0) fail($sformatf("%s: client %0d beats missing", phase, c));
    end
  endtask

  task automatic start_job();
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    @(posedge clk);
    if (mem_err) fail("error reported at job start");
    mem_err_seen = 1'b0;
    for (int c = 0; c < NumClients; c++) begin
      err_rd_addrs[c].delete();
      err_wr_addrs[c].delete();
      rd_issued[c] = 0;
      rd_done[c]   = 0;
      wr_issued[c] = 0;
      wr_done[c]   = 0;
      rd_quota[c]  = 0;
      wr_quota[c]  = 0;
    end
  endtask

  task automatic random_weights();
    for (int c = 0; c < NumClients; c++) begin
      rd_weight[c] = WeightW'($urandom);
      wr_weight[c] = WeightW'($urandom);
      if (chance(20)) rd_weight[c] = '0;
      if (chance(20)) wr_weight[c] = '0;
    end
  endtask

  // SCENARIOS
  int unsigned reads_seen_by[NumClients];
  longint unsigned phase_start;
  real rate_single, rate_all;
  int unsigned lat_first;

  initial begin
    rd_weight = 20'h14244;
    wr_weight = 20'h41241;
    clear_state();
    for (int c = 0; c < NumClients; c++) begin
      worst_rd_wait[c] = 0;
      worst_wr_wait[c] = 0;
    end
    beats_taken = 0;
    // reset, checking that no valid is raised during it
    repeat (5) begin
      @(negedge clk);
      if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid) fail("AXI valid during reset");
    end
    rst_n = 1'b1;

    // Latency and rate with a fixed 150-cycle memory
    latency_probe = 1'b1;
    rd_quota[ClientFetch] = 1;
    max_len_sel = 0;
    wait_done("latency");
    lat_first = int'(first_beat_cycle - first_req_cycle);
    latency_probe = 1'b0;
    start_job();
    for (int c = 0; c < NumClients; c++) p_rd_req[c] = 0;
    p_rd_req[ClientFetch] = 100;
    rd_quota[ClientFetch] = 1000;
    fixed_len = 1'b1;
    beats_taken = 0;
    phase_start = cycle;
    wait_done("fetch rate");
    rate_single = real'(beats_taken) / real'(cycle - phase_start);
    fixed_len   = 1'b0;
    max_len_sel = 4;
    start_job();
    p_rd_req = '{100, 100, 100, 100, 0};
    rd_quota = '{300, 300, 300, 600, 0};
    wr_quota = '{0, 150, 150, 0, 150};
    beats_taken = 0;
    phase_start = cycle;
    wait_done("all clients");
    rate_all = real'(beats_taken) / real'(cycle - phase_start);
    start_job();

    // Random latency, backpressure everywhere and interleaved read data
    for (int round = 0; round < 3; round++) begin
      lat_min = (round == 0) ? 100 : 10;
      lat_max = (round == 0) ? 200 : 600;
      p_arready = pick(30, 100);
      p_awready = pick(30, 100);
      p_wready = pick(30, 100);
      p_rvalid = pick(40, 100);
      p_bvalid = pick(30, 100);
      p_interleave = pick(0, 50);
      p_wr_bubble = pick(0, 30);
      for (int c = 0; c < NumClients; c++) begin
        p_rd_ready[c] = pick(20, 100);
        p_rd_req[c]   = (c == ClientWriter) ? 0 : pick(10, 100);
        p_wr_req[c]   = pick(10, 100);
        rd_quota[c]   = (c == ClientWriter) ? 0 : pick(100, 250);
        wr_quota[c]   = pick(40, 120);
      end
      random_weights();
      wait_done($sformatf("random round %0d", round));
      start_job();
    end

    // Error injection on reads and writes
    err_enable = 1'b1;
    for (int round = 0; round < 3; round++) begin
      lat_min = 20;
      lat_max = 300;
      for (int c = 0; c < NumClients; c++) begin
        rd_quota[c] = (c == ClientWriter) ? 0 : 120;
        wr_quota[c] = 60;
      end
      wait_done($sformatf("errors round %0d", round));
      if (!mem_err_seen) fail("no error reported although error beats were sent");
      start_job();
    end
    err_enable = 1'b0;

    // A client that stops taking read data blocks nobody
    lat_min = 140;
    lat_max = 160;
    p_arready = 100;
    p_rvalid = 100;
    p_rd_req = '{100, 100, 100, 100, 0};
    p_rd_ready = '{100, 100, 100, 100, 100};
    for (int s = 0; s < 4; s++) begin
      stalled = '0;
      stalled[s] = 1'b1;
      for (int c = 0; c < NumClients; c++) begin
        rd_quota[c] = (c == ClientWriter) ? 0 : ((c == s) ? 100000 : 200);
        wr_quota[c] = 50;
      end
      phase_start = cycle;
      while (1) begin
        logic others_done;
        @(posedge clk);
        others_done = 1'b1;
        for (int c = 0; c < NumClients; c++) begin
          if (c != s && (rd_done[c] < rd_quota[c] || wr_done[c] < wr_quota[c])) others_done = 1'b0;
        end
        if (others_done) break;
        if (cycle - phase_start > 100000) begin
          fail($sformatf("client %0d stalled blocks the others", s));
          break;
        end
      end
      if (reserved[s] + 16 <= ShareBeats[s])
        fail($sformatf("stalled client %0d did not fill its share (%0d)", s, reserved[s]));
      rd_quota[s] = rd_issued[s];
      stalled = '0;
      wait_done($sformatf("stall %0d", s));
      start_job();
    end

    // Weights from the whole range under full load
    p_arready = 60;
    p_awready = 60;
    for (int round = 0; round < 6; round++) begin
      random_weights();
      if (round == 0) begin
        rd_weight = '0;
        wr_weight = '0;
      end
      if (round == 1) begin
        rd_weight = 20'h0000f;
        wr_weight = 20'hf0000;
      end
      for (int c = 0; c < NumClients; c++) begin
        p_rd_req[c] = (c == ClientWriter) ? 0 : 100;
        p_wr_req[c] = 100;
        rd_quota[c] = (c == ClientWriter) ? 0 : 150;
        wr_quota[c] = 50;
      end
      wait_done($sformatf("weights round %0d", round));
      start_job();
    end

    // Reset in the middle of traffic, then a read in the first cycle after it
    lat_min = 50;
    lat_max = 200;
    for (int c = 0; c < NumClients; c++) begin
      rd_quota[c] = (c == ClientWriter) ? 0 : 1000;
      wr_quota[c] = 500;
    end
    repeat (3000) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    #0.1;
    if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid) fail("AXI valid high in reset");
    @(posedge clk);
    clear_state();
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || !idle) fail("state survives reset");
    rd_req_valid[ClientFetch]  = 1'b1;
    wr_req_valid[ClientBinner] = 1'b1;
    #0.1;
    if (m_axi_rready || m_axi_bready || rd_req_ready[ClientFetch] || wr_req_ready[ClientBinner])
      fail("a ready is high in reset");
    rd_req_valid[ClientFetch] = 1'b0;
    wr_req_valid[ClientBinner] = 1'b0;
    rst_n = 1'b1;
    rd_quota[ClientSplat] = 1;
    wr_quota[ClientWriter] = 1;
    p_rd_req[ClientSplat] = 100;
    p_wr_req[ClientWriter] = 100;
    rd_req_valid[ClientSplat] = 1'b1;
    rd_req[ClientSplat] = new_rd_req(ClientSplat);
    wr_req_valid[ClientWriter] = 1'b1;
    wr_req[ClientWriter] = new_wr_req(ClientWriter);
    for (int unsigned k = 0; k < 3 && rd_req_valid[ClientSplat]; k++) @(posedge clk);
    #0.1;
    if (rd_req_valid[ClientSplat] || wr_req_valid[ClientWriter])
      fail("first requests after reset not accepted within two clocks");
    wait_done("after reset");

    $display("tb_mem: latency %0d cycles (memory 150), fetch %0.3f beats/clk, all %0.3f beats/clk",
             lat_first, rate_single, rate_all);
    $display("tb_mem: %0d read beats (%0d marked err), %0d write bursts (%0d err)", total_beats,
             err_beats, total_writes, err_writes);
    $display(
        "tb_mem: most grants to others while waiting, reads %0d %0d %0d %0d, writes %0d %0d %0d %0d %0d",
        worst_rd_wait[0], worst_rd_wait[1], worst_rd_wait[2], worst_rd_wait[3], worst_wr_wait[0],
        worst_wr_wait[1], worst_wr_wait[2], worst_wr_wait[3], worst_wr_wait[4]);
    if (errors == 0) begin
      $display("tb_mem: PASS in %0d cycles", cycle);
    end else begin
      $fatal(1, "tb_mem: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
