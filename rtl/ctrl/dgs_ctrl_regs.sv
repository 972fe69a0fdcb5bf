// Register file of the control port: decode, staging registers, interrupt and error capture.
`include "dgs_assert.svh"

module dgs_ctrl_regs
  import dgs_pkg::*;
#(
    parameter int unsigned Lanes = 256,
    parameter int unsigned SortEntries = 4096,
    parameter int unsigned ShDegreeMax = 3,
    localparam int unsigned PerfCount = 13,
    localparam int unsigned StatW = 16 + 4 + 32
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // register access
    input  logic                                   wr_valid_i,
    input  logic    [  AxilAddrW-1:0]              wr_addr_i,
    input  logic    [  AxilDataW-1:0]              wr_data_i,
    input  logic    [AxilDataW/8-1:0]              wr_strb_i,
    output logic                                   wr_err_o,
    input  logic    [  AxilAddrW-1:0]              rd_addr_i,
    output logic    [  AxilDataW-1:0]              rd_data_o,
    output logic                                   rd_err_o,
    // commands
    output logic                                   submit_o,
    output logic                                   abort_o,
    output logic                                   stat_pop_o,
    output logic                                   stage_write_o,
    input  logic                                   submit_refused_i,
    // queue and status
    input  logic                                   running_i,
    input  logic    [            3:0]              queued_i,
    input  logic    [            3:0]              unread_i,
    input  logic                                   stat_valid_i,
    input  logic    [      StatW-1:0]              stat_word_i,
    input  logic                                   status_post_i,
    input  logic    [  PerfCount-1:0][       31:0] perf_i,
    // failed transfers
    input  logic                                   job_active_i,
    input  logic                                   mem_err_i,
    input  client_e                                mem_err_client_i,
    input  logic                                   mem_err_write_i,
    input  addr_t                                  mem_err_addr_i,
    // staged job and settings
    output job_t                                   staged_job_o,
    output logic    [           31:0]              staged_gauss_count_o,
    output logic    [ NumClients-1:0][WeightW-1:0] rd_weight_o,
    output logic    [ NumClients-1:0][WeightW-1:0] wr_weight_o,
    output logic                                   irq_o
);

  // WORD ADDRESSES
  localparam int unsigned WordW = AxilAddrW - 2;
  localparam int unsigned RegId = 0;
  localparam int unsigned RegBuild = 1;
  localparam int unsigned RegCmd = 2;
  localparam int unsigned RegState = 3;
  localparam int unsigned RegIrqStatus = 4;
  localparam int unsigned RegIrqEnable = 5;
  localparam int unsigned RegErrSticky = 6;
  localparam int unsigned RegStatHead = 7;
  localparam int unsigned RegStatKeys = 8;
  localparam int unsigned RegStatPop = 9;
  localparam int unsigned RegMemerrInfo = 10;
  localparam int unsigned RegMemerrAddrLo = 11;
  localparam int unsigned RegMemerrAddrHi = 12;
  localparam int unsigned RegRdWeight = 13;
  localparam int unsigned RegWrWeight = 14;
  localparam int unsigned RegPerf = 16;
  localparam int unsigned RegJob = 64;
  localparam int unsigned JobWords = 40;
  localparam int unsigned RegView = 128;
  localparam int unsigned ViewStride = 32;
  localparam int unsigned ViewWords = 27;

  // JOB WORDS
  localparam int unsigned JTag = 0;
  localparam int unsigned JCfg = 1;
  localparam int unsigned JSceneLo = 2;
  localparam int unsigned JSceneHi = 3;
  localparam int unsigned JGauss = 4;
  localparam int unsigned JViewport = 5;
  localparam int unsigned JBg = 6;
  localparam int unsigned JDilation = 10;
  localparam int unsigned JKSigma = 11;
  localparam int unsigned JAlphaCap = 12;
  localparam int unsigned JAlphaMin = 13;
  localparam int unsigned JTTerm = 14;
  localparam int unsigned JNear = 15;
  localparam int unsigned JGuard = 16;
  localparam int unsigned JTiling = 17;
  localparam int unsigned JKeybufLo = 18;
  localparam int unsigned JKeybufHi = 19;
  localparam int unsigned JKeybufSize = 20;
  localparam int unsigned JSpillLo = 21;
  localparam int unsigned JSpillHi = 22;
  localparam int unsigned JSpillSize = 23;
  localparam int unsigned JPlane = 24;

  // VIEW WORDS
  localparam int unsigned VFx = 12;
  localparam int unsigned VFy = 13;
  localparam int unsigned VCx = 14;
  localparam int unsigned VCy = 15;
  localparam int unsigned VRec2dLo = 16;
  localparam int unsigned VRec2dHi = 17;
  localparam int unsigned VColorLo = 18;
  localparam int unsigned VColorHi = 19;
  localparam int unsigned VColorStride = 20;
  localparam int unsigned VDepthLo = 21;
  localparam int unsigned VDepthHi = 22;
  localparam int unsigned VDepthStride = 23;
  localparam int unsigned VTransLo = 24;
  localparam int unsigned VTransHi = 25;
  localparam int unsigned VTransStride = 26;

  localparam logic [31:0] IdValue = 32'h4447_5352;
  localparam logic [31:0] RdWeightReset = 32'h0001_4244;
  localparam logic [31:0] WrWeightReset = 32'h0004_1241;
  localparam logic [31:0] BuildValue = {
    2'b00, 2'(ShDegreeMax), 16'(SortEntries), 3'b000, 9'(Lanes)
  };

  typedef enum logic [2:0] {
    AccessNone,
    AccessRw,
    AccessRo,
    AccessWo,
    AccessW1c
  } access_e;

  function automatic logic [31:0] job_reset(int unsigned word);
    case (word)
      JCfg: return 32'h0000_0132;
      JDilation: return 32'h3E99_999A;
      JKSigma: return 32'h4040_0000;
      JAlphaCap: return 32'h3F7D_70A4;
      JAlphaMin: return 32'h3B80_8081;
      JTTerm: return 32'h38D1_B717;
      JNear: return 32'h3E4C_CCCD;
      JGuard: return 32'h4380_0000;
      JTiling: return 32'h00C0_0400;
      default: return '0;
    endcase
  endfunction

  function automatic access_e access_of(logic [WordW-1:0] word);
    if (word >= WordW'(RegJob) && word < WordW'(RegJob + JobWords)) return AccessRw;
    for (int unsigned v = 0; v < 2; v++) begin
      if (word >= WordW'(RegView + v * ViewStride) &&
          word < WordW'(RegView + v * ViewStride + ViewWords))
        return AccessRw;
    end
    if (word >= WordW'(RegPerf) && word < WordW'(RegPerf + PerfCount)) return AccessRo;
    case (word)
      WordW'(RegId), WordW'(RegBuild), WordW'(RegState), WordW'(RegStatHead),
      WordW'(RegStatKeys), WordW'(RegMemerrAddrLo), WordW'(RegMemerrAddrHi):
      return AccessRo;
      WordW'(RegCmd), WordW'(RegStatPop): return AccessWo;
      WordW'(RegIrqStatus), WordW'(RegErrSticky), WordW'(RegMemerrInfo): return AccessW1c;
      WordW'(RegIrqEnable), WordW'(RegRdWeight), WordW'(RegWrWeight): return AccessRw;
      default: return AccessNone;
    endcase
  endfunction

  // STORAGE
  logic [JobWords-1:0][31:0] job_words_q;
  logic [1:0][ViewWords-1:0][31:0] view_words_q;
  logic [31:0] irq_enable_q, rd_weight_q, wr_weight_q;
  logic [1:0] irq_status_d, irq_status_q;
  logic err_sticky_d, err_sticky_q;
  logic memerr_valid_d, memerr_valid_q;
  logic memerr_write_q;
  client_e memerr_client_q;
  addr_t memerr_addr_q;
  logic memerr_clear, memerr_capture;

  // WRITE DECODE
  logic [WordW-1:0] wr_word;
  logic [31:0] byte_mask, clear_bits;
  access_e wr_access;

  assign wr_word   = wr_addr_i[AxilAddrW-1:2];
  assign wr_access = access_of(wr_word);
  assign wr_err_o  = (wr_access == AccessNone) || (wr_access == AccessRo);

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{wr_strb_i[b]}};
    end
  end

  assign clear_bits = wr_valid_i ? (wr_data_i & byte_mask) : '0;
  assign submit_o = wr_valid_i && (wr_word == WordW'(RegCmd)) && clear_bits[0] && !clear_bits[1];
  assign abort_o = wr_valid_i && (wr_word == WordW'(RegCmd)) && clear_bits[1];
  assign stat_pop_o = wr_valid_i && (wr_word == WordW'(RegStatPop)) && clear_bits[0];
  assign stage_write_o = wr_valid_i && (wr_word >= WordW'(RegJob));

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // READ-WRITE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < JobWords; w++) begin
        job_words_q[w] <= job_reset(w);
      end
      view_words_q <= '0;
      irq_enable_q <= '0;
      rd_weight_q  <= RdWeightReset;
      wr_weight_q  <= WrWeightReset;
    end else if (wr_valid_i && (wr_access == AccessRw)) begin
      for (int unsigned w = 0; w < JobWords; w++) begin
        if (wr_word == WordW'(RegJob + w)) begin
          job_words_q[w] <= merge(job_words_q[w], wr_data_i, byte_mask);
        end
      end
      for (int unsigned v = 0; v < 2; v++) begin
        for (int unsigned w = 0; w < ViewWords; w++) begin
          if (wr_word == WordW'(RegView + v * ViewStride + w)) begin
            view_words_q[v][w] <= merge(view_words_q[v][w], wr_data_i, byte_mask);
          end
        end
      end
      if (wr_word == WordW'(RegIrqEnable)) begin
        irq_enable_q <= merge(irq_enable_q, wr_data_i, byte_mask);
      end
      if (wr_word == WordW'(RegRdWeight)) begin
        rd_weight_q <= merge(rd_weight_q, wr_data_i, byte_mask);
      end
      if (wr_word == WordW'(RegWrWeight)) begin
        wr_weight_q <= merge(wr_weight_q, wr_data_i, byte_mask);
      end
    end
  end

  // WRITE-ONE-TO-CLEAR BITS, an event in the same cycle wins over the clear
  // A failure is taken while valid is clear or being cleared, so that a failure in the clock of
  // the clear is kept. Failures are taken only while a job runs, like the sequencer's errors.
  assign memerr_clear   = (wr_word == WordW'(RegMemerrInfo)) && clear_bits[31];
  assign memerr_capture = mem_err_i && job_active_i && (!memerr_valid_q || memerr_clear);

  always_comb begin
    irq_status_d   = irq_status_q;
    err_sticky_d   = err_sticky_q;
    memerr_valid_d = memerr_valid_q;
    if (wr_word == WordW'(RegIrqStatus)) begin
      irq_status_d = irq_status_q & ~clear_bits[1:0];
    end
    if (wr_word == WordW'(RegErrSticky)) begin
      err_sticky_d = err_sticky_q && !clear_bits[0];
    end
    if (memerr_clear) begin
      memerr_valid_d = 1'b0;
    end
    if (status_post_i) begin
      irq_status_d[0] = 1'b1;
    end
    if (submit_refused_i) begin
      irq_status_d[1] = 1'b1;
      err_sticky_d = 1'b1;
    end
    if (memerr_capture) begin
      memerr_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      err_sticky_q <= 1'b0;
      memerr_valid_q <= 1'b0;
      memerr_write_q <= 1'b0;
      memerr_client_q <= ClientFetch;
      memerr_addr_q <= '0;
    end else begin
      irq_status_q   <= irq_status_d;
      err_sticky_q   <= err_sticky_d;
      memerr_valid_q <= memerr_valid_d;
      if (memerr_capture) begin
        memerr_write_q  <= mem_err_write_i;
        memerr_client_q <= mem_err_client_i;
        memerr_addr_q   <= mem_err_addr_i;
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q[1:0]);

  // READ MUX
  logic [WordW-1:0] rd_word;
  access_e rd_access;

  assign rd_word   = rd_addr_i[AxilAddrW-1:2];
  assign rd_access = access_of(rd_word);
  assign rd_err_o  = (rd_access == AccessNone);

  always_comb begin
    rd_data_o = '0;
    for (int unsigned w = 0; w < JobWords; w++) begin
      if (rd_word == WordW'(RegJob + w)) begin
        rd_data_o = job_words_q[w];
      end
    end
    for (int unsigned v = 0; v < 2; v++) begin
      for (int unsigned w = 0; w < ViewWords; w++) begin
        if (rd_word == WordW'(RegView + v * ViewStride + w)) begin
          rd_data_o = view_words_q[v][w];
        end
      end
    end
    for (int unsigned p = 0; p < PerfCount; p++) begin
      if (rd_word == WordW'(RegPerf + p)) begin
        rd_data_o = perf_i[p];
      end
    end
    case (rd_word)
      WordW'(RegId): rd_data_o = IdValue;
      WordW'(RegBuild): rd_data_o = BuildValue;
      WordW'(RegState): rd_data_o = {20'd0, unread_i, queued_i, 3'd0, running_i};
      WordW'(RegIrqStatus): rd_data_o = {30'd0, irq_status_q};
      WordW'(RegIrqEnable): rd_data_o = irq_enable_q;
      WordW'(RegErrSticky): rd_data_o = {31'd0, err_sticky_q};
      WordW'(RegStatHead):
      rd_data_o = stat_valid_i ? {1'b1, 11'd0, stat_word_i[35:32], stat_word_i[51:36]} : '0;
      WordW'(RegStatKeys): rd_data_o = stat_valid_i ? stat_word_i[31:0] : '0;
      WordW'(RegMemerrInfo):
      rd_data_o = {memerr_valid_q, 26'd0, memerr_write_q, 1'b0, 3'(memerr_client_q)};
      WordW'(RegMemerrAddrLo): rd_data_o = memerr_addr_q[31:0];
      WordW'(RegMemerrAddrHi): rd_data_o = {24'd0, memerr_addr_q[AddrW-1:32]};
      WordW'(RegRdWeight): rd_data_o = rd_weight_q;
      WordW'(RegWrWeight): rd_data_o = wr_weight_q;
      default: ;
    endcase
  end

  // MEMORY PORT WEIGHTS
  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      rd_weight_o[c] = rd_weight_q[WeightW*c+:WeightW];
      wr_weight_o[c] = wr_weight_q[WeightW*c+:WeightW];
    end
  end

  // STAGED JOB
  logic cfg_unused;

  function automatic addr_t wide(logic [AddrW-33:0] high, logic [31:0] low);
    return {high, low};
  endfunction

  always_comb begin
    job_t job;
    logic [15:0] cfg;
    logic [24:0] tiling;
    cfg = job_words_q[JCfg][15:0];
    tiling = job_words_q[JTiling][24:0];
    job.tag = job_words_q[JTag][15:0];
    job.scene_base = wide(job_words_q[JSceneHi][AddrW-33:0], job_words_q[JSceneLo]);
    job.gauss_count = job_words_q[JGauss][GaussCntW-1:0];
    job.view_count = cfg[1:0];
    job.rec_fmt = rec_fmt_e'(cfg[2]);
    job.out_fmt = out_fmt_e'(cfg[3]);
    job.sh_degree = cfg[5:4];
    job.color_en = cfg[8];
    job.depth_en = cfg[9];
    job.trans_en = cfg[10];
    job.plane_en = cfg[15:12];
    cfg_unused = ^{cfg[11], cfg[7:6]};
    job.width = job_words_q[JViewport][ViewDimW-1:0];
    job.height = job_words_q[JViewport][16+:ViewDimW];
    for (int unsigned c = 0; c < 4; c++) begin
      job.background[c] = job_words_q[JBg+c];
    end
    job.dilation = job_words_q[JDilation];
    job.k_sigma = job_words_q[JKSigma];
    job.alpha_cap = job_words_q[JAlphaCap];
    job.alpha_min = job_words_q[JAlphaMin];
    job.t_term = job_words_q[JTTerm];
    job.near_plane = job_words_q[JNear];
    job.guard_band = job_words_q[JGuard];
    for (int unsigned p = 0; p < CullPlanes; p++) begin
      for (int unsigned i = 0; i < 4; i++) begin
        job.planes[p][i] = job_words_q[JPlane+4*p+i];
      end
    end
    job.band_cap = tiling[7:0];
    job.strip_height = tiling[15:8];
    job.run_ahead = tiling[24:16];
    job.keybuf_base = wide(job_words_q[JKeybufHi][AddrW-33:0], job_words_q[JKeybufLo]);
    job.keybuf_size = job_words_q[JKeybufSize];
    job.spill_base = wide(job_words_q[JSpillHi][AddrW-33:0], job_words_q[JSpillLo]);
    job.spill_size = job_words_q[JSpillSize];
    for (int unsigned v = 0; v < 2; v++) begin
      for (int unsigned k = 0; k < 12; k++) begin
        job.view[v].view_matrix[k] = view_words_q[v][k];
      end
      job.view[v].fx = view_words_q[v][VFx];
      job.view[v].fy = view_words_q[v][VFy];
      job.view[v].cx = view_words_q[v][VCx];
      job.view[v].cy = view_words_q[v][VCy];
      job.view[v].rec2d_base =
          wide(view_words_q[v][VRec2dHi][AddrW-33:0], view_words_q[v][VRec2dLo]);
      job.view[v].color_base =
          wide(view_words_q[v][VColorHi][AddrW-33:0], view_words_q[v][VColorLo]);
      job.view[v].color_stride = view_words_q[v][VColorStride];
      job.view[v].depth_base =
          wide(view_words_q[v][VDepthHi][AddrW-33:0], view_words_q[v][VDepthLo]);
      job.view[v].depth_stride = view_words_q[v][VDepthStride];
      job.view[v].trans_base =
          wide(view_words_q[v][VTransHi][AddrW-33:0], view_words_q[v][VTransLo]);
      job.view[v].trans_stride = view_words_q[v][VTransStride];
    end
    staged_job_o = job;
  end

  assign staged_gauss_count_o = job_words_q[JGauss];

  // Offsets are word aligned, and only some command bits act
  logic unused_bits;
  assign unused_bits = ^{wr_addr_i[1:0], rd_addr_i[1:0], clear_bits[30:2], cfg_unused};

  `DGS_ASSERT_NEVER(submit_and_abort, submit_o && abort_o, clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_ni)
  `DGS_ASSERT(memerr_held, (memerr_valid_q && !memerr_clear) |=> (memerr_valid_q && $stable
                           ({memerr_write_q, memerr_client_q, memerr_addr_q})), clk_i, rst_ni)
  `DGS_ASSERT(
      memerr_taken,
      memerr_capture |=> (memerr_valid_q && ({memerr_write_q, memerr_client_q, memerr_addr_q} == $past
      ({mem_err_write_i, mem_err_client_i, mem_err_addr_i}))), clk_i, rst_ni)
  `DGS_ASSERT(memerr_cleared, (memerr_clear && !memerr_capture) |=> !memerr_valid_q, clk_i, rst_ni)
  `DGS_ASSERT(memerr_armed, (mem_err_i && job_active_i && !memerr_valid_q) |-> memerr_capture,
              clk_i, rst_ni)
  `DGS_ASSERT_KNOWN(memerr_capture_known, memerr_capture, clk_i, rst_ni)

endmodule
